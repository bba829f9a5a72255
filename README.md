# Cochin-PHY

Cochin-PHY is a DDR5 PHY training and drift-tracking controller in SystemVerilog.
It trains and tracks up to eight 40-bit subchannels (x4 devices, ten nibbles,
up to two ranks by default) with one shared sweep-and-compare engine, which a
deficit-round-robin scheduler hands to one subchannel at a time in slices that
each run inside a DFI PHY-master window. Tracking lands its corrections in
PHY-update windows, and a subchannel that misbehaves is fenced without touching
the others. One clock, the 333 MHz DFI clock.

```
             APB4                     per subchannel: DFI PHY-master / PHY-update
              |                                 ^        |
        +-----v-----+   config   +----------+   |  +-----v----+
        | coc_regs  |----------->| coc_sched|---+--| coc_dfi  |---- window flags
        | pages,    |  jobs      | queues,  | slice+-+--------+          |
        | tables    |            | DRR,     | grant  |                   |
        +-----+-----+            | budgets  |        |                   |
              | step table       +----------+        v                   |
              |                                +-----------+  commands   |
              +------------------------------->|  coc_seq  |-------------+--> command port
                                               | sequencer |             |
   read capture ---> +---------+  pass vector  |           |  delay reqs |
   WL / gate samples | coc_cmp |-------------->|           |-----+       |
                     +---------+               +-----+-----+     |       |
                                                     | codes     v       v
                     +---------+   centers           |      +----------------+
                     | coc_eye |<--------------------+      |    coc_dly     |--> delay port
                     +---------+                            | shadow RAM,    |
   phase detector -> +-----------+  moves (delta writes)    | window check   |
                     | coc_track |------------------------->|                |
                     +-----------+                          +----------------+
```

## Features that work today

- The full top level with every unit: APB register pages, step and
  mode-register tables over APB, shadow readback, scheduler with job queues,
  deficit round robin, budget windows and setting rules checked on every
  register write, both DFI handshakes with timeouts,
  fencing, crossed grants and recovery, the table-driven sequencer, the
  640-bit compare, the streaming eye search with wrap handling, the tracking
  loop with write drift, and the delay port with its shadow RAM.
- Read per-bit deskew and centering end to end through every unit over many
  slices, checked against a transaction-level model and a plant model.
- Fencing of a subchannel whose acknowledge sticks, recovery with its cleanup
  window, and isolation of the other subchannels, checked at the top level.
- Write leveling with the matching write DQ move, the two-stage read gate
  search, write centering and paired commits that a lost window cannot leave
  split, each checked at the top level against the transaction-level model.
- Read Vref 2D and write Vref 2D: host Vref rows through the delay port and
  DRAM Vref rows by MRW, the fold to the center of the largest square in the
  eye unit, a shared DRAM Vref per rank, and the final per-bit deskew, checked
  at the top level (`rd_vref2d`, `wr_vref2d`, and `r1_vref_drift` under a DQS
  drift ramp).
- Closed-loop read DQS tracking under a drift ramp with jitter, held to a
  NumPy model of the loop at the top level, and write drift from oscillator
  counts.
- Resets in mid-slice, mid-batch and mid-APB, and an access in the first cycle
  after reset, checked at the top level.
- The C register header in `sw/`, checked against the RTL by a top-level test
  that reads the header through DPI-C (`regs_header`, default and minimum
  builds).

