Cochin-PHY design specification
===============================

Cochin-PHY trains and tracks the DDR5 PHY timing of up to eight subchannels
with one shared sweep-and-compare engine. The scheduler hands the engine to one
subchannel at a time in slices, and each slice runs inside a DFI PHY-master
window of that subchannel, where the memory controller has stopped its traffic.
Tracking runs beside training for every subchannel and lands its small
corrections inside PHY-update windows. A subchannel that misbehaves is fenced
without touching anything of the others.

The block runs on one clock, the DFI clock at 333 MHz (3.0 ns), at 1:8 to the
DRAM clock. There is one asynchronous active-low reset, released synchronously
by ``coc_rst_sync``. Ports, registers and tables are specified in the interface
specification (Cochin-PHY interface specification). This document gives the
behaviour and every number that verification needs.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Shipped range
     - Default
     - Proof build
   * - ``NumSubch``
     - 1 to 8
     - 8
     - 2
   * - ``NumNibbles``
     - 5 to 10
     - 10
     - 2
   * - ``NumRanks``
     - 1 to 4
     - 2
     - 1 or 2
   * - ``CodeWidth``
     - 6 to 8
     - 7
     - 4

A subchannel has ``4*NumNibbles`` DQ bits. DQ ``d`` belongs to nibble ``d/4``
and is bit ``d%4`` of it. A delay code is a phase on a circle of
``N = 2**CodeWidth`` codes that spans 2 UI, so the default step is 1/64 UI.
Code arithmetic wraps modulo ``N``. Codes travel in 8-bit fields and only the
low ``CodeWidth`` bits are used; the upper bits are zero on every output.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``coc_regs``
     - APB completer, global and subchannel pages, step table, mode-register table, shadow readback, interrupts
   * - ``coc_sched``
     - job queues, periodic timers, deficit round robin, slice limits, budget accounting
   * - ``coc_dfi``
     - PHY-master and PHY-update handshakes, timeouts, fencing, recovery, window flags
   * - ``coc_seq``
     - the single sequencer: step tables, commands, sweeps, commits, slice context
   * - ``coc_cmp``
     - read-data select, pattern generators, per-bit compare, MRR capture, write bursts
   * - ``coc_eye``
     - streaming edge search with hysteresis, wrap handling, centers, 2D fold
   * - ``coc_track``
     - phase-detector accumulation, PI loop, dead band, step limit, update batching
   * - ``coc_dly``
     - delay port, source alternation, window check, shadow RAM

Jobs
----

A job is a class (initial, firmware or periodic), a mask of training kinds and
a mask of ranks. Kinds run in the fixed order of the table below, and each kind
runs over the ranks of the mask in ascending order.

.. list-table::
   :header-rows: 1

   * - Kind
     - Code
     - What it does
   * - write leveling
     - 0
     - sweeps write DQS per nibble and finds the 0-to-1 edge of the feedback
   * - read gate
     - 1
     - coarse cycle search for the DQS preamble, then the fine search to the DQS edge
   * - read centering
     - 2
     - sweeps read DQ of every bit together and commits per-bit centers
   * - write centering
     - 3
     - writes and reads back patterns while sweeping write DQ, commits per-bit centers
   * - read Vref 2D
     - 4
     - host Vref rows, a read DQS sweep per row, 2D fold, final per-bit deskew
   * - write Vref 2D
     - 5
     - DRAM Vref rows by MRW, a write DQ sweep per row, shared Vref per rank
   * - write drift
     - 6
     - starts the DQS interval oscillator and reads its count by MRR

Each subchannel has three queues of two entries, one per class. With no job in
progress, a subchannel starts the head of the first non-empty queue in the
order initial, firmware, periodic. A started job keeps the subchannel's job
slot across as many slices as it needs, until it completes or fails. A submit
to a full queue is dropped and sets the page's submit-dropped error. A periodic
timer that fires while the periodic queue is full counts a missed job.

Jobs of one subchannel run one at a time, because later kinds depend on the
results of earlier ones. The 40,000-cycle wait bound therefore covers the wait
of a subchannel's active job, from becoming active to its first slice and
between any two of its slices.

Scheduling
----------

The scheduler visits subchannels in round-robin order and credits each visit
with a quantum of ``weight * quantum_unit`` cycles. The quantum is clamped at
the slice maximum of the page, and the clamp is shown in the page status. The
deficit is capped at one quantum plus the worst overrun of a slice (the release
timeout plus 64 cycles), so it never grows without bound, and it is cleared
whenever the subchannel has neither a job nor a cleanup to run.

A subchannel is eligible when all of these hold:

