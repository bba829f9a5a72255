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
   record asks for one (a replay of a split pair, the exit entries of the
   recorded kinds and a restore of the swept fields from the shadow).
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
cycles, to be at most the limit less the cycles used. ``F`` is the number of
follow-up writes per code of a commit group, ``4*NumNibbles`` for the write DQ
codes that follow write leveling's write DQS and zero for every other sweep,
so the writes of a write-leveling commit group cost ``2*(W + 4*NumNibbles)``.

.. list-table::
   :header-rows: 1

   * - Work
     - Cost in cycles
   * - code step
     - ``2*W + settle + bursts*g + data_timeout + NumNibbles + 8``, with ``bursts*g`` doubled for a write-first sweep
   * - commit group (all centers of a sweep)
     - ``2*(W + F) + NumNibbles + 8``, plus ``8*NumNibbles`` for a paired commit (see Dirty record and cleanup)
   * - write-back of the swept field
     - ``2*W``
   * - prologue or epilogue
     - the sum of ``1 + wait_cycles`` over its entries, plus one cycle for every eight entries or part of eight
   * - another table entry
     - ``1 + wait_cycles``
   * - a new kind or rank inside the slice
     - starts only if ``32 + 2*NumNibbles + 24`` cycles remain, for the table walk and shadow reads

The extra prologue and epilogue cycles pay for the table RAM cycle that the
sequencer leaves free for APB after eight reads in a row. A single entry
can lose that cycle too, and the 16-cycle margin covers it. A scan of a
whole table loses at most four, which the 24 spare cycles of a new kind or
rank cover.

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
record is dirty, so the first windows of each subchannel run the exit entries
of every kind on every rank, and tracking moves no field until it has been
committed since reset.

A cleanup is split into pieces of one kind and one rank. A lost window leaves
one piece, the recorded kind and rank. The cleanup after reset has a piece for
every kind and every rank of the build (7 kinds on 4 ranks give 28), run in
kind order and then rank order. A piece is the pair replay if a pair record is
set, the restore of the swept field, the kind's exit entries, and the DRAM Vref
restore of that rank where the kind sets DRAM Vref. Each piece is fit-checked
like any other work, and the slice runs as many pieces as fit. The dirty
record keeps the next kind and rank, so the next grant continues there. Each
piece is indivisible, so the no-progress rule of Scheduling must count the
costliest one in ``slice_min``. We call it ``clean_max``, the largest over the
kinds of the programmed tables of

``32 + 2*NumNibbles + 24 + epilogue + 2*W + 18 + 16``

cycles, that is the table walk and shadow reads, the kind's epilogue, the
write-back of its swept field with the most writes, a pair replay and the
margin. Firmware programs ``slice_min`` at least as large as ``clean_max`` as
well as the costliest code step. A piece that does not fit in a whole slice is
never run, and the subchannel is granted again and again without progress.
For example, an epilogue of a PRE and an MRW, each with a 32-cycle wait,
costs 67 cycles, so at the default build ``clean_max`` is
76 + 67 + 80 + 34 = 257 cycles. That is just above the ``SLICE_MIN`` reset
value of 256, so these tables need a larger ``SLICE_MIN``. Their cleanup after
reset costs about 28 * 143 = 4,004 cycles at 4 ranks, so with a 1,024-cycle
quantum and a 200-cycle acknowledge wait it runs five pieces a slice over six
slices. A wait field holds up to 65,535 cycles, so a single entry can make a
piece larger than the 4,096-cycle slice maximum, and such a table cannot be
used.

Two commits come in pairs that live traffic must never see split: read gate
coarse with read gate fine, and write DQS from write leveling with the
matching write DQ move. The sequencer commits a pair one nibble at a time,
with the nibble's writes back to back (coarse and fine, or write DQS and then
the four write DQ codes), and it starts the next nibble only after every
write of the last one has landed or been dropped. At most one pair of a
subchannel can therefore be open. Its pair record holds the rank, the nibble,
the fields and every code of the pair. The record is set when the first write
of the nibble is issued and cleared once every write of it has landed.

