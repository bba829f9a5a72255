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
- Write leveling (with the matching write DQ move) and the two-stage read gate
  search are built in the sequencer; only a private bench has run them so far.

See the known issues below for what is not built or not yet shown by a test.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| trained read centers within one step of the plant's true center | 99% | 100% (0 misses in 80 centers per default run, 160 at the maximum build, 91 of them wrapped eyes in `rd_center_wrap`) | `make test` |
| worst share error over sliding 262,144-cycle windows, eight subchannels, relative to each subchannel's own share | 5% of the share | 1.7% top level at equal weights (0.0021 of the window against a 0.125 share, `top_fairness_top_s1`); scheduler unit test 1.77% at equal weights, 1.75% at weights 16,7,7,7,7,7,7,7 (about the widest spread the fairness rule accepts), 1.52% at weights 28,3 on two subchannels | `make test` |
| largest wait of an active job for the engine, budget left | 40,000 cycles | 3,994 top level (`top_fairness_top_s1`); 5,794 in the scheduler unit test with one update window held open for 150,000 cycles (`sched_held_update_s1`), 7,033 with random slice limits, fences and readiness (`sched_limits_s1`), 29,694 with every slice of a 4,096-cycle quantum overrunning by a 150-cycle release (`sched_overrun_wait_s1`) | `make test` |
| fence after a stuck acknowledge | 2,048 cycles | 2,000 (the programmed timeout) on every handshake | `make test` |
| tracking updates lost by the other seven subchannels | under 1% | none lost in the isolation tests | `make test` |
| tracked read DQS distance from the true phase after lock | 2 steps | 1.96 and 2.01 steps (two seeds, tracking unit test) | `make test` |
| the four invariants at the proof build | proved | window and ownership proved by induction, step limit proved unbounded, budget per window proved by k-induction (k = 33), grant bound checked to 88 cycles only, with the tracking batch drain left free | `make formal` |
| setup slack at 333 MHz, slow corner, after synthesis | 0 ps or more | +754 ps (176,031 cells, 26,411 um2 with 8 RAM macros) | `make synth` |

`make synth` runs the OpenROAD flow's synthesis step on the default build and
times the netlist with OpenSTA at the slow corner for setup and the fast corner
for hold. This is before placement, with ideal clocks and no wire delay, and it
was run on the RTL before the last scheduler and tracking changes.

## Use

```
make lint     # Verilator -Wall and slang on the minimum, default and maximum builds
make test     # unit and top-level tests on fixed seeds
make elab     # Yosys elaboration: no latch, loop, undriven or multiply driven net
make formal   # SymbiYosys proofs of the invariants at the proof build
make synth    # ASAP7 synthesis and OpenSTA timing of the default build (needs FLOW_HOME)
make model    # Murphi models of the handshakes and the delay pipeline (needs rumur)
make mutants  # one-line RTL faults against their catching tests (mutants-ci: the rows marked for CI)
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

- Read Vref 2D and write Vref 2D are not built. The sequencer passes over
  `OP_VREF`, so these kinds run as one-dimensional sweeps at the current Vref.
  The eye unit's 2D fold, per-bit read alignment after a DQS sweep, and the
  dirty record's DRAM Vref bit are not built either.
- Write leveling, read gate and write centering run only on a private bench so
  far. The top-level plant does not yet model leveling feedback, gate samples
  or write eyes.
- The read gate search reports a healthy nibble as a dead lane when its edge
  lies within H-1 codes of a coarse sample point, sweeps every coarse code, and
  commits coarse before fine, so a job failing between the two stages leaves
  a mismatched pair. A window lost between the write DQS and write DQ commit
  walks of write leveling leaves the pair split until the next leveling job.
- `track_pi_numpy_s2`: the tracked read DQS code ends 2.01 steps from the true
  phase after lock, against the two-step target, at the default gains, dead
  band and interval. Seed 1 gives 1.96 steps.
- `track_fence_dirty_s1` and `_s2` fail because the testbench model still
  counts phase-detector samples while a subchannel is dirty, which the
  specification now excludes.
- A change of the tracking step limit while a move is pending is applied when
  the move was computed, not when it lands. The step-limit proof assumes
  constant page settings.
- The grant bound is checked only by bounded model checking (88 cycles at
  small register values). Its unbounded proof is undecided: abc pdr ran 25
  minutes without a result, and k-induction with helper invariants still
  fails on unreachable states of the sequencer stand-in.
- `make synth` was not rerun after the setting-rule unit (`coc_regs_check`),
  whose fairness evaluation holds two wide multipliers.
- The top-level fairness tests still measure the share error as a fraction
  of the window, and `top_fairness_weighted` runs at weights 2,1,1,1,2,1,1,1
  and quantum unit 600, outside the fairness rule (its pages show
  `STATUS.fairness_unmet`). There the worst error, 0.0116 of the window for
  subchannel 0, is 5.8% of its 0.2 share. The specification now asks for the
  relative measure at weights 2,1,1,1,1,1,1,1 and quantum unit 400, and the
  test is to follow.
- The fairness rule assumes that `slice_min` covers the costliest code step of
  the tables. At the default data timeout of 256 cycles a per-bit code step
  costs more than the default `slice_min` of 128, so firmware must raise
  `slice_min` (and with it the quantum) or lower the data timeout for the
  rule's bound to hold. A job that ends inside a slice can also give up up to
  `q - e` cycles of credit, which the rule does not count.
- An APB step-table access waits for as long as the sequencer reads the table
  in consecutive cycles.
- The refusal of settings that break the grant or no-progress rule, on an
  engine enable and on writes while enabled, is checked by the unit test of
  the setting rules only. Top-level tests of refused writes and of
  `STATUS.fairness_unmet` are not written yet.
- Mutants: of the 30 rows, 17 are killed by their tests and run in CI
  (`make mutants-ci`). M06, M19, M21, M23, M26 and M27 survive their top-level
  tests, and M01, M08, M22, M28 and M30 survive the tracking unit tests, so
  each needs a new test. M17 and M24 look equivalent (a default overwritten
  whenever it is used, and a reset value recomputed before any access can see
  it) but are not yet proved so. Three earlier rows left the table because
  their lines were rewritten, and three new rows were drawn in their place.
- The coverage target is not built, and `make pnr` is not built, so reset
  recovery and removal, wire delay and the gate-level test are not yet run.
- The tracking unit is the largest unit after synthesis (84,564 of about
  176,000 cells), mostly write-drift state and accumulators held in flops.
- The second review's cases S1 (write leveling moves write DQ with DQS) and
  S3 (no tracking offset on DQ sweeps) are in the design, but their directed
  top-level tests are not written yet.
- Reset in mid-traffic (mid-slice, mid-batch, mid-APB) has no test yet.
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
