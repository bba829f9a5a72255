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
deficit is capped at ``q + e``, one quantum plus the deficit swing
``e = slice_min + release_timeout + 80`` of the page. The swing covers the
unused tail of a slice, which is shorter than ``slice_min + 16`` cycles when
``slice_min`` covers the costliest piece of work of the tables, and an overrun
of at most the release timeout plus 64 cycles. The cap keeps the deficit
bounded and still carries every unused tail to the next visit. The deficit is
cleared whenever the subchannel has neither a job nor a cleanup to run.

A subchannel is eligible when all of these hold:

* the page is enabled and the engine is enabled in the global page,
* it is not fenced,
* it has an active job, or its dirty record asks for a cleanup window,
* its deficit plus one quantum is positive, because the visit's credit comes
  before the test,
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
only the DFI handshake. The candidate is the first subchannel at or after the
round-robin pointer that is eligible apart from its PHY-master readiness, and
``coc_dfi`` holds off its PHY-update requests. The engine is free once the
owner's slice has ended and its busy flag has fallen, or once the owner is
fenced, because a stuck acknowledge must not block the others. A different
candidate's request rises two cycles after the old acknowledge falls. Each
grant other than a stand-in grant (below) moves the pointer to the subchannel
after the one granted.

The deficit is credited once per turn, as in classic deficit round robin. At
its turn a subchannel gets one quantum (capped at ``q + e``) and is granted
in the same turn if the credited deficit is positive. A subchannel whose
deficit is still not positive after the credit is passed over and keeps the
credit. A slice whose acknowledge comes within its limit charges at most its
limit plus the release timeout plus 64 cycles, so its deficit does not fall
below ``-(release_timeout + 64)``. The no-progress rule below keeps every
quantum above that, so one credit makes such a deficit positive, and every
subchannel that has work is granted at each of its turns. For example, at
weights 2,1,...,1, quantum unit 392 and release timeout 200, a slice of page 0
that runs to its limit of 784 and releases in 150 cycles leaves a deficit of
-150, and its next turn credits 634 and grants it.

An acknowledge that comes after the limit is not covered. That slice charges
the whole acknowledge wait and the release, its deficit falls further, and
its turns can be skipped. This cannot happen while every quantum is at least
``mstr_ack_timeout + release_timeout + 64``, which the rules do not require.
When no subchannel can be granted and some that can raise their requests lack
deficit, they are all credited, again until one of them can be granted.
Weight 0 is never granted.

When the engine is free and the candidate cannot raise its PHY-master request,
the scheduler does not wait for it, because a PHY-update window held open by
delay-port backpressure has no bound. From the next cycle a stand-in is
announced and granted for one slice: the first eligible subchannel that can
raise its request, at or after a second pointer that starts at the candidate
and moves past each stand-in. The round-robin pointer stays on the candidate
and passes are not credited for a stand-in grant, so the candidate keeps its
turn and its deficit, and it is granted at the next handoff at which its
request can rise. While a stand-in runs, the candidate stays announced, so
``coc_dfi`` holds off its new update requests and only the window already
open must drain. For example, at the defaults with eight pages, a window of
page 7 acknowledged when page 6 is granted may stay open about 900 cycles,
past the end of page 6's visit. Page 0 then stands in for one slice and page 7
is granted after it. A fenced subchannel takes no submits, and each one
sets submit-dropped. The periodic timer runs only while the page is enabled
and unfenced. ``coc_dfi`` withdraws an unacknowledged PHY-update request of
the next candidate and holds off new ones until its PHY-master request has
risen, so a refused update request never delays a slice.

Fairness
~~~~~~~~

Fairness is measured per 262,144-cycle window, sliding by one cycle, while
every enabled subchannel requests retraining without a break. A subchannel's
share is its charged cycles over all charged cycles in the window, and its
target share is its weight over the sum of the weights of the enabled
subchannels. The share must lie within 5% of the target share, relative to that
share, in every window::

   |share - target| <= 0.05 * target