* the page is enabled and the engine is enabled in the global page,
* it is not fenced,
* it has an active job, or its dirty record asks for a cleanup window,
* its deficit is positive,
* its budget left in the current budget window is at least
  ``release_allowance + mstr_ack_timeout + slice_min``,
* ``coc_dfi`` can raise its PHY-master request (no PHY-update window open).

The slice limit is the smallest of the page's slice maximum (at most 4,096),
the deficit, and the budget left less the release allowance. The slice is
counted from the cycle the PHY-master request rises. The deficit and the budget
are charged one cycle for every cycle from the request rising to the
acknowledge falling, and each cycle is charged to the budget window in which it
falls. Budget windows are a free-running count of ``budget_window`` cycles,
common to all subchannels and counted from the release of reset.

The next candidate is chosen while the current slice runs, so a handoff costs
only the DFI handshake. The engine is free once the owner's slice has ended
and its busy flag has fallen, or once the owner is fenced, because a stuck
acknowledge must not block the others. A different candidate's request rises
two cycles after the old acknowledge falls. The deficit is credited at each
grant, and a subchannel passed over only for lack of deficit is credited once
per pass. Weight 0 is never granted. When the engine is free and the next candidate
cannot raise its PHY-master request (its PHY-update window is open), the
scheduler grants the first eligible, ready subchannel after the old owner
instead. The candidate keeps its round-robin turn and its deficit, and it is
granted once its request can rise. A fenced subchannel takes no submits, and
each one sets submit-dropped. The periodic timer runs only while the page is
enabled and unfenced. ``coc_dfi`` withdraws an unacknowledged PHY-update
request of the next candidate and holds off new ones until its PHY-master
request has risen, so a refused update request never delays a slice.

Fairness is measured per 262,144-cycle window, sliding by one cycle. A
subchannel's share is its charged cycles over all charged cycles in the
window, and it must lie within 0.05 of its weight's share, that is within 5%
of the window (13,107 cycles). This follows the budget reasoning below, and
it is looser than a 5% bound relative to each share, which a subchannel with
a small weight cannot meet with one slice a round.

Fairness condition. Let the round be the sum of the quanta of the requesting
subchannels plus, for each, one handshake (acknowledge latency and release)
and the unused tail of its slice. A subchannel's share of engine cycles stays
within 5% of its weight's share over every 262,144-cycle window when the round
is at most 13,107 cycles (5% of 262,144) and no quantum is clamped. The default
registers (``quantum_unit`` 256, weight 4) give a round of 8 quanta of 1,024
cycles, 8,192 cycles plus handshakes, which meets it. A subchannel with budget
left is granted within one round, so the grant bound is
``(NumSubch - 1) * (slice_max + mstr_ack_timeout + release_timeout + response_window + 64)``
cycles, 7 * (4,096 + 2,000 + 2,000 + 255 + 64) = 58,905 cycles at the register
limits and far less at the defaults. The response window appears because a
withdrawn update request of the next candidate must be allowed its crossed
grant before the PHY-master request rises. At the default registers the active-job
wait is below 7 * (1,024 + 2 * 200) = 9,968 cycles with the reference
controller model.

Settings whose smallest quantum is below the PHY-master acknowledge timeout
plus the costliest indivisible code step plus the release allowance can grant
a subchannel forever without progress. Firmware programs ``slice_min`` at
least as large as the costliest code step of its tables, and a write that
enables the engine while an enabled page has a quantum below
``mstr_ack_timeout + slice_min + release_allowance`` is refused with
``pslverr``.

Slices and the sequencer
------------------------

Each kind has a step table of 32 entries. A table holds a prologue, one or more
sweep steps with their parameters, and an epilogue. The prologue is every entry
before the first ``OP_SWEEP`` or ``OP_VREF``. The epilogue is every entry after
``OP_EPILOGUE`` up to ``OP_END``. Opcode zero ends a table. Command spacing
(tRCD, tRP, tMRD, read latency) comes from the entries' wait fields as cycle
counts. No DDR5 timing or mode-register address is a constant in the RTL.

A slice runs as follows.

1. The scheduler pulses ``slice_start`` with the grant. ``coc_dfi`` raises the
   PHY-master request in the next cycle, and the sequencer starts counting the
   slice limit.
2. When the window is granted, the sequencer first runs a cleanup if the dirty
   record asks for one (the exit entries of the recorded kinds and a restore
   of the swept fields from the shadow).
3. It loads the subchannel's context, runs the prologue of the current kind for
   the current rank, and resumes the sweep where it stopped.
4. Before each code step it checks that the step's worst-case cost, the
   write-back of the swept field and the epilogue all fit in the cycles left.
5. At the slice end it writes the swept field back from the shadow (restore
   writes), restores Vref, runs the epilogue and releases the request.

