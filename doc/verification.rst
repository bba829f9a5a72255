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
     - recomputes each code step's pass vector from the returned data and predicts every committed center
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
     - eight subchannels retraining at equal weights and at weights 2,1,1,1,2,1,1,1, share per sliding 262,144-cycle window, largest active-job wait
     - in regression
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
     - class queues, fairness at equal weights and at the widest spread the fairness rule accepts, each share's worst error relative to that share, quantum clamp, budgets, slice limits, cleanup grants, a PHY-update window held open for 150,000 cycles, slices that overrun their deficit at every grant, a candidate kept in its turn behind one stand-in
     - in regression
   * - setting-rule unit tests (``sched_check``)
     - random and directed writes against the grant, no-progress and fairness rules written from the specification, verdict timing, the fairness flag after each write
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
     - k-induction with three helper invariants
     - k = 33, unbounded
   * - an eligible subchannel granted within the specification's bound
     - as above, with the tracking batch drain left free
     - bounded model check
     - 88 cycles
   * - nothing on one subchannel changes the other's handshake state or outputs
     - two ``coc_dfi`` instances
     - k-induction
     - k = 2

The budget property is proved by k-induction. Its helper invariants say that
the wrapper's budget windows are the scheduler's own and that the scheduler
holds the engine exactly while the sequencer stand-in runs a slice. The proof
fails in its base case when eligibility is loosened to a budget left four
cycles short, and its cover of a nearly full window is reached. The unbounded
proof of the grant bound is not claimed: abc pdr ran 25 minutes without a
result, and k-induction still failed on unreachable states, at k = 90 with
the window helper and at k = 40 with further helpers on the stand-in. Isolation beyond the handshake
unit depends on timing and is covered by the top-level isolation tests. Each
proof was shown to fail on a copy of the RTL with one planted fault, except
the step limit inside the PI datapath, whose fault needs a deeper trace than
the engines reached.

Cover points
------------

The coverage target counts these points as well as lines and branches.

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