At eight equal weights the target is 0.125, so a subchannel may be off by
0.00625 of the window (1,638 cycles) and no more.

The bound follows from the deficit. Each visit of a subchannel that always has
work charges its quantum on average, because the deficit carries what a slice
leaves unused and what it overruns. Before a credit the deficit of page ``j``
stays within a range of ``e_j``, so one visit charges at most ``q_j + e_j``.
With ``R = sum(q_j + 8)`` over the enabled pages (8 cycles of each handoff are
charged to nobody), ``rho_s = q_s / R`` and ``E = sum(e_j)``, subchannel
``s`` receives ``rho_s`` of any stretch of time give or take
``(1 - rho_s) * (q_s + 2*e_s)`` for its own visits and deficit, and
``rho_s * (E - e_s)`` for the deficits of the others, which move its visits in
time. Dividing by ``rho_s * 262,144`` and asking for 5% at most gives the
fairness rule. Every enabled page ``s`` must satisfy

* ``q_s + e_s <= slice_max_s``, so the quantum is not clamped and a credited
  deficit fits in one slice, and
* ``(R - q_s) * (q_s + 2*e_s) + q_s * (E - e_s) <= 13,107 * q_s``,

with ``q_j = weight_j * quantum_unit`` and ``e_j = slice_min +
release_timeout_j + 80``. In ``R`` a clamped quantum counts at its slice
maximum, because that is what its page takes each round. The rule also assumes that ``slice_min`` covers the
costliest code step, commit group or table entry of the tables (firmware owns
the tables, so this part is not checked) and that no budget runs out, because
a budget deliberately caps a share below the weight's share. It counts every
slice as one of a long job. A slice in which a job ends stops early, and the
next credit keeps at most ``e`` of what it left, so each job end can cost its
subchannel up to ``q - e`` cycles, which the rule does not count. The
scheduler unit test ends jobs after 1 to 12 slices and stays inside 5%.

The rule is a condition on settings, and it is flagged, never refused: a page
outside it shows ``STATUS.fairness_unmet`` (bit 7) while it is enabled. A
refusal would forbid legal settings such as acknowledge timeouts near their
2,000-cycle limit, whose handshakes alone make a round too long to hold 5% of
a small share. ``coc_regs_check`` evaluates the rule on the current settings,
one page a cycle, so the flag follows a write within ``2*NumSubch + 6`` cycles.

The default registers (``quantum_unit`` 128, weight 4, ``slice_min`` 128,
release timeout 200, slice maximum 4,096) give ``q`` 512 and ``e`` 408 on
every page, and the rule's bound at eight enabled pages is 4.7%. That
``slice_min`` does not cover the costliest work of real tables, though. A
write-leveling commit group at ``NumNibbles`` 10 needs a ``slice_min`` of at
least 198, and a code step at the default data timeout of 256 needs 294. At
the default acknowledge and release timeouts of 200 and eight equal pages, no
quantum that the no-progress rule accepts meets the fairness rule once
``slice_min`` is 186 or more. The best bound is 5.1% at ``slice_min`` 198
(quantum 464) and 6.2% at ``slice_min`` 294 (quantum 560, the smallest the
no-progress rule then accepts), so the 5% target is not met at the default
timeouts with a legal ``slice_min``. It is met at ``slice_min`` 294 and
quantum 560 when the release timeout is 52 cycles or less (4.8% at 32), where
the memory controller releases that fast. These figures are the rule's,
computed from its formula, and not measured. A
share of only a few minimum slices per window cannot be held to 5% by any
slicing scheduler, and the rule says how few is too few. At the default slice
minimum, release allowance and timeouts, the widest weight spread the rule
accepts is about 2.3 to 1, for example one page at weight 16 and seven at
weight 7 with quantum unit 56. The widest spread of the form ``k,1,1,1,1,1,1,1`` is 2 to 1, accepted
with quantum units 392 to 442 (392 is the smallest unit the no-progress rule
accepts at weight 1). The top-level weighted fairness test runs at weights
2,1,1,1,1,1,1,1 and quantum unit 400.