A record still set when a window is lost makes the subchannel dirty, like the
rest of the dirty record, and survives a fence. The cleanup window then writes
the whole recorded pair again as commits before it restores the swept field
from the shadow. This rolls the pair forward, whichever of its writes had
landed, and leaves the PHY and the shadow holding the new pair. After a window
lost in a commit group, every nibble of the rank up to the last one whose
commit had started therefore holds its new pair, and every later nibble its
old one. A job that fails never stops inside a pair, because a failing nibble
is skipped whole and the job ends only after its commit group. Nothing is
committed between the two read-gate stages (see Eye search). The coarse edges
stay in the job context until the fine stage commits the final pair, and every
write-back in between restores the old pair from the shadow, so a job that
stops between the stages leaves the old working gate. After reset no record is
set (see Reset for a pair that the reset splits).

The wait for the landing costs 8 cycles per nibble on top of the writes, so
a read-gate commit group costs ``13*NumNibbles + 8`` cycles and a
write-leveling one ``19*NumNibbles + 8``. A cleanup with a pair record adds
``2*5 + 8 = 18`` cycles to its fit check.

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

Write leveling uses the same machinery as a 0-to-1 transition search. Its
result is the first code of the longest passing run, found with the same
hysteresis and wrap rules, and ``width`` is that run's length. A nibble with
no run has no edge and is a dead lane. The read gate has a search of its own,
described below.

Write leveling issues its ``bursts`` samples as WR commands with no RD,
whatever ``write_first`` says, and each WR returns one per-nibble sample on
``wl_fb_i``. A nibble passes a code when a strict majority of its samples are
one. The committed write DQS is the edge plus the tracking change. When a
nibble's write DQS and write DQ were both committed before, each write DQ code
of the nibble is then committed as its shadow code plus the write DQS move,
right after that nibble's write DQS commit and as one pair with it (see Dirty
record and cleanup).

A read-gate table holds two ``OP_SWEEP`` entries, ``DLY_GATE_COARSE`` first
and then ``DLY_GATE_FINE``. Each step of either stage writes both gate fields
of every nibble, and a write-back or cleanup of a gate field restores both.
A gate step has ``W = 2*NumNibbles``. We describe a gate by its position
``P = coarse*N + fine`` in fine codes, one coarse code being one cycle of
``N`` fine codes. ``gate_dqs_i[n]`` is one when the gate opens at or after the
first rising DQS edge of the burst and zero in the preamble, so on a clean
plant whose edge lies at position ``E`` a nibble samples one exactly when
``P >= E``. A nibble passes a step on a strict majority of ones.

The gate search does not go through the eye unit. Each stage steps
``k = 0, 1, 2, ...`` and looks for the first step ``k`` at which the steps
``k`` to ``k + H - 1`` all pass. That step is the nibble's edge in the stage.
A stage ends after the step in which its last nibble finds its edge, or after
its last step, and a nibble with no edge is a dead lane.

1. The coarse stage writes coarse ``k`` with fine ``N/2`` at step ``k``, for
   ``k`` from 0 to ``N - 1``. Its edge ``c1`` is the first coarse code whose
   sample point ``c1*N + N/2`` lies at or past the DQS edge. An edge at step 0
   means that the preamble was never seen, and the nibble is a dead lane.
2. The coarse stage commits nothing. The sequencer keeps ``c1`` of every
   nibble in the subchannel's job context until the fine stage ends, because
   the fine stage can start many slices later. Its commit group only checks
   for dead lanes, but it is still costed as a gate commit group. Live traffic
   between slices runs on the old pair, which the write-back restores. A
   committed interim pair such as (``c1``, ``N/2``) would lie anywhere from 0
   to ``N - 1`` codes past the edge, up to a cycle late, for the whole fine
   stage.
3. The fine stage starts half a cycle ahead of that sample point, at
   ``P0 = c1*N - N/2``, and step ``k`` writes position ``P0 + k`` for ``k``
   from 0 to ``N + H - 1``. In codes, steps below ``N/2`` borrow from coarse
   (coarse ``c1 - 1``, fine ``k + N/2``), and from ``N/2`` on the fine code
   has wrapped and carried into coarse (coarse ``c1``, fine ``k - N/2``).