Costs are counted at the sequencer's guaranteed share of the delay port, one
write every two cycles. ``W`` is the number of writes per code
(``4*NumNibbles`` for a per-bit field, ``NumNibbles`` for a per-nibble field)
and ``g = max(burst_gap, 1)``. Each fit check needs the cost of the next piece
of work, plus the write-back of the swept field, plus the epilogue, plus 16
cycles, to be at most the limit less the cycles used.

.. list-table::
   :header-rows: 1

   * - Work
     - Cost in cycles
   * - code step
     - ``2*W + settle + bursts*g + data_timeout + NumNibbles + 8``, with ``bursts*g`` doubled for a write-first sweep
   * - commit group (all centers of a sweep)
     - ``2*W + NumNibbles + 8``
   * - write-back of the swept field
     - ``2*W``
   * - prologue, epilogue or another table entry
     - the sum of ``1 + wait_cycles`` over its entries
   * - a new kind or rank inside the slice
     - starts only if ``32 + 2*NumNibbles + 24`` cycles remain, for the table walk and shadow reads

The costs assume the command port accepts a command every cycle. A PHY that
stalls the command port longer can push a slice up to the ownership
watchdog, which fences the subchannel.

A code step runs in this order. At code 0 the eye is told that a new sweep
starts. Scratch writes of the code go to every bit (or nibble) of the swept
field in nibble order. The step waits until every write is done, then
``settle`` cycles, then starts the compare and issues ``bursts`` WR (write
first only) and ``bursts`` RD, at least ``g`` cycles apart. When the compare
result is in, the code and pass vector go to the eye, and the next code step
starts while the eye works. For a per-nibble field a nibble passes when all
four of its bits pass, and bit 0's center is committed.

After the last code, the sequencer waits for the eye, checks that the commit
group fits, and asks the eye to finish. Centers are committed in nibble order
as they stream out. An empty bit is skipped and the first one recorded. When
every bit of a nibble is empty the fault is a dead lane, otherwise an empty
eye. A sweep whose window is lost during its commits restarts at code 0 in
the next slice.

At the slice end the restore writes of the swept field and the epilogue run
side by side. The sequencer then waits for the last entry's wait, any MRR
data, every delay write and the eye, and pulses the release, the slice
result, a fence (on failure) and the job end together. An MRR holds the next
entry until its data returns, and missing data after ``data_timeout`` fails
the job with a data timeout after the epilogue. A job with no kind or no rank
of the build completes in its first window.

Sweep codes are scratch writes, which change the PHY and leave the shadow
alone. Final centers are commit writes, which update the PHY and the shadow
together. When write leveling commits a nibble's write DQS, the sequencer
commits each of that nibble's write DQ codes moved by the same amount in the
same window, so live writes always see a matched DQS and DQ pair.

Sweep reads and writes use the bank and row of the last ``OP_CMD`` ACT entry
run in the slice, and columns from zero in steps of 16 per burst, wrapping at
1,024. Each code step writes the code to every bit (or nibble) of the swept
field, waits ``settle`` cycles after the last write has transferred, issues
``bursts`` RD commands ``burst_gap`` cycles apart, and waits for the compare
result. With ``write_first`` set, it first issues ``bursts`` WR commands with
generated bursts, then the RDs.

Training in the tracked frame
-----------------------------

