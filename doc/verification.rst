Verification plan
=================

Cochin-PHY is verified from its specification. A transaction-level model and
the tests are written from the design and interface specifications by people
who do not read the RTL bodies, and expected values come from that model or
from independent implementations in the testbenches, never from the design.
Behavioural models stand in for the DRAM and the PHY's analog side (per-bit
eyes, skews, jitter, wrapping eyes, mode registers) and for the memory
controller (grant latency, and later delay, refusal, early drop and stuck
acknowledges).

Environment
-----------

.. list-table::
   :header-rows: 1

   * - Part
     - Where
     - What it does
   * - top-level testbench
     - ``dv/tb``
     - drives APB, the DFI acknowledges, read capture and samples, with random command and delay backpressure
   * - plant model
     - ``dv/tb``
     - PHY delay codes from the delay port, DRAM mode registers from MRW, per-bit read eyes, read latency, MRR data
   * - controller model
     - ``dv/tb``
     - acknowledges PHY-master and PHY-update requests with programmable latency
   * - transaction-level model
     - ``dv/tb``
     - recomputes each code step's pass vector from the returned data and predicts every committed center, and predicts each grant of the engine and its slice limit from the round robin, deficits, budgets and eligibility
   * - top-port assertions
     - ``dv/tb``
     - ownership, window and stability rules of the interface specification, in every top-level test
   * - eye unit testbench
     - ``dv/unit``
     - an independent implementation of the circular eye rule against random and directed pass patterns
   * - compare unit testbench
     - ``dv/unit``
     - an independent pattern generator and compare against random read data with other subchannels active

Every test prints one result line and fails on any assertion, on a cycle
watchdog or on a check it could not make. ``make test`` runs the regression
list on fixed seeds and with random initial state, and the tests listed as
known issues run too but do not fail the target.

Test plan
---------

The regression list in ``dv/tests`` names every test run by ``make test``,
with its bench, build and seed. Tests that fail today stay in the list and
are named in the known-issues list beside it, with their reasons.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Status
   * - ``apb_basic``
     - identifier, build parameters, reset values, ``pslverr`` on unmapped addresses and partial strobes
     - in regression
   * - ``rd_center``, ``rd_center_wrap``
     - one subchannel's read centering over many slices, every center against the model and within one step of the plant's truth, shadow readback, status and counters, eyes wrapping past code zero by 1 to H-1 codes
     - in regression, also at the minimum and maximum builds
   * - ``iso_mstr_stuck_low``, ``iso_mstr_stuck_high``, ``iso_upd_stuck_low``, ``iso_upd_stuck_high``
     - one acknowledge stuck, fence within 2,048 cycles (or none for a refused update), the other seven subchannels' tracking writes and codes against a fault-free run of the same seed
     - in regression
   * - ``recover_with_job``, ``recover_no_job``
     - early acknowledge fall mid-sweep, recovery while the controller still misbehaves, cleanup by itself, plant codes equal to the shadow before traffic
     - in regression
   * - ``crossed_grant``
     - update acknowledges at T, T+1, T+2 after a withdrawal and past the response window
     - in regression
   * - ``backpressure_r11``
     - delay-port ready rising in the cycle the acknowledge falls
     - in regression
   * - ``upd_refused_long``
     - update windows refused for a long stretch, moves held and caught up, retrain slices not delayed
     - in regression
   * - ``fairness_top``, ``fairness_weighted``
     - eight subchannels retraining at equal weights and at weights 2,1,1,1,1,1,1,1, each share within 5% of its weight's share (relative to that share) over every sliding 262,144-cycle window, largest active-job wait, every grant against the model
     - in regression
   * - ``share_equal``, ``share_unequal``, ``share_spread``
     - the same at the longest round the fairness rule accepts at equal weights, at weights 7,5,6,5,7,5,6,5 and at the widest spread it accepts (16 and seven times 7), worst relative error per subchannel
     - in regression
   * - ``wait_worst``
     - every active job's wait for the engine at the worst settings the grant rule accepts, with every acknowledge one cycle before its timeout
     - in regression, known issue
   * - ``grant_upd_held``
     - the candidate's PHY-update window held open by delay-port backpressure: the others granted within the grant bound, handoffs past the candidate, the candidate granted after its window closes
     - in regression, known issue
   * - ``setting_rules``
     - engine enable and writes while enabled against the grant and no-progress rules (``pslverr`` and nothing changed exactly when a rule breaks), ``STATUS.fairness_unmet`` against the fairness rule, directed and random writes near both edges
     - in regression, known issue
   * - ``table_apb_wait``
     - step-table reads and refused writes back to back while the sequencer walks a long table in short slices, wait states against the interface bound
     - in regression, known issue
   * - ``enable_refused``
     - engine enable refused while a quantum is too short for a useful slice
     - in regression
   * - eye unit tests
     - random patterns and hysteresis, wraps, glitches, ties, empty and whole-circle eyes, edge search, restarts
     - in regression
   * - compare unit tests
     - fixed and PRBS patterns, thresholds, burst counting with other subchannels active, data timeout, write bursts, MRR capture
     - in regression
   * - scheduler unit tests
     - class queues, fairness at equal and unequal weights, quantum clamp, budgets, slice limits, cleanup grants
     - in regression
   * - tracking unit tests
     - the loop against a NumPy model, step limit and dead band, holds, retrain wins, refused windows, fence and dirty, write drift, batches
     - in regression, four of them known issues
   * - ``budget_straddle``
     - slices crossing budget-window boundaries while the budget limits them, slow acknowledges, occupancy per window, eligibility margin, grant wait
     - in regression
   * - ``r6_last_step``
     - every other subchannel's tracking expiring in the owner's last code step, owner within its slice limit, update windows within the drain bound
     - in regression
   * - ``empty_eye``, ``dead_nibble_rd``
     - a failing bit or nibble fences with the right error record, good bits committed, failing bits keep their codes, bystanders untouched
     - in regression
   * - ``kinds_order``, ``reset_first_window``
     - kind and rank order with prologue and epilogue per rank, no traffic before the first window, a reset inside a window followed by its cleanup
     - in regression
   * - every training kind at the top
     - write leveling with a dead nibble, read gate one cycle off, write centering, read and write Vref 2D, empty eye, R1 drift through a 2D job
     - planned, needs the plant's write eyes, leveling feedback, gate samples and 2D eyes
   * - tracking at the top
     - drift ramp with jitter against the NumPy model, retrain during tracking (R2)
     - planned
   * - reset
     - reset alone, mid-slice, mid-batch and mid-APB, an access in the first cycle after reset
     - planned