See the known issues below for what is not built or not yet shown by a test.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| trained read and write centers within one step of the plant's true center | 99% | 100% in `train_accuracy` (640 read and 640 write centers over eight subchannels and two ranks in each of two default-build runs, 640 and 640 on the first and last of four ranks at the maximum build, 20 and 20 at the minimum build); 100% in `rd_center` (80 centers per default run, 91 wrapped eyes in `rd_center_wrap`) and in `wr_center` and `wr_center_wrap` (80 centers per default run) | `make test` |
| worst share error over sliding 262,144-cycle windows, eight subchannels, relative to each weight's share | 5% | top level: 1.5% at equal weights (`fairness_top`), 1.6% at the longest round the fairness rule accepts (`share_equal`), 3.8% at weights 2,1,1,1,1,1,1,1 (`fairness_weighted`), 2.1% at weights 7,5,6,5,7,5,6,5 (`share_unequal`), 2.9% at the widest accepted spread 16,7,7,7,7,7,7,7 (`share_spread`); 1.8% in the scheduler unit tests at equal and unequal weights, 1.3% with every slice overrunning its limit (`overrun`). The fairness rule's own bound misses 5% at the default timeouts with a `slice_min` that covers real tables (known issues) | `make test` |
| largest wait of an active job for the engine | 40,000 cycles | 4,536 top level in the fairness and sharing tests; 56,128 at the worst settings the grant rule accepts, with acknowledges one cycle before each timeout (`wait_worst`, a known issue); 9,023 in the scheduler unit tests, 29,694 with every slice overrunning (`overrun_wait`) | `make test` |
| fence after a stuck acknowledge | 2,048 cycles | 2,000 (the programmed timeout) on every handshake | `make test` |
| tracking updates lost by the other seven subchannels | under 1% | none lost in the isolation tests | `make test` |
| tracked read DQS distance from the true phase after lock | 2 steps | 2 steps at the top level (`track_ramp`, seeds 1 and 2, eight subchannels, default loop registers, a detector of 4 net counts per cycle and step, lock within 12,580 cycles); 1.25 and 1.22 steps in the tracking unit test (`pi_numpy`, lock within 30,319 cycles) | `make test` |
| the four invariants at the proof build | proved | window and ownership proved by induction, step limit proved unbounded, budget per window proved by k-induction (k = 33), grant bound checked to 88 cycles only, with the tracking batch drain left free | `make formal` |
| RTL line and branch coverage, default build, first seed of every default-build test that passes | 90% | 92.7% of line points, 93.8% of branch points, no exclusion, measured before the 2D kinds, the read gate rework and the scheduler turn rule were added and not rerun since | `make coverage` |
| setup slack at 333 MHz, slow corner, after synthesis | 0 ps or more | +742 ps, worst hold slack +1.7 ps at the fast corner (205,041 cells, 32,644 um2 with 19 RAM macros) | `make synth` |

`make synth` runs the OpenROAD flow's synthesis step on the default build and
times the netlist with OpenSTA at the slow corner for setup and the fast corner
for hold. This is before placement, with ideal clocks and no wire delay. It
was last run before the final scheduler turn rule and the budget assertion
change, which add little logic. The largest units are the tracking unit
(64,455 cells) and the register block (43,204 cells, most of it the setting
rules of `coc_regs_check`).

## Use

```
make lint     # Verilator -Wall and slang on the minimum, default and maximum builds
make test     # unit and top-level tests on fixed seeds
make elab     # Yosys elaboration: no latch, loop, undriven or multiply driven net
make formal   # SymbiYosys proofs of the invariants at the proof build
make synth    # ASAP7 synthesis and OpenSTA timing of the default build (needs FLOW_HOME)
make model    # Murphi models of the handshakes and the delay pipeline (needs rumur)
make mutants  # one-line RTL faults against their catching tests (mutants-ci: the rows marked for CI)
make coverage # line and branch coverage of the RTL over a stated subset of the regression, outside CI
```

The CI test command is `make lint test elab formal mutants-ci`, run by `.ci/run`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, `coc.f` file list, `coc_pkg.sv` shared types |
| `dv/` | testbenches, models, the regression list and the mutant table |
| `doc/` | design and interface specifications, verification plan, design review, protocol models |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | the C register header |

## Known issues

Each line is a missing feature, a failing test kept in the regression, a
missed target or a weakness found by a probe, a proof or by reasoning.

- A nibble left empty by read Vref 2D, whose host Vref was never committed,
  keeps the last row's scratch Vref after the slice end, because a restore
  skips uncommitted fields. After a reset the trained DRAM Vref is forgotten,
  and the reset cleanup writes the mode-register table's default instead.
- A window lost inside the commit group of a Vref 2D kind leaves the Vref and
  the timing codes of a rank apart. The Vref bit is cleared once the Vref
  commit has transferred, so a cleanup after the window is lost restores only
  the swept field from the shadow. Nibbles whose timing commit had not landed
  keep their old codes against the new Vref, and recovery reports a healthy
  subchannel. No test yet.
- On equal square sides the 2D fold prefers the stack with the smaller top
  row, so a region symmetric about a Vref row between two stacks trains one
  row low, and a region of equal rows trains 1.5 rows from its bottom edge
  (third review case N3). The fold tests follow the current rule.
- The fine read-gate stage stops after `N + H` steps. A nibble whose coarse
  sample point passes on noise one code short of its edge then finds no fine
  edge and fences its subchannel as a dead lane (`gate_late_pass`).
- The fold takes the code of an even stack from the middle of all its rows,
  half a row above its trained row, so a tilted eye trains about two codes off
  the middle of that row's eye (`vref_tilt_rd`, `vref_tilt_wr`).
- A write Vref 2D table set with no `OP_VREF` leaves the cleanup's Vref entry
  undefined, and a reset cleanup that did not cut a Vref sweep still writes
  the table default over a trained DRAM Vref (third review case N15).
