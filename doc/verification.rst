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
   * - ``regs_header``
     - every register of the C header after reset in every page, read-write readback with the header's clamps and rank mask, read-only registers ignoring writes, write-one-to-clear against a dropped submit with ``irq_o`` and ``IRQ_SUMMARY``, write-only submits, tables and the shadow window after the initialization sweep, ``pslverr`` at every address the header leaves out, an access set up in reset and one in the first cycle after it. Expected values come from the header through DPI-C, never from the RTL
     - in regression at the default and minimum builds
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
   * - ``reset_keeps_codes``, ``reset_ack_held``
     - PHY codes kept through a reset and the cleanup windows after it, resets of a few cycles inside a PHY-master and a PHY-update window with the acknowledge held past the reset, then a job and tracking windows
     - in regression
   * - ``recover_fresh_job``, ``lost_at_finish``
     - a job after recovery from a lost window sweeps every code again, a window lost at each cycle from 8 to 40 after the last read of a sweep followed by a clean recovery
     - in regression
   * - every training kind at the top
     - write leveling with a dead nibble, read gate one cycle off, write centering, read and write Vref 2D, empty eye, R1 drift through a 2D job
     - planned, needs the plant's write eyes, leveling feedback, gate samples and 2D eyes
   * - tracking at the top
     - drift ramp with jitter against the NumPy model, retrain during tracking (R2)
     - planned
   * - reset
     - reset alone, mid-slice, mid-batch and mid-APB, an access on every port in the first cycle after reset, as the Reset section of the design specification states them
     - planned. ``regs_header`` covers only the APB part
   * - step-table wait
     - APB reading a step table while the sequencer reads it in consecutive cycles, every access within ten wait states
     - planned. The bound is also an assertion in ``coc_regs`` in every top-level test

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

The coverage target is not built yet. When it is, it builds the top-level
and unit benches with Verilator ``--coverage-line --coverage-user``, runs the
regression, merges the data files with ``verilator_coverage`` and reports on
the files under ``rtl/`` only. Verilator counts a line point for every block,
so each arm of an ``if`` or ``case`` is a point of its own, and line coverage
gives branch coverage too. The target is 90% of those points, at the three
shipped builds merged, and every cover point below hit at least once.

A point is excluded only by a line in a waiver file beside the target, with
the file, the line and the reason. The planned exclusions are these.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - assertion code (``COC_ASSERT`` macros and the ``ifndef SYNTHESIS`` checkers)
     - not logic, and an assertion that fires fails the test anyway
   * - ``default`` arms of fully decoded ``case`` statements
     - unreachable by construction. They are kept so that an unknown state goes somewhere known
   * - ``OP_VREF`` and the 2D fold
     - not built yet, listed as a known issue. The exclusion is dropped when they are built
   * - RAM wrapper branches for macros
     - taken only in synthesis, where the wrappers map arrays to ASAP7 macros

A generate branch that only one build takes is covered by merging the three
builds, so it needs no exclusion.

Cover points
------------

The coverage target counts these points as well as lines and branches. Each
is written as a ``cover property`` (``COC_COVER``) in the module named, or in
the top-port assertions for the top ports, so that Verilator's user coverage
counts it. Today the points of the register block, the register page, the
quantum clamp, the budget-window boundary, the data timeout and the eye
merge are written. The others are written with the coverage target.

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
   * - an APB step-table access waiting through eight sequencer reads
     - register block
   * - an APB transfer set up in reset and served after the initialization sweep
     - register block
   * - a write-one-to-clear and a new event on one bit in the same cycle
     - register page
   * - an ``ERROR_INFO`` record from the sequencer and the handshake unit in the same cycle
     - register page
   * - a submit to a full queue, and a periodic timer firing with the queue full
     - scheduler
   * - a shadow readback waiting behind pipeline or sequencer reads
     - delay unit
   * - a counter saturating
     - register page

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 one-line faults,
drawn once across the units. ``dv/mutants/run.py`` applies a row to a copy
of the RTL and runs its test, and ``make mutants-ci`` runs every row marked
for CI. A row joins CI once its test fails on the copy and passes on the RTL.

Of the 30 rows, 21 are killed and run in CI. Three survivors of the
top-level tests needed tests of their own. A reset must leave every PHY code
where it was, so a delay valid left high by reset is caught by
``reset_keeps_codes`` (M06). A job submitted after recovery from a lost
window must sweep every code again, which ``recover_fresh_job`` checks
against the model (M27). A window lost while the sweep hands its finish
command to the eye must not leave the shared eye busy, and
``lost_at_finish`` loses the window at every cycle from 8 to 40 after the
last read of a sweep and checks that each recovery window ends normally
(M19). M23 skips the next rank of a job and is killed by ``rd_center`` since
the kind order moved into its own module.

Four rows change a value that, by our reading, no port can see, and none of
them is proved yet. M17 changes the candidate index while the candidate is
invalid, and every reader of the index is qualified by the valid. M24
changes the reset value of the quantum product, whose one reader compares it
against a threshold that is still zero in that cycle. M21 and M26 change the
reset values of two scheduler settings that are recomputed from the page
registers every cycle and read only at a grant or a credit, and neither can
happen during the initialization sweep. eqy runs on M17 and M24 at the proof
build were not conclusive. eqy compares matched state one partition at a
time, so a register that matters only under its valid bit or only in the
cycle after reset left partitions that its SAT strategy could not decide.
One partition holding the whole scheduler, started from reset, did not
finish under abc pdr within a few minutes.

The five tracking rows (M01, M08, M22, M28 and M30) survive the tracking
unit tests and wait for new cases in that testbench.