4. The fine stage commits the pair of position ``P0 + k`` at its edge ``k``,
   that is coarse ``(P0 + k) / N`` and fine ``(P0 + k) mod N``.

On a clean plant the coarse stage brackets the edge,
``c1*N - N/2 < E <= c1*N + N/2``, so the fine edge is ``k = E - P0`` (1 to
``N``) and the committed pair is the edge itself: coarse ``E / N`` and fine
``E mod N``. This holds for every ``E`` from ``N/2 + 1`` to
``(N - H)*N + N/2``, wherever the edge lies against a coarse sample point or
the fine wrap. The fine stage runs ``N + H`` steps because an edge at the far
end of the bracket still needs ``H - 1`` passing steps behind it. Both stages
start from their step 0 whatever pair was committed before, so a gate that
is one cycle off ends at the cycle of the edge. For example, at ``N = 128``
and ``H = 3`` an edge at ``E = 1000`` (coarse 7, fine 104) gives ``c1 = 8``
(sample point 1,088), ``P0 = 960`` and fine edge ``k = 40``, so the pair
(7, 104) is committed. The coarse stage stops after step 10 and the fine
stage after step 42.

A write-leveling step counts ``bursts*g`` once.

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
the commit can land after it.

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
     - ``I = clamp(I + ki*D)`` in 24 signed bits
   * - output ``u``
     - ``kp*D + I`` in units of 2^-18 step, so at a gain of 1.0 one step takes 16,384 net late counts
   * - move
     - ``|u| / 2^18`` rounded half away from zero, no move at or below the dead band, limited to the step limit and to ``2^(CodeWidth-1) - 1``
   * - write-drift gain (``WR_DRIFT_GAIN``)
     - signed Q8.8
   * - write-drift state per rank and nibble
     - 16-bit baseline count, 10-bit signed applied correction

No intermediate value reaches 2^31, so the loop matches a double-precision
model with the same clamp and rounding exactly. Against an unclamped
real-valued loop the differences are the integrator clamp at 32 steps and
the rounding of ``u`` to whole steps (at most half a step). While a move of a
nibble is pending, its PI update is skipped, so neither the integrator nor
the move changes. Disabling tracking or a fence clears the integrators and
pending moves, and enabling tracking starts a fresh interval. A dirty record only holds them.