Grant bound and job wait
~~~~~~~~~~~~~~~~~~~~~~~~

A subchannel with budget left that can raise its request is granted at its
turn, because one credit makes its deficit positive and the pointer never
moves past a candidate that cannot raise its request. So at most one
visit of every other enabled page comes first, the owner's visit in progress
included. One visit of page ``j`` takes at most

``v_j = slice_max_j + release_timeout_j + response_window_j + 64``

cycles from the engine becoming free to the engine becoming free again. The
acknowledge wait is inside the slice limit, because the no-progress rule below
keeps ``slice_max_j`` at least ``mstr_ack_timeout_j + slice_min``, so a
window opening just before its timeout still ends within the slice maximum.
The response window appears because a withdrawn update request of the next
candidate must be allowed its crossed grant before the PHY-master request
rises, and 64 cycles cover the handoff and the settling of the deficit. The
grant bound of subchannel ``s`` is the sum of ``v_j`` over the other enabled
pages. It also bounds the wait of an active job for the engine, from the job
becoming active to its first slice and between any two of its slices, as long
as its budget lasts. A job whose budget is spent waits for the next budget
window by design, and that wait is not a wait for the engine. The bound
assumes that acknowledges come within the slice limit (Scheduling), and
that a candidate's update window, opened before it was announced,
closes within the visit in progress. Each stand-in slice granted while it is
still open adds one visit of the stand-in to the wait. The batch drain is not
stopped at the announcement, so this part of the bound depends on the
delay port and is not enforced.

Grant rule. The grant bound of every enabled page must be at most 40,000
cycles, the wait target. At the register limits the bound would be
7 * (4,096 + 2,000 + 255 + 64) = 44,905 cycles, so such settings are refused.
At the defaults it is 7 * (4,096 + 200 + 8 + 64) = 30,576 cycles. With both
PHY-master timeouts at 2,000, slice maxima up to 3,642 are accepted at eight
enabled pages.

No-progress rule
~~~~~~~~~~~~~~~~

Settings whose quantum is below the PHY-master acknowledge timeout plus the
costliest indivisible code step plus the release allowance can grant a
subchannel forever without progress. Firmware programs ``slice_min`` at least
as large as the costliest code step of its tables. Every enabled page must
have ``weight * quantum_unit`` and ``slice_max`` both at least
``mstr_ack_timeout + slice_min + release_allowance``. Its quantum, clamped at
its slice maximum, must also be greater than ``release_timeout + 64``, so that
one credit lifts the deficit left by any slice acknowledged within its limit
above zero and no turn is skipped (Scheduling).

Checked writes
~~~~~~~~~~~~~~

``coc_regs_check`` applies the grant rule and the no-progress rule to the
settings a write would leave. A write that sets the engine enable is refused
with ``pslverr``, and changes nothing, when the settings break either rule.
While the engine is enabled, a write to a global ``QUANTUM``, ``SLICE_MIN`` or
``RELEASE_ALLOW``, or to a page ``CTRL``, ``WEIGHT``, ``SLICE_MAX``,
``MSTR_TIMEOUT`` or ``UPD_TIMEOUT`` is refused in the same way when the
settings after it would break either rule. Both rules are evaluated over the
enabled pages, so disabling a page is never refused, and while the engine is
enabled the settings always meet both rules.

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

``rst_ni`` is asserted asynchronously and released synchronously. While it is
asserted every output is low (the DFI requests, the command and delay valids,
``pready_o``, ``pslverr_o``, the status flags and the interrupts), every
register holds its reset value, and the RAM contents are undefined until the
initialization sweep that follows the release. No port accepts a transfer
while the logic behind it is in reset or in its initialization sweep.