- The fairness rule assumes that `slice_min` covers the costliest code step of
  the tables. At the default data timeout of 256 cycles a per-bit code step
  costs more than the default `slice_min` of 128, so firmware must raise
  `slice_min` (and with it the quantum) or lower the data timeout for the
  rule's bound to hold. A job that ends inside a slice can also give up up to
  `q - e` cycles of credit, which the rule does not count.
- The grant bound is checked only by bounded model checking (88 cycles at
  small register values). Its unbounded proof is undecided: abc pdr ran 25
  minutes without a result, and k-induction with helper invariants still
  fails on unreachable states of the sequencer stand-in.
- Mutants: of the 30 rows, 21 are killed by their tests and run in CI
  (`make mutants-ci`). M01, M08, M22, M28 and M30 survive the tracking unit
  tests, so each needs a new test. M17, M21, M24 and M26 look equivalent (a
  default overwritten whenever it is used, and reset values recomputed before
  anything can read them) but are not proved so, because the eqy runs were
  not conclusive. Three earlier rows left the table because their lines were
  rewritten, and three new rows were drawn in their place.
- `make coverage` counts lines and branches only, not the cover points of the
  test plan, leaves out the tests on this list, and is not part of the CI
  command. `make pnr` is not built,
  so reset recovery and removal, wire delay and the gate-level test are not
  yet run.
- The cleanup runs in pieces of one kind and one rank, and a piece costlier
  than the slice limit is never run, so the subchannel is granted again and
  again without progress. The specification asks firmware to program
  `slice_min` at least as large as the costliest piece (`clean_max`), but
  nothing in the design checks `slice_min` against the step tables.
- A reset that lands between the two writes of a gate or leveling pair leaves
  that pair split in the PHY until the nibble is trained again, because the
  pair record is reset with everything else. The specification documents it,
  and no test covers it.
- Tracking disabled or fenced in the middle of a batch drops the read DQS
  moves not yet written, so the ranks of a nibble can stay apart by one move
  (at most the step limit) until the nibble is next committed. This was found
  by reasoning, and `top_track_disable_batch` and `top_track_fence_batch`
  show it.
- Missed target: fairness within 5% of each share is not met by the
  fairness rule at the default acknowledge and release timeouts (200) with a
  `slice_min` that covers the costliest work of real tables (198 for a
  write-leveling commit group, 294 for a code step at data timeout 256). The
  rule's best bound at eight equal pages is 5.1% at `slice_min` 198 and 6.2%
  at 294. It holds only with a release timeout of 52 cycles or less at 294.
  These figures come from the rule's formula, not from a run.
- A PHY that stalls the command port or the delay port during a slice can
  hold it past its limit up to the 4,096-cycle ownership watchdog, beyond
  the budget and the deficit swing, and a visit can then outlast the grant
  rule's slice maximum. Cutting the slice at its limit needs a sequencer
  change that is not made.
- The top-level sharing test `top_wait_worst_s1`: at slice maximum 3,642
  with both PHY-master timeouts at 2,000 and acknowledges two cycles inside
  them, an acknowledge later than the credited deficit makes each slice
  overrun by the acknowledge wait, turns are skipped for lack of deficit and a
  job waits 56,128 cycles against 40,000. A quantum of at least
  `mstr_ack_timeout + release_timeout + 64` would prevent it, but the rules do
  not require it, because that would refuse every setting with both timeouts
  near 2,000.
- The top-level sharing test `top_grant_upd_held` checks grants against the
  earlier stand-in rule, in which the pointer moves past the stand-in. The
  Scheduling section now keeps the candidate's turn, so the test fails until
  its model follows that rule.
- A candidate's PHY-update window that is already open when it is announced
  is not cut short, so the grant bound assumes it closes within the visit in
  progress. Each stand-in slice granted while it stays open adds one visit to
  the candidate's wait.
- The testbench's fold model follows the tie rule of the larger `k*K` plus
  length of `J` on equal sides, which the RTL does not yet follow, so
  `top_fold_tie_rd`, `top_fold_tie_wr` (a diamond region between two Vref
  rows and a region of equal rows) and `top_rd_vref2d` fail.
- `top_vref_group_wr`, `top_vref_group_rd`, `top_vref_default_host`,
  `top_vref_no_entry` and `top_vref_reset_dram` test the Vref commit group,
  the default host Vref and Vref tables without `OP_VREF` (N1, N2, N15 above)
  and fail until the RTL follows them.
- `top_r1_vref_drift` asks for a committed read DQS within one step of the
  true center, but under a drift ramp the committed code moves by the change
  in the tracking error between the row that set the center and the commit,
  and tracking is held only to two steps. Other seeds and slice schedules
  miss by two steps, so the bound is not met by the design as specified.