Write drift keeps, per rank and nibble, a baseline count and the correction
already applied. A baseline count (read in a write kind's epilogue) stores
the baseline and zeroes the rank's applied corrections and pending moves. A
measured count gives ``wanted = round(gain * (count - baseline) / 256)``,
clamped to 511, and the move is ``wanted - applied`` through the same dead
band and step limit. It is added to the applied correction when it lands.
Counts read before the rank's first baseline are ignored.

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

The mode-register table, the sequencer context and the PI state are flops.
Arrays over 4,096 bits map to the ASAP7 fakeram and fakeregfile macros in
synthesis. After reset each RAM owner clears its RAM in an initialization
sweep. APB accesses stretch and the engine cannot be enabled until every sweep
is done.

Reset
-----

The block has one clock and one reset domain. ``rst_ni`` is asserted
asynchronously and released through ``coc_rst_sync``, so every flop of the
block enters reset as soon as ``rst_ni`` falls and leaves it at the second
rising edge of ``clk_i`` after ``rst_ni`` rises. The first rising edge at which
the block (apart from the synchronizer) samples its inputs and changes state
is the third. Below, "the
first cycle after reset" is the cycle that ends at that edge.

While the reset is asserted, the outputs are as follows.

.. list-table::
   :header-rows: 1

   * - Output
     - In reset
   * - ``dfi_phymstr_req_o``, ``dfi_phyupd_req_o``
     - low, with their type and rank fields zero
   * - ``cmd_valid_o``, ``dly_valid_o``
     - low. The payloads (``cmd_o``, ``cmd_wdata_o``, ``dly_write_o``) carry no meaning while the valid is low and need not be reset
   * - ``pready_o``, ``pslverr_o``, ``prdata_o``
     - low and zero
   * - ``fenced_o``, ``busy_o``, ``trained_o``, ``tracking_o``, ``irq_o``
     - low

Every register takes the reset value of its table in the interface
specification, and every piece of control state is reset with it.

.. list-table::
   :header-rows: 1

   * - State
     - After reset
   * - global and subchannel pages
     - the listed reset values. Every page and the engine are disabled, the
       counters, ``ERROR``, ``ERROR_INFO`` and ``IRQ_STATUS`` are zero, and
       page ``STATUS`` reads ``0x10`` (dirty)
   * - mode-register table (flops)
     - every entry zero
   * - job queues and scheduler
     - queues empty, no active job, deficits zero, periodic timers stopped.
       Budget windows count from the release of reset
   * - handshakes
     - both state machines idle, no subchannel fenced
   * - sequencer
     - idle. Every subchannel's dirty record is set for every kind and its
       trained flag is clear
   * - tracking
     - integrators, accumulators and pending moves zero, and no field is
       counted as committed
   * - step-table, shadow and eye-state RAMs
     - undefined while the reset is asserted, then cleared by the
       initialization sweep

Each RAM owner sweeps its RAM one word a cycle, starting in the first cycle
after reset. The step table is written to zero (every entry ``OP_END``), every
shadow code to zero with its committed flag clear, and the eye state to
zero. The longest sweep has ``max(256, NumSubch*NumRanks*NumNibbles)`` words
(320 at the maximum build), and the global ``STATUS.init_done`` bit rises at
most three cycles after it ends.

No port accepts a transfer while the logic behind it is in reset or in its
initialization sweep. APB accesses stretch until ``init_done``, so the engine
and the pages cannot be enabled before it. The command and delay valids stay
low until firmware has enabled a page and the engine and a window has been
granted, and tracking writes nothing until a field has been committed since
reset. Read capture, training samples and phase-detector counts are ignored in
reset. Afterwards phase-detector counts are not accumulated while a dirty
record is set, so each subchannel accumulates only from its first cleanup on.

A transfer in flight when the reset asserts is handled as follows.

.. list-table::
   :header-rows: 1

   * - Transfer
     - When the reset asserts
     - In the first cycle after reset
   * - APB
     - ``pready_o`` stays low. A transfer in its access phase is dropped by
       the block, and a write that was already applied is lost with the
       register's reset
     - a transfer still held by the requester (``psel_i`` high) is taken as a
       new transfer and served once the initialization sweep is done, so a
       write is applied once, after the reset. A new setup phase is accepted
       and stretched the same way
   * - DFI PHY-master or PHY-update handshake
     - the request falls at once. A slice or update batch in progress ends
       with no release sequence, and the codes it wrote stay in the PHY
     - an acknowledge that is still high is an unexpected acknowledge. The
       subchannel is fenced (``ERROR`` cause 4), and firmware recovers it
       with the recover bit once the controller has dropped the acknowledge
   * - command or delay write
     - the valid falls at once without a transfer, whatever ``cmd_ready_i``
       or ``dly_ready_i`` does
     - no valid is high, and ``cmd_ready_i`` and ``dly_ready_i`` are ignored

A memory controller that follows the release rule drops its acknowledge
within the release timeout after the request falls. ``rst_ni`` must therefore
stay asserted for at least the release timeout when a window may be open, or
a healthy subchannel is fenced on the way out of reset.

After reset the PHY keeps whatever codes it held, including scratch codes of
an interrupted sweep. Because every dirty record is set, the first PHY-master
windows of each subchannel run the exit entries of every kind on every rank
before any job, so no DRAM stays in a training mode. The PHY codes are trained
again by the job that firmware submits after reset.

A reset can also land inside a paired commit, after a nibble's gate coarse
write has landed and before its fine write, or between write leveling's write
DQS and its write DQ. The pair record is reset with everything else, so no
cleanup replays that pair. The PHY then keeps a gate pair up to one cycle off,
or a write DQS without its matching write DQ, until the nibble is trained
again, in the same way as it keeps the scratch codes of an interrupted sweep.
Firmware must therefore retrain read gate and write leveling after a reset
before it relies on reads or writes of the subchannel.
