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

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Status
   * - ``apb_basic``
     - identifier, build parameters, reset values, ``pslverr`` on an unmapped address
     - in regression
   * - ``rd_center``
     - one subchannel's read centering over several slices, every center against the model and within one step of the plant's truth, shadow readback, status and counters
     - in regression
   * - ``rd_center_wrap``
     - as ``rd_center`` with eyes wrapping past code zero by 1 to H-1 codes on either side
     - in regression
   * - eye unit tests
     - random patterns and hysteresis, wraps, glitches, ties, empty and whole-circle eyes
     - in regression
   * - compare unit tests
     - fixed and PRBS patterns, thresholds, burst counting with other subchannels active, data timeout, write bursts, MRR capture
     - in regression
   * - fairness
     - eight subchannels retraining at equal and unequal weights, share per sliding 262,144-cycle window, largest active-job wait
     - planned
   * - budget
     - slow acknowledges and slices straddling budget windows, occupancy per window, grant bound
     - planned
   * - isolation
     - acknowledges stuck low and high on each handshake, fence within 2,048 cycles, other subchannels' codes, queues and update counts
     - planned
   * - recovery and cleanup
     - early acknowledge fall mid-sweep, recovery with and without a job, plant codes and DRAM Vref equal to the committed ones before traffic
     - planned
   * - crossed grant
     - update acknowledges at T, T+1, T+2 and past the response window after a withdrawal
     - planned
   * - every training kind
     - write leveling with a dead nibble, read gate one cycle off, write centering, read and write Vref 2D, empty eye
     - planned
   * - tracking
     - drift ramp with jitter against the NumPy loop model, retrain during tracking, refused update windows, write drift convergence
     - planned
   * - reset
     - reset alone, mid-slice, mid-batch and mid-APB, an access in the first cycle after reset
     - planned
   * - parameter builds
     - the top-level test at the minimum and maximum builds
     - in regression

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
