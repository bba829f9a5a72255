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
  deficit round robin and budget windows, both DFI handshakes with timeouts,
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
| worst share error over sliding 262,144-cycle windows, eight subchannels | 0.05 of the window | 0.0076 top level at equal weights, 0.0101 at weights 2,1,1,1,2,1,1,1; 0.020 in the scheduler unit test at weights 64:1 (8.0% relative to that share) | `make test` |
| largest wait of an active job for the engine | 40,000 cycles | 6,788 top level; 14,835 in the scheduler unit test | `make test` |
| fence after a stuck acknowledge | 2,048 cycles | 2,000 (the programmed timeout) on every handshake | `make test` |
| tracking updates lost by the other seven subchannels | under 1% | none lost in the isolation tests | `make test` |
| tracked read DQS distance from the true phase after lock | 2 steps | 1.25 and 1.22 steps (two seeds, tracking unit test), locked within 30,319 cycles | `make test` |
| the four invariants at the proof build | proved | window and ownership proved by induction, step limit proved unbounded, budget and grant bound checked to 48 and 88 cycles only | `make formal` |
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
- The grant bound can be exceeded when the scheduler's candidate has a
  PHY-update window held open by port backpressure, because the engine waits
  for that candidate instead of passing over it (found by the bounded grant
  check with the batch drain left free).
- The budget per window and the grant bound are checked only by bounded model
  checking (48 and 88 cycles at small register values). Their unbounded proofs
  are undecided.
- Fairness is checked against 0.05 of the window. Relative to a small share
  the worst deviation seen is 8.0% (weights 64:1, scheduler unit test).
- An APB step-table access waits for as long as the sequencer reads the table
  in consecutive cycles. Changing weights, quanta or timeouts while the engine
  is enabled is not checked against the no-progress rule.
- Mutants: of the 30 rows, 17 are killed by their tests and run in CI
  (`make mutants-ci`). M06, M19, M21, M23, M26 and M27 survive their top-level
  tests, and M01, M08, M22, M28 and M30 survive the tracking unit tests, so
  each needs a new test. M17 and M24 look equivalent (a default overwritten
  whenever it is used, and a reset value recomputed before any access can see
  it) but are not yet proved so. Three earlier rows left the table because
  their lines were rewritten, and three new rows were drawn in their place.
- The coverage target is not built, and `make pnr` is not built, so reset
  recovery and removal, wire delay and the gate-level test are not yet run.
- The tracking unit was the largest unit after synthesis (84,564 of about
  176,000 cells, `make synth` before its write-drift state moved into a RAM).
  `make synth` has not been run since, and the per-nibble accumulators,
  snapshots and integrators are still flops.
- The second review's cases S1 (write leveling moves write DQ with DQS) and
  S3 (no tracking offset on DQ sweeps) are in the design, but their directed
  top-level tests are not written yet.
- Reset in mid-traffic (mid-slice, mid-batch, mid-APB) has no test yet.
- Tracking disabled or fenced in the middle of a batch drops the read DQS
  moves not yet written, so the ranks of a nibble can stay apart by one move
  (at most the step limit) until the nibble is next committed. This was found
  by reasoning and has no test.