Tracking keeps running through a job, between its slices. At each slice start
the sequencer reads the tracked DQS codes (read DQS, write DQS) of the swept
rank from the shadow. When the swept field is itself a tracked DQS field, every
sweep code is offset by the tracking change since the kind began on that rank
(the base is captured in the kind's first slice), and a commit writes the
measured center plus that change. Read DQ and write DQ sweeps are
measured relative to DQS, which tracking already keeps in place, so they are
swept and committed without an offset. Offsetting them as well would correct
the drift twice.

When a training job commits a tracked field, the pending tracking moves for
that field, computed against the old code, are dropped, so the retrain result
wins. The integrator is kept.

Dirty record and cleanup
------------------------

Each subchannel keeps a dirty record of what a slice has changed and not yet
restored: the kind, its rank, the swept field, DRAM Vref and the training mode.
A fence does not clear it. When a fence is raised while the window still holds
(empty eye, dead lane, data timeout), the sequencer finishes the restore and
epilogue before releasing. When the window is already lost, the record stays
dirty. A dirty record makes an enabled, unfenced subchannel eligible without a
job, and its first window runs the cleanup before any job or tracking move.
Recovery is reported complete when the fence clears on a clean record, and
otherwise at the end of the cleanup. A slice that begins dirty runs only the
cleanup, and the job starts or continues at the subchannel's next grant. The
grant's ``new_job`` flag marks the first grant that carries the job, which
can be a cleanup grant. The sequencer then sets up the job's
context and runs only the cleanup, and the job's first sweep comes with its
next grant. After
reset every
record is dirty, so the first window of each subchannel runs the exit entries
of every kind, and tracking moves no field until it has been committed since
reset.

Compare datapath
----------------

The owner's read data is registered through a select, compared against the
expected pattern and reduced to an error count per bit per burst (0 to 16),
which is accumulated per bit with saturation at 4,095. The pipeline takes every
cycle with no stall. A compare step counts the first ``bursts`` valid read
bursts of the owner after it starts. At the end of the step, each bit passes
when its accumulated count is at or below the step's threshold.

Read data of a cycle holds 16 beats. Beat ``b`` of DQ ``d`` is bit
``b*4*NumNibbles + d`` of the capture word. The expected bit of beat ``b``,
DQ ``d`` is ``p[b] ^ d[0]``, where ``p`` is the beat pattern of the burst:

* fixed pattern: ``p`` is the step's 16-bit pattern field, the same for every
  burst;
* PRBS: ``p[0]`` to ``p[15]`` are 16 successive output bits of a PRBS-15
  generator (``x^15 + x^14 + 1``). The state ``s[14:0]`` is seeded from
  ``pattern[14:0]`` (zero is replaced by one) at each code step. Each step
  computes ``n = s[14] ^ s[13]``, outputs ``n`` and shifts
  ``s = {s[13:0], n}``. Successive bursts continue the sequence.

Write bursts of a ``write_first`` code step come from a second generator with
the same seed, in the same order, so the data read back should equal the data
written.

A data timeout is raised when ``data_timeout`` cycles pass with no burst while
bursts of the step are still missing. The count starts with the compare,
before the WR commands of a write-first step, so ``data_timeout`` must cover
the write phase plus the read latency. The counter restarts at the step start
and at every counted burst. A data timeout restores the codes and runs the
epilogue while the window holds, then fences.

An MRR result is the first valid read burst of the owner after the MRR is
issued. The device of nibble ``n`` returns its 8-bit value on DQ ``4n``, bit
``i`` on beat ``i``.

Eye search
----------

The eye unit turns the per-bit pass results of a sweep into one interval per
bit. Hysteresis ``H`` (1 to 7) keeps glitches shorter than ``H`` codes from
splitting or creating an eye. The result is defined on the circle of codes:

1. If the circle contains a run of at least ``H`` consecutive failing codes,
   rotate the sweep so that it starts right after the last such run.
   Otherwise the bit's eye is the whole circle when it has at least ``H``
   passes in a row (width ``N``, center code 0), and empty when it has not.
2. Scan the rotated sequence once. A run opens at the first of ``H``
   consecutive passing codes and closes after ``H`` consecutive failing
   codes. Its last code is the last passing code before those failures. A run
   still open at the end of the scan ends at its last passing code.
3. The longest run wins. Runs of equal length are broken in favour of the one
   whose first code is the smallest code number.
4. The center is ``(start + (len - 1) / 2) mod N`` with integer division, and
   the width is ``len``. A bit with no run has an empty eye.

The width is reported in an 8-bit field, so a whole-circle eye at
``CodeWidth`` 8 reads as width 0.

The RTL does not rotate. It scans from code zero, keeping per bit the open
run, the current streak, the longest closed run, the streak from code zero and
``E``, the last passing code before the first ``H`` consecutive failures. At
the end of the sweep, with ``Tp`` and ``Tf`` the passes and fails ending at
the top code and ``Lf`` the fails starting at code zero:

1. With no ``H`` failures in a row anywhere on the circle, the eye is the
   whole circle if ``H`` passes occur in a row anywhere, and empty otherwise.
2. If ``Tf + Lf >= H``, the scan result stands, and a run open at the top
   ends at its last passing code.
3. Otherwise a run open at the top continues across code zero to ``E``. With
   no run open at the top, ``Tp > 0`` and ``Tp`` plus the passes from code
   zero reaching ``H``, a run opens at ``N - Tp`` and ends at ``E``. The wrap
   run absorbs any scanned run that started before the first ``H`` failures.
4. The wrap run beats the longest closed run only if it is strictly longer.

This gives the same result as the rotation for every pass pattern, which the
eye unit testbench checks against an independent implementation of the
rotation on random and directed patterns.

A sweep is a START, then one CODE for every code from 0 upward, then a FINISH.
Results stream one per nibble, followed by a done pulse.

Write leveling and read gate use the same machinery as 0-to-1 transition
searches. Their result is the first code of the longest passing run, found
with the same hysteresis and wrap rules, and ``width`` is that run's length.
A nibble with no run has no edge and is a dead lane.

Write leveling issues its ``bursts`` samples as WR commands with no RD,
whatever ``write_first`` says, and each WR returns one per-nibble sample on
``wl_fb_i``. A nibble passes a code when a strict majority of its samples are
one. The committed write DQS is the edge plus the tracking change. When a
nibble's write DQS and write DQ were both committed before, each write DQ code
of the nibble is then committed as its shadow code plus the write DQS move,
in the same window, after the DQS commits.

A read-gate table holds two ``OP_SWEEP`` entries, ``DLY_GATE_COARSE`` first
and then ``DLY_GATE_FINE``. Each step of either stage writes both gate fields
of every nibble, and a write-back or cleanup of a gate field restores both.
``gate_dqs_i[n]`` is one when the gate opens at or after the first rising DQS
edge of the burst and zero in the preamble. The coarse stage sweeps every
coarse code with the fine code held at ``N/2`` and commits ``c1``, the first
code of the longest run of ones. The fine stage writes fine code ``f`` with
coarse ``c1`` when ``f < N/2`` and ``c1 - 1`` otherwise, so its window spans
half a cycle on each side of ``c1*N + N/2``. The fine edge ``e`` is committed
with coarse ``c1`` when ``e < N/2`` (the edge lies past the fine wrap, a
carry) and with ``c1 - 1`` otherwise (a borrow). The DQS edge must lie at
least half a cycle past coarse 0. A gate step has ``W = 2*NumNibbles``.
A write-leveling step counts ``bursts*g`` once, and its commit group costs
``11*NumNibbles + 8`` cycles.

For the 2D kinds, each Vref row's composite per-nibble interval goes into a row
history and is folded as the row completes. The trained point is the center of
the largest square inside the composite pass region, with one Vref row counted
as the step's ``codes_per_row`` delay codes.

Tracking
--------

Early and late counts are accumulated every cycle for every nibble of every
subchannel, except from the rise of that subchannel's PHY-master request to
the fall of its acknowledge. A subchannel's interval restarts, with its partial
counts dropped, when a move of it lands and when one of its jobs ends. When the
interval expires, its nibbles go through the shared PI datapath, one nibble a
cycle. The output passes the dead band, is limited to the programmed step and
becomes a pending read DQS move. The integrator holds while a move is pending.
A read DQS move applies to the nibble in every rank, in ascending rank order,
and is written as the shadow value plus the move (a delta write). Tracking
moves no field that has not been committed since reset.

A commit of a tracked field restarts the subchannel's interval and drops its
partial counts in the commit cycle, and also drops a PI result for that field
still in the datapath. Without this a move computed from counts taken before
the commit can land after it. A read DQS commit drops the nibble's pending
move for the committed rank only, because the other ranks still hold the code
that the move was computed against.

The loop works in exact integer arithmetic. Each nibble sums ``D``, the late
count less the early count of every valid phase-detector cycle, in a 21-bit
signed accumulator. A late sample means read DQS sampled early, so a positive
``D`` and a positive move add read DQS delay. The interval counts only
accumulating cycles and is ``track_interval`` or 256 cycles, whichever is
larger. Intervals are back to back: the next one starts in the cycle after an
expiry, and counts taken while the expired sums stream through the datapath
belong to it. While a subchannel's dirty record is set its counts are taken on
codes that may be scratch codes, so nothing is accumulated and the interval
restarts when the record clears.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - proportional and integral gains (``TRACK_GAIN``)
     - unsigned Q4.4, 16 is 1.0
   * - integrator ``I``
     - ``I + ki*D`` in 24 signed bits, kept at its old value when the move is limited
   * - output ``u``
     - ``kp*D + I`` in units of 2^-18 step, so at a gain of 1.0 one step takes 16,384 net late counts
   * - dead band (``TRACK_CTRL``)
     - whole steps, compared with the exact ``|u|``
   * - move
     - none while ``|u|`` is at or below the dead band, otherwise ``|u| / 2^18`` rounded half away from zero, limited to the step limit and to ``2^(CodeWidth-1) - 1``
   * - write-drift gain (``WR_DRIFT_GAIN``)
     - signed Q8.8
   * - write-drift state per rank and nibble
     - 16-bit baseline count and 10-bit signed applied correction, one word of the write-drift RAM

A move is limited when ``|u|`` is past the dead band and its rounded value
exceeds the step limit. The integrator then keeps its old value, because a
loop that can only move one step per update would otherwise wind up while it
pulls in a large offset and overshoot by several steps once it gets there.
Every value the integrator takes lies between its old value and a ``u`` of at
most 15.5 steps (the larger of the dead band and the step limit plus half a
step), so it stays below 16 steps (2^22) and needs no clamp.

The dead band is compared with the exact ``|u|`` rather than the rounded one,
so at a dead band of one step a move starts once ``|u|`` passes 1.0 rather
than 1.5. At a dead band of 0 a move still needs ``|u|`` of half a step, which
rounds to one. For example, with ``kp`` 16, ``ki`` 2, ``I`` at 0 and ``D`` of
20,000, the new ``I`` is 40,000 and ``u`` is 360,000, or 1.37 steps. That
moves one step at a dead band of 1 and nothing at a dead band of 2.

No intermediate value reaches 2^31, so the loop matches a double-precision
model with the same rounding and hold exactly. Against the real-valued output
the only difference is the rounding of ``u`` to whole steps, which is at most
half a step. While a move of a nibble is pending, its PI update is skipped, so
neither the integrator nor the move changes. Disabling tracking or a fence clears the integrators and
pending moves, and enabling tracking starts a fresh interval. A dirty record only holds them.

The tracking target (within two steps of the true center after lock, with
DQS ramping one step every 20,000 cycles plus one step of jitter) holds at the
register defaults: ``kp`` 16, ``ki`` 2, dead band 1, step limit 1 and an
interval of 4,096 cycles. These defaults assume a phase detector that gives 4
net late counts per cycle for each step of error, so that ``kp`` at 1.0 moves
the whole error in one update. A detector with a different count rate needs
``kp`` and ``ki`` scaled by the inverse ratio, and the interval must stay well
below 20,000 cycles so that one step per update can follow the ramp. The unit
test ``pi_numpy`` measures the worst distance and the lock time in
``make test``.

Write drift keeps, per rank and nibble, a baseline count and the correction
already applied. A baseline count (read in a write kind's epilogue) stores
the baseline and zeroes the rank's applied corrections and pending moves. A
measured count gives ``wanted = round(gain * (count - baseline) / 256)``,
clamped to 511, and the move is ``wanted - applied`` through the same dead
band and step limit. It is added to the applied correction when it lands.
Counts read before the rank's first baseline are ignored.

The baseline and applied correction live in a 1R1W RAM, one word per
subchannel, rank and nibble, which each count streams through one nibble a
cycle. A baseline count writes its words. A measured count reads them, and the
read also writes the word back with any landed move added, because a landing
arrives one write a cycle from the delay port and cannot wait for the read
port. Counts come from MRRs, so the next count of any rank arrives after the
stream of the last one has ended.

Each word has two flags in flops beside the RAM. The zero flag marks an
applied correction of zero whatever the RAM holds, and the landed flag marks
a move that has landed and is not yet added. The amount of a pending move is
kept per word as well, replaced by the issued value when its write is issued.
A word owes at most one landed move, because the next move of that word needs
a read first. The events act on a word as follows:

.. list-table::
   :header-rows: 1

   * - Event
     - Zero flag
     - Landed flag
     - Pending move
   * - write issued to the delay port
     - kept
     - kept
     - amount becomes the issued value
   * - write DQS delta lands
     - kept
     - set, and the amount is kept until the next read
     - cleared
   * - measured count reads the word
     - cleared, the RAM takes the sum
     - cleared, the amount is added to the applied correction
     - replaced by the new result
   * - write DQS or write DQ commit of the rank
     - set
     - cleared
     - cleared
   * - baseline count of the rank
     - set
     - cleared
     - cleared
   * - tracking disabled or fenced
     - kept
     - kept
     - cleared, the amount kept

A landing always sets the landed flag, even when a disable or fence has
cleared the pending move while its write was in flight, because the PHY took
the move. For example, a +1 move that lands on rank 0, nibble 2 and is
followed by a write-centering commit and the epilogue baseline is not added
to the fresh correction of zero, so a later count equal to the baseline moves
nothing. A +1 that lands just before the update acknowledge falls and fences
the subchannel is added at the first count read after recovery, so the same
drift is not applied twice. Commits and baselines come in PHY-master windows
and landings in PHY-update windows of the same subchannel, so they never meet
on a word in one cycle. A commit or landing on a rank whose count is
streaming drops the rest of that count.

A subchannel with pending moves raises its own PHY-update request. Requests of
different subchannels are independent. A batch is at most
``2*NumNibbles*NumRanks`` writes. Windows drain in grant order, the lower
subchannel first on a tie. A batch goes rank by rank in ascending order, read
DQS moves by nibble and then write DQS moves. With the port always ready and
tracking served every other cycle, a batch of ``W`` writes ends within
``2*W + NumRanks + 5`` cycles of its start, which is the later of its grant
and the last write of the batch granted before it, and with every window granted in
one cycle the last batch ends within
``NumSubch*(4*NumNibbles*NumRanks + NumRanks + 5) + 1`` cycles (697 at the
default build, 1,353 at the maximum). Each cycle in which the PHY holds
``dly_ready_i`` low adds one. The PHY-update type must cover this bound.

The step limit of a move is taken once, when the first write of the move is
issued to the delay port, because firmware can change the limit while moves
are pending. A move computed as +3 under a step limit of 3 therefore lands as
a move of 1 when the limit is 1 by the time its first write is issued. The
later ranks of a read DQS move carry the value issued to the first one, even
when the limit falls in the middle of the batch, so a change of the limit
never leaves the ranks of a nibble apart. With a step limit of 3, a +3 for
nibble 4 that is issued to rank 0 before firmware writes a limit of 1 also
moves rank 1 by 3. A write DQS move is one write, and the issued value is what
joins the applied correction. We read the requirement that tracking moves a
code by at most the programmed step per update in this sense: no write moves
its code by more than the step limit that was in force when the first write
of its move was issued. The step proof in ``make formal`` checks this.

The NumPy model of the loop (``dv/unit/pi_model.py``) replays a sequence file
written by a testbench and checks every read DQS move in it. It runs as
``python3 dv/unit/pi_model.py FILE`` and exits with 0 when every move matches.
Another script can import it and call ``check(path)`` or ``check_lines(lines)``,
which return the list of mismatches and a dictionary of figures, or drive the
``Loop`` class itself. The file holds one event a line, in cycle order, with
decimal fields separated by spaces:

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``B subch nibbles ranks code_width``
     - the build, first line
   * - ``C cycle s r n field``
     - commit of a field (``dly_field_e`` value), read DQS drops the pending move of that rank
   * - ``F cycle s``
     - tracking of subchannel ``s`` disabled or fenced, integrators and pending moves cleared
   * - ``E cycle s kp ki dead_band step D0 ... D(n-1)``
     - interval expiry with the page settings in force and the sum ``D`` of every nibble
   * - ``M cycle s r n field move step``
     - a tracking write that landed, with the step limit in force when the first write of its move was issued
   * - ``Z cycle``
     - end of the sequence, last line

The testbench that writes the file takes ``D`` from its own count of the
phase-detector inputs over the interval, so a mismatch in the sums shows up as
a move that the model does not predict.

Delay port and shadow
---------------------

``coc_dly`` takes write requests from the sequencer and from tracking. When
both wait, they alternate, so each is served at least every other cycle. The
write kinds are scratch (code to the PHY only), commit (code to the PHY and the
shadow), delta (shadow value plus a signed move, to the PHY and the shadow) and
restore (shadow value to the PHY). A sequencer write may transfer only while
its subchannel's PHY-master window is live, and a tracking write only while
its PHY-update window is live. A write waiting at the port is dropped, and
its source told, when its live flag has been low for two cycles in a row.
The first low cycle is not enough, because ``coc_dfi`` clears a window flag
one cycle after the acknowledge falls.

The shadow is a 1R1W RAM with one word per subchannel, rank and nibble. A
commit or delta is a pipelined read-merge-write at one write a cycle, with a
bypass for back-to-back writes to one word. The shadow word is written when
the write transfers at the port, so a dropped write leaves it unchanged.
Because the RAM returns old data when one word is read and written in the
same cycle, a write that lands in the read cycle is forwarded into the read
data, and the stage holding the next write to the port is a bypass source at
merge time. Only a write that transfers is a bypass source, so a dropped
write never leaks into the next merge, and drops happen at the port stage
only, one at a time and in issue order per source. The
read port serves the pipeline first, then sequencer reads, then APB readback,
and an APB read waits at most 16 cycles.

Handshakes and fencing
----------------------

``coc_dfi`` runs a PHY-master and a PHY-update state machine per subchannel
and never has both requests active on one subchannel. It exports a
window-granted flag per subchannel, and a live flag that is the window flag
and the acknowledge in the same cycle. Command and delay-port valids are gated
by the live flag of their subchannel, so a transfer never completes in the
cycle the acknowledge falls. Such a valid may fall without a transfer.

.. list-table::
   :header-rows: 1

   * - Fault
     - Detected by
     - Action
   * - PHY-master acknowledge not given within ``mstr_ack_timeout``
     - ``coc_dfi``
     - request withdrawn, slice charged, fenced
   * - acknowledge still high ``release_timeout`` cycles after its request falls
     - ``coc_dfi``
     - fenced
   * - acknowledge falls while its request is high
     - ``coc_dfi``
     - window closed at once, fenced, dirty record kept
   * - acknowledge rises with no request, outside a crossed grant
     - ``coc_dfi``
     - fenced
   * - PHY-master window held 4,096 cycles from the request rise
     - ``coc_dfi``
     - request withdrawn, fenced (ownership watchdog)
   * - PHY-update acknowledge not given within ``upd_ack_timeout``
     - ``coc_dfi``
     - request withdrawn, refusal counted, retried after ``upd_backoff``, never fenced
   * - PHY-update acknowledge rises within ``response_window`` cycles after a withdrawal
     - ``coc_dfi``
     - crossed grant: nothing is written, the acknowledge must fall within the release timeout, refusal counted
   * - read data missing past ``data_timeout``
     - ``coc_cmp``
     - codes restored and epilogue run while the window holds, then fenced
   * - empty eye or dead lane
     - ``coc_eye``
     - good bits committed, failing bit keeps its code, restore and epilogue, job stopped, fenced

The two state machines of a subchannel follow these rules, which the
handshake model of the protocol models document checks.

* The PHY-master request rises only when the PHY-update machine is idle, or
  backing off with its response window over, and the update acknowledge is
  low. A handoff can therefore take a response window on top of the
  acknowledge latency.
* The PHY-update request rises only when the PHY-master machine is idle with
  its acknowledge low, the subchannel is not the scheduler's next candidate,
  and its dirty record is clear.
* An update acknowledge that falls while its request is high fences at once.
  Moves that already transferred are in the PHY and the shadow together, so
  nothing is dirty.
* An update acknowledge that rises with no request and outside the response
  window fences, and so does an acknowledge of either kind that rises while
  the other handshake is open.
* A protocol fault on either handshake while a PHY-master window holds fences
  at once and counts as a lost window. Only an empty eye, a dead lane and a
  data timeout finish the restore and epilogue first.
* While fenced, both acknowledges are ignored except that either one high
  restarts the low-time count of a recovery.
* The update backoff must be at least the response window, so that a crossed
  grant is always seen while backing off. The backoff always lasts at least the
  response window.

Timeouts count exactly. A PHY-master request without an acknowledge stays
high for ``mstr_ack_timeout`` cycles and the fence is raised in the cycle it
falls. An acknowledge still high ``release_timeout`` cycles after its request
fell fences in that cycle. A timeout register of 0 acts as 1. The sequencer
must release by the cycle ``rise + limit - 1``, and a release in the cycle the
watchdog expires counts as a release. A sequencer fence (empty eye, dead lane,
data timeout) takes effect in the cycle after the acknowledge falls. An update
acknowledge first seen within ``response_window`` cycles after a withdrawal is
a crossed grant, and the backoff lasts at least the response window whatever
``upd_backoff`` says. A withdrawn request counts at most one refusal. When both
handshakes of a subchannel fault in the same cycle, the PHY-master cause is
reported. Type and rank fields are latched at the request rise and are zero
while the request is low.

A fence drops the subchannel's requests, flushes its queues and reports the
dropped jobs, stops its tracking and blocks its delay writes. Its status and
interrupt are set in its own page. Nothing of another subchannel changes.
Firmware recovers a subchannel by writing its recover bit. The fence clears
after both acknowledges have been low for ``recover_time`` cycles, and the
subchannel rejoins the round robin with a cleared deficit and fresh tracking
state. The acknowledge and release timeouts are limited to 2,000 cycles, so
detection and fencing land within 2,048 cycles of the cycle in which the
acknowledge should have changed.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Kind
     - Words
     - Content
   * - shadow
     - 1R1W
     - ``NumSubch*NumRanks*NumNibbles``
     - every committed code and its committed flags
   * - eye state
     - 1R1W
     - ``NumSubch*NumNibbles``
     - per-bit edge-search state and Vref row history
   * - step tables
     - 1-port
     - 256 (32 per kind)
     - one table per training kind
   * - write-drift state
     - 1R1W
     - ``NumSubch*NumRanks*NumNibbles``
     - baseline count and applied correction of each rank and nibble

The mode-register table, the sequencer context and the PI state are flops.
Arrays over 4,096 bits map to the ASAP7 fakeram and fakeregfile macros in
synthesis. After reset each RAM owner clears its RAM in an initialization
sweep, except the write-drift state, whose words are never read before a
baseline count has written them. APB accesses stretch and the engine cannot be enabled until every sweep
is done.

Reset
-----

``rst_ni`` is asserted asynchronously and released synchronously. While it is
asserted every output is low (the DFI requests, the command and delay valids,
``pready_o``, ``pslverr_o``, the status flags and the interrupts), every
register holds its reset value, and the RAM contents are undefined until the
initialization sweep that follows the release. No port accepts a transfer
while the logic behind it is in reset or in its initialization sweep.