Formal proofs
-------------

``make formal`` runs SymbiYosys on the proof build (``NumSubch`` 2,
``NumNibbles`` 2, ``NumRanks`` 1, ``CodeWidth`` 4), with every acknowledge,
the command and delay readies, read data, samples and APB left free. The
design is read with ``SYNTHESIS`` defined, so the proofs restate each
invariant in a one-expression form in wrappers under ``dv/formal``, while the
concurrent forms run in every simulation. Helper invariants are proved as
assertions, never assumed.

.. list-table::
   :header-rows: 1

   * - Property
     - Scope
     - Engine
     - Depth
   * - delay transfers only with the own subchannel's PHY-master or PHY-update request and acknowledge
     - ``coc_top``, and ``coc_dfi`` with ``coc_dly``
     - k-induction, and abc pdr on the units
     - k = 4, unbounded on the units
   * - every tracking move within the page's step limit
     - ``coc_track``, page settings held constant
     - abc pdr
     - unbounded
   * - at most one PHY-master request, commands only to the owner while its request and acknowledge are high
     - ``coc_top``, and ``coc_sched`` with ``coc_dfi``
     - k-induction, and abc pdr on the units
     - k = 4, unbounded on the units
   * - charged cycles per budget window within the budget
     - ``coc_sched`` with ``coc_dfi`` and a sequencer stand-in, small registers
     - bounded model check
     - 48 cycles
   * - an eligible subchannel granted within the specification's bound
     - as above, with tracking batches draining within their bound
     - bounded model check
     - 88 cycles
   * - nothing on one subchannel changes the other's handshake state or outputs
     - two ``coc_dfi`` instances
     - k-induction
     - k = 2

The unbounded proofs of the budget and grant properties were undecided after
about ten minutes each and are not claimed. Isolation beyond the handshake
unit depends on timing and is covered by the top-level isolation tests. Each
proof was shown to fail on a copy of the RTL with one planted fault, except
the step limit inside the PI datapath, whose fault needs a deeper trace than
the engines reached.

Coverage
--------

``make coverage`` builds the top-level bench and the eye, compare, scheduler
and tracking unit benches of the default build with Verilator line coverage,
each in its own build folder, runs the first seed of every default-build test
of the regression list (``dv/coverage/coverage.list``), merges
the data with ``verilator_coverage`` and reports the RTL's line and branch
coverage per file and in total against 90%. Verilator counts a line point per
statement block and a branch point per arm of an ``if`` or a conditional
operator. A failing test stops before it writes its data, so tests on the
known-issues list are left out and named in the output. Exclusions live in
``dv/coverage/exclusions.txt``, one rule a line with its reason, and there are
none today. The target fails when a build, a test's data, the merge or a
report section is missing. A figure below 90% is printed as such and does
not fail the target. It runs outside CI.

Cover points
------------

The coverage target is meant to count these points as well as lines and
branches. ``make coverage`` does not count them yet.

.. list-table::
   :header-rows: 1

   * - Point
     - Where it is seen
   * - a sweep resumed in a later slice
     - sequencer context restore
   * - a slice ended by the fit check
     - sequencer
   * - a command or delay valid falling without a transfer
     - top ports
   * - a delay write dropped because its window was lost
     - delay unit
   * - back-to-back shadow writes to one word (bypass)
     - delay unit
   * - both delay sources waiting (alternation)
     - delay unit
   * - an eye merged across code zero, and each extension by raw passes
     - eye unit
   * - a data timeout
     - compare unit
   * - every fence cause
     - handshake unit
   * - a crossed grant
     - handshake unit
   * - a quantum clamp
     - scheduler
   * - a budget-window boundary inside a slice
     - scheduler
