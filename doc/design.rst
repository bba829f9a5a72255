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
DRAM clock. There is one active-low reset, which ``coc_rst_sync`` samples so
that the block enters and leaves reset just after a rising edge of the clock.
Ports, registers and tables are specified in the interface specification
(Cochin-PHY interface specification). This document gives the behaviour and
every number that verification needs.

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
slot across as many slices as it needs, until it completes or fails. A slice
does not end with its job. When a job completes with limit left, the slice
goes on with the subchannel's next job, taken in the same class order (Job
ends inside a slice), so one slice can finish one job and start the next, or
carry several short jobs. A submit to a full queue is dropped and sets the
page's submit-dropped error. A periodic timer that fires while the periodic
queue is full counts a missed job.

Jobs of one subchannel run one at a time, because later kinds depend on the
results of earlier ones. The 40,000-cycle wait bound therefore covers the wait
of a subchannel's active job, from becoming active to its first slice and
between any two of its slices. A job that starts inside the slice of the job
before it becomes active in that slice and does not wait at all.

Scheduling
----------

The scheduler visits subchannels in round-robin order and credits each visit
with a quantum of ``weight * quantum_unit`` cycles. Two terms recur below.
The overrun margin ``o = 16 + port_stall`` (``PORT_STALL``, ``L`` for short)
is the most a slice's PHY-master request may stay high past its limit: 16
cycles of slice end plus the port stalls that a PHY meeting ``L`` may add
(Handshakes and fencing). The page's effective slice maximum is
``slice_max' = min(slice_max, 4,096 - o)``, so that such a slice still ends
before the 4,096-cycle ownership watchdog. The quantum is clamped at
``slice_max'``, and the clamp is shown in the page status. The quantum the
scheduler credits is the one the register block computes (Checked writes).

The deficit is capped at ``q + e``, one quantum plus the deficit swing
``e = slice_min + 32 + L``. The swing covers the unused tail of a slice,
which is shorter than ``slice_min + 16`` cycles because ``slice_min`` covers
the costliest first piece of work of the tables (the table rule below), and
the overrun margin. A job end does not lengthen the tail, because the slice
then goes on with the next queued job and stops only where a piece of work
does not fit (Job ends inside a slice). The cap keeps the deficit bounded and
still carries every unused tail to the next visit. A write that lowers the
cap during a slice takes effect when the request falls, because the slice was granted against
its credited deficit and capping it in flight would charge the rest of the
slice below the floor. The floor is ``-o``: the deficit is not charged below
it, which a slice of a PHY that meets ``L`` never reaches. The deficit is
cleared whenever the subchannel has neither a job nor a cleanup to run.

A subchannel is eligible when all of these hold:

* the page is enabled and the engine is enabled in the global page,
* it is not fenced,
* it has an active job, or its dirty record asks for a cleanup window,
* its deficit plus one quantum is positive, because the visit's credit comes
  before the test,
* its budget left in the current budget window is at least
  ``b + mstr_ack_timeout + slice_min``, with the budget reserve
  ``b = max(release_allowance, release_timeout) + o``,
* ``coc_dfi`` can raise its PHY-master request (no PHY-update window open).

The slice limit is the smallest of ``slice_max'``, the deficit, and the
budget left less ``b``. The reserve holds the longest release the handshake
unit accepts and the overrun, so the DFI occupancy of a window stays within
the budget for every release up to the release timeout and every PHY that
meets ``L``. The scheduler reads these settings when it computes the limit
at the grant, so a later write changes the next slice, not this one. The slice is
counted from the cycle the PHY-master request rises. The deficit is charged
one cycle for every cycle from the request rising to the request falling, which
is the slice itself. The release, from the request falling to the acknowledge
falling, and the handoff to the next owner are charged to nobody's deficit,
because a slow memory controller would otherwise cost the subchannel its next
turn. The budget is charged one cycle for every cycle from the request rising
to the acknowledge falling (the DFI occupancy), and each cycle is charged to
the budget window in which it falls. Budget windows are a free-running count of ``budget_window`` cycles,
common to all subchannels and counted from the release of reset. A
``BUDGET_WINDOW`` write applies to the window in progress. Its count goes on,
and the window ends once the count reaches the new value, or in the next
cycle when the count has already passed it.

The next candidate is chosen while the current slice runs, so a handoff costs
only the DFI handshake. The candidate is the first subchannel at or after the
round-robin pointer that is eligible apart from its PHY-master readiness, and
``coc_dfi`` holds off its PHY-update requests, except those of an overdue
candidate (Overdue tracking updates below). The engine is free once the
owner's slice has ended and its busy flag has fallen, or once the owner is
fenced, because a stuck acknowledge must not block the others. A different
candidate's request rises two cycles after the old acknowledge falls. Each
grant other than a stand-in grant (below) moves the pointer to the subchannel
after the one granted. A subchannel that is eligible when the current owner is
granted is announced (``next_candidate_o``) in the cycle in which the owner's
PHY-master request rises. One that becomes eligible later, after a submit or
a credit, is announced four cycles after that change at the earliest, because
its eligibility passes two register stages.

The deficit is credited once per turn, as in classic deficit round robin. At
its turn a subchannel gets one quantum (capped at ``q + e``) and is granted
in the same turn if the credited deficit is positive. A subchannel whose
deficit is still not positive after the credit is passed over and keeps the
credit. A slice charges at most its limit plus the overrun margin, and its
limit is at most its credited deficit, so its deficit never falls below
``-o``. The no-progress rule below keeps every clamped quantum at least
``mstr_ack_timeout + slice_min + o``, so one credit lifts such a deficit to at
least ``mstr_ack_timeout + slice_min``. The limit of the next slice then holds
the longest acknowledge wait and a first piece of work after it, every
acknowledge comes within its limit, and every subchannel that has work is
granted at each of its turns. A slice limited by its budget is as long,
because eligibility asks for ``b + mstr_ack_timeout + slice_min`` of budget
left. For example, at the defaults a slice of page 0 that runs to its limit
of 540 leaves a deficit of 0, or -32 at worst. Its next turn credits at
least 508 and grants it, and an acknowledge after 63 cycles still leaves at
least 445 cycles, one more than the costliest first piece of the example
tables (444). However late the controller releases, the release is not
charged to the deficit and cannot cost a turn.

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
request can rise. The stand-in itself is credited one quantum at its grant,
as at a turn, and must be eligible, so its deficit (at least ``-o`` before
the credit) gives it a limit of at least ``mstr_ack_timeout + slice_min``
under the no-progress rule, and its slice leaves the deficit at ``-o`` or
above. A
stand-in other than the old owner raises its request three
cycles after the old acknowledge falls. When the old owner is its own
stand-in, or passes had to be credited first, the stand-in waits for its
deficit to settle and is granted after the handoff settling of three cycles.
While a stand-in runs, the candidate stays announced, so
``coc_dfi`` holds off its new update requests, unless it is overdue, and only
the window already open must drain. For example, at the defaults with eight pages, a window of
page 7 acknowledged just before page 7 is announced closes within 89 cycles
of the announcement at the default build (53 for the batch stop in Tracking,
4 for the request to fall and the release timeout of 32). If page 6's visit ends sooner, page 0 stands
in for one slice and page 7 is granted after it. A fenced subchannel takes no submits, and each one
sets submit-dropped. The periodic timer runs only while the page is enabled
and unfenced. ``coc_dfi`` withdraws an unacknowledged PHY-update request of
the next candidate and holds off new ones until its PHY-master request has
risen, so a refused update request never delays a slice beyond the visit in
progress.

Overdue tracking updates
~~~~~~~~~~~~~~~~~~~~~~~~

The hold on the candidate's update requests would starve tracking on a
subchannel that retrains without a break. With two pages enabled such a
subchannel is either the owner or the announced candidate in nearly every
cycle, and with one page in every cycle, so its PHY-update request would never
rise. A subchannel is therefore overdue once a tracking move of it has been
pending for a quarter of a tracking interval, ``max(track_interval, 256)/4``
cycles of wall clock counted from the cycle a move became pending while none
was, and the hold is lifted for an overdue candidate in two cases:

* while another subchannel owns the engine, its PHY-master request is high
  and ``elapsed + c_s < limit``, where ``elapsed`` counts the cycles since
  that request rose and ``limit`` is its slice limit, with the close term
  ``c_s = floor(8*(S + 2)/7) + 4 + response_window_s + release_timeout_s``
  and ``S`` from the batch stop of Tracking,
* while the engine is idle (its handoff settled) and no other subchannel is
  eligible.

Once a lift ends, the hold is back, so an unacknowledged request is withdrawn
and a draining batch stops as at an announcement (Tracking). A window lifted
in the first case therefore closes by the owner's ``rise + limit``, or within
``c_s`` of the owner's request falling when that slice ends sooner, which is
inside the owner's visit of Grant bound and job wait. The scheduler waits for
such a candidate and grants no stand-in for it. In the second case the
scheduler holds the candidate's grant until its lifted request has risen and
fallen, the batch is not stopped, and the engine waits for the window, for at
most
``NumSubch*(NumNibbles + 1) + 5 + upd_ack_timeout + floor(8*(B + 2)/7) + 4 + release_timeout``
cycles (Tracking, where the first term is the longest deferral of a request
by an expiry), and a subchannel that becomes eligible meanwhile ends the lift and
stands in for one slice. A subchannel gets one lifted request per turn, and
its grant starts the next, so a controller that refuses every update window
costs a lone subchannel at most ``upd_ack_timeout + response_window`` cycles
before each slice.

For example, at the default build with the register defaults (``c_s`` is
53 + 4 + 8 + 32 = 97 and the slice limit 540) and two pages retraining
without a break, page 0 becomes overdue 1,024 cycles after a move becomes
pending. Its request may then rise in the first 443 cycles of page 1's slice,
a batch of 40 writes ends within 87 cycles of its grant, and page 0 is
granted at its turn as before. With one page enabled the page's request
rises after its slice, and the next slice is granted once the window has
closed.

Rest of a lone tracking page
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tracking counts only live reads, which a subchannel takes only between its
own slices. When it is the only subchannel with work, back-to-back slices
would leave it a few live cycles per slice. So when the candidate is the
subchannel whose slice ended last, the engine is idle, no other subchannel is
eligible or short of deficit, its tracking is enabled and its dirty record is
clear, the scheduler holds its grant until the engine has been free for as
many cycles as that slice's request was high. A lone page that retrains
without a break therefore trains at about half duty and takes live reads in
the other half.

The rest ends one cycle after another subchannel becomes eligible or short of
deficit. By then an eligible one has become the candidate and is granted at
its turn, and a short one is credited at the resting page's grant, both as
without the rest. Every other page's share, wait and grant is therefore
unchanged. A rest is not charged to the
deficit or the budget. An overdue page may open its lifted update window
during its rest (Overdue tracking updates), which then counts toward the
rest.

For example, with one page at the register defaults retraining read DQ
without a break, slices of about 540 cycles alternate with rests of the same
length, so an interval of 4,096 counting cycles spans about 8,200 cycles of
wall clock, as with two pages.

Fairness
~~~~~~~~

Fairness is measured per 262,144-cycle window, sliding by one cycle, while
every enabled subchannel requests retraining without a break. A subchannel's
share is its charged cycles (its PHY-master request high) over all charged
cycles in the window, and its target share is its weight over the sum of the
weights of the enabled subchannels. The share must lie within 5% of the
target share, relative to that share, in every window::

   |share - target| <= 0.05 * target

At eight equal weights the target is 0.125, so a share may be off by 0.00625,
which at the defaults is about 1,500 of the charged cycles of a window.

The target is measured on request-high cycles only, because those are the
engine's cycles. The engine works for a subchannel only while its PHY-master
request is high. The release that follows belongs to the memory controller,
which is finishing its own handover while the engine already waits for the
next owner. A page whose controller releases slowly therefore holds more wall
time than its share, and the releases and handoffs of every page only stretch
the round.

We bound the error of one page ``s`` in three steps. The terms are, over the
enabled pages:

* ``q_j = weight_j * quantum_unit``, the quantum of page ``j``,
* ``e_j = slice_min + 32 + L``, its deficit swing, which is the longest
  unused tail ``T = slice_min + 16`` plus the overrun margin ``o``,
* ``h_j = release_timeout_j + response_window_j + 8``, the most that one visit
  of page ``j`` leaves charged to nobody (its release and the handoff after it),
* ``Q``, ``E`` and ``H``, the sums of ``q_j``, ``e_j`` and ``h_j``, and
  ``R = Q + H``,
* ``rho_s = q_s / Q``, the target share, and ``W = 262,144``,
* ``C_s`` and ``C``, the charged cycles of page ``s`` and of every page in a
  window.

First, each page's charges follow its credits. A slice is granted with its
deficit as its limit and ends with less than ``T`` of that limit unused or at
most ``o`` past it, so the deficit before each credit lies between ``-o`` and
``T``. The credit lifts it below ``q_j + T``, which is under the cap of
``q_j + e_j``, and the floor of ``-o`` is never reached, so neither of them
ever drops or adds a cycle. A run of ``m`` consecutive slices of page ``j``
then charges exactly ``m * q_j`` plus the deficit before the first credit
less the deficit after the last slice, which is ``m * q_j`` give or take
``e_j``. The deficit stays the limit only while the budget does not limit
the slice and ``q_j + e_j <= slice_max'_j``. A shorter slice maximum would
cut the slice and leave the deficit to pile up against the cap, and then the
page takes less than its weight's share.

Second, the slices run in round-robin order, because every page always has
work and every visit is granted at its turn (the no-progress rule). The
slices that overlap a window are therefore a contiguous run of the cyclic
page order, and all but the first and the last lie wholly inside it. Say
page ``s`` has ``k`` slices wholly inside. Every other page then overlaps the
window with at most ``k + 1`` slices, one between each two of page ``s`` and
one at either end. We count the cut slices as empty for ``s`` and as whole
for the others, which gives ``C_s >= k * q_s - e_s`` and
``C_j <= (k + 1) * q_j + e_j``, and so

``C_s - rho_s * C = (1 - rho_s) * C_s - rho_s * (C - C_s) >= -B_s / Q``

with ``B_s = (Q - q_s) * (q_s + e_s) + q_s * (E - e_s)``. The case in which
page ``s`` has one slice more than the others gives the same bound from above,
so ``|C_s - rho_s * C| <= B_s / Q`` in every window. The page's own swing
enters once and every other page's swing once, weighted by ``rho_s``.

Third, the window holds enough charged cycles. Every cycle of it is charged
or belongs to a release or a handoff. If the slices wholly inside make ``k``
full rounds and part of another, the visits that overlap the window number
at most ``k + 2`` for each page, both as owner and as the next candidate
whose response window delays the handoff. The uncharged time is therefore at
most ``(k + 2) * H``, while the first step gives ``C >= k * Q - E``. Taking
``k`` out of the two gives ``C >= F / R`` with the floor

``F = Q * (W - 2*H) - E * H``.

The relative error is ``|C_s - rho_s * C| / (rho_s * C)``, at most
``B_s * R / (q_s * F)``, and asking for 5% at most gives the fairness rule.
It holds when every enabled page has ``q_j + e_j <= slice_max'_j``, ``F`` is
positive, and page ``s`` has

``20 * R * B_s <= q_s * F``.

A page whose quantum and swing do not fit in its slice maximum puts every
enabled page outside the rule, its own and all the others, because its share
falls short of its weight and every other target moves with it. The checker
evaluates every condition exactly, without a divide.

For example, at the defaults (``q`` 540, ``e`` 492 and ``h`` 48 on eight
equal pages) ``Q`` is 4,320, ``E`` 3,936, ``H`` 384 and ``R`` 4,704, so
``B_s`` is 5,760,720 and ``F`` is 1,127,632,896. A page may then be off its
target by 1,333.5 cycles in a window that holds at least 239,717 charged
cycles, which is 4.45% of its share. These figures are computed from the
formula.

The derivation also needs every slice to end within ``o`` of its limit, which
a PHY that meets ``L`` does, no stand-in grant (Scheduling), and no wait for an
overdue candidate's window past the owner's release. Such a wait comes only
after a slice that ends before its limit while a lifted window is open, and
lasts at most ``c_s``. At eight pages at the defaults a visit lasts at most
660 cycles, less than the quarter interval of 1,024, so a candidate becomes
overdue only when its last window was refused or closed before writing its
moves. A stand-in
slice is an extra credited visit out of turn, so each one in a window can add
a quantum of the stand-in to the error of page ``s`` (``rho_s * q_j`` when
page ``j`` stands in, ``(1 - rho_s) * q_s`` when ``s`` does itself). Their
number has no bound while a PHY-update window is held open, so the rule does
not count them.

The scheduler unit test drives every page with work and slice ends chosen to
push one page's error up (the longest tail and the full overrun, switched
between phases, and releases at their longest and shortest), and checks the
worst error of every sliding window against ``B_s / Q`` and the relative
bound (``sched_fair_adversary``, ``make test``). At the defaults the page it
drives is off by 1,330.9 cycles against the bound of 1,333.5. That is 4.29%
of its share against 4.45%, because the unit test hands off in two cycles
rather than the response window, so its windows hold more charged cycles than
the floor. With one page at weight 9 the light page it drives reaches 1,291.1
cycles against 1,292.8, and 4.73% against 4.93%
(``sched_fair_adversary_weighted``).

The rule also assumes that
``slice_min`` covers the costliest first piece of the tables, which the table
rule enforces, and that no budget runs out, because
a budget deliberately caps a share below the weight's share.

The rule is a condition on settings, and it is flagged, never refused: a page
outside it shows ``STATUS.fairness_unmet`` (bit 7) while it is enabled. A
refusal would forbid legal settings such as acknowledge timeouts near their
2,000-cycle limit, whose handshakes alone make a round too long to hold 5% of
a small share. ``coc_regs_check`` evaluates the rule on the current settings
whenever no write is being checked (Checked writes), and the flag follows the
last write to a register that the rules read within ``14*NumSubch + 7``
cycles of that write's response (119 at the default build).

Defaults. The register defaults are chosen so that the no-progress, table,
budget, grant and fairness rules hold at eight enabled pages of equal weight
with every example step table of the interface specification (Example step tables), at
acknowledges and releases one cycle before their timeouts. They are a
``DATA_TIMEOUT`` of 32 (the plant's read latency of 24 and 8 cycles to
spare), a ``PORT_STALL`` of 16, a PHY-master acknowledge timeout of 64 with a
release timeout of 32, a response window of 8, ``SLICE_MIN`` 444 and a
quantum unit of 135. The table below gives each example table's
``work_k`` at these defaults, from the formula of the table rule.

.. list-table::
   :header-rows: 1

   * - Kind
     - ``work_k``
     - Largest term
   * - write leveling
     - 330
     - first piece, the commit group of 198
   * - read gate
     - 304
     - first piece, the commit group of 138
   * - read centering
     - 364
     - first piece, a code step of 140
   * - write centering
     - 334
     - first piece, a code step of 146
   * - read Vref 2D
     - 384
     - first piece, a final deskew step of 140
   * - write Vref 2D
     - 444
     - resumed row, ``76 + 8 + 59 + 146 + 155``
   * - write drift
     - 243
     - first piece, a prologue with two MRRs

``work_max`` is 444, and the block's bound is at most 444 for every example
table, so ``SLICE_MIN`` 444 meets the table rule with every one of them. With ``o`` 32 the no-progress rule asks for a clamped quantum
of ``64 + 444 + 32 = 540``, which weight 4 and the quantum unit of 135 give
exactly. The budget rule asks for ``96 + 64 + 444 = 604`` cycles of budget,
and the grant bound is ``7 * (4,064 + 16 + 32 + 8 + 64) = 29,288`` cycles.

The fairness rule holds at these defaults. With ``q`` 540, ``e`` 492 and
``h`` 48 on eight equal pages its bound is 4.45% (Fairness), so no enabled
page shows ``fairness_unmet`` at the reset values. The step tables enter the
rule only through ``SLICE_MIN``, so the bound is the same with every example
table. Firmware that runs only some of the examples can lower ``SLICE_MIN``
to their largest bound in the table rule and the quantum unit to what the
no-progress rule then asks, which gives 2.82% with write drift alone (243 and
85) and 3.80% with read centering alone (364 and 115). The largest ``SLICE_MIN``
that meets 5% at these defaults is 512, with a quantum unit of 152 (bound
4.9999%). These figures are the rules', computed from their formulas, and
not measured.

A share of only a few minimum slices per window cannot be held to 5% by any
slicing scheduler, and the rule says how few is too few. A page at weight 1
needs a quantum unit of at least 540 under the no-progress rule at the
defaults, so unequal weights cost fairness quickly.

Grant bound and job wait
~~~~~~~~~~~~~~~~~~~~~~~~

A subchannel with budget left that can raise its request is granted at its
turn, because one credit makes its deficit positive and the pointer never
moves past a candidate that cannot raise its request. So at most one
visit of every other enabled page comes first, the owner's visit in progress
included. One visit of page ``j`` takes at most

``v_j = slice_max'_j + L + release_timeout_j + response_window_j + 64``

cycles from the engine becoming free to the engine becoming free again. The
acknowledge wait is inside the slice limit, because the no-progress rule below
keeps ``slice_max'_j`` at least ``mstr_ack_timeout_j + slice_min + o``, so a
window opening just before its timeout still ends within the slice maximum,
and port stalls within ``L`` add at most ``L``.
The release takes wall-clock time even though it is charged to nobody's
deficit. The response window appears because a withdrawn update request of the
next candidate must be allowed its crossed grant before the PHY-master request
rises, and 64 cycles cover the handoff, the settling of the deficit and the
16 cycles of the overrun margin that are not port stalls. The
grant bound of subchannel ``s`` is the sum of ``v_j`` over the other enabled
pages. It also bounds the wait of an active job for the engine, from the job
becoming active to its first slice and between any two of its slices, as long
as its budget lasts. A job whose budget is spent waits for the next budget
window by design, and that wait is not a wait for the engine. The bound
needs every acknowledge to come within its slice limit, which the no-progress
rule guarantees (Scheduling). It also assumes that a candidate's update window, opened before it was announced,
closes within the visit in progress. Each stand-in slice granted while it is
still open adds one visit of the stand-in to the wait. A batch stops at the
announcement of its subchannel (Tracking), so that window closes within
``floor(8*(S + 2)/7) + 4 + release_timeout_s`` cycles of the announcement,
with ``S`` from Tracking, and a stand-in is needed only when the visit in
progress ends sooner. The ``L`` in ``S`` covers the stall cycles of the
candidate's own window, and no other window's stalls add to it. Sequencer
stalls never hold a tracking write beyond its turn, and a batch starts only
after the batch before it in grant order has left the delay port. Another
page's stall can therefore delay the candidate's batch only while the
candidate's window still waits for its turn, and such a window closes at the
announcement with nothing written. A window lifted for an overdue candidate
inside another owner's slice closes within that owner's visit (Overdue
tracking updates), so it adds nothing to the bound. While a lone overdue
subchannel's window is open, one that becomes eligible ends the lift and
stands in at once, and the lone subchannel waits at most for the rest of its
window and that one visit. A lone tracking page also waits out its rest (Rest
of a lone tracking page), which lasts as long as its own last slice, at most
``v_s``, and ends as soon as another page wants the engine. With ``v_s`` at
most 6,399 cycles at the register limits this stays far inside the wait
target, and no other page's wait changes.

Grant rule. The grant bound of every enabled page must be at most 40,000
cycles, the wait target. At the register limits (``L`` 1,023, so
``slice_max'`` 3,057) the bound would be
7 * (3,057 + 1,023 + 2,000 + 255 + 64) = 44,793 cycles, so such settings are
refused. At the defaults it is 7 * (4,064 + 16 + 32 + 8 + 64) = 29,288
cycles. The widest settings it accepts at eight enabled pages with ``L`` 16
have both PHY-master timeouts at 2,000, the default response window of 8 and
slice maxima up to 3,626, which gives 7 * (3,626 + 16 + 2,000 + 8 + 64) =
39,998 cycles. The no-progress rule then needs a quantum of at least 2,476
cycles at the default ``slice_min``.

No-progress rule
~~~~~~~~~~~~~~~~

Settings whose quantum is below the PHY-master acknowledge timeout plus the
costliest first piece of a slice can grant a subchannel forever without
progress. Every enabled page must have its quantum clamped at
``slice_max'``, ``min(q_s, slice_max'_s)``, at least
``mstr_ack_timeout + slice_min + o``, so that one credit lifts the deficit
left by any slice (at worst ``-o``) to a limit that holds the acknowledge
wait and the costliest first piece, and no turn is skipped (Scheduling). The
release is not in this rule, because it is not charged to the deficit, and
the budget has a rule of its own.

Table rule. ``slice_min`` must cover the costliest first piece of a slice
that the step tables can ask for, with the costs of the sequencer's fit
checks (Slices and the sequencer), which never ask more than the terms
below. For each kind ``k`` of the
programmed tables (kind 7 and kinds whose first entry is ``OP_END`` are left
out) and each enabled page ``s``, with ``pass_start = 32 + 2*NumNibbles + 24``
and the exit ``X_k`` (the write-back of the swept field, the Vref restore of
a Vref kind, the epilogue, and 16):

``work_k = max(pass_start + prologue_k + max(piece) + X_k, cleanup_k + 16, pass_start + prologue_k + row_start_k + step_k + X_k)``

The pieces are every code step (with ``data_timeout_s``), every commit group
(with the pair wait), every other body entry, and for a Vref kind its row
start, row fold and fold commit group. ``cleanup_k`` is the cleanup piece of
Dirty record and cleanup (pass start, pair replay for a kind with paired
commits, write-back, exit entries, and for a Vref kind the Vref restore and
the fold commit group). The last term, for a Vref kind, is the slice that
resumes a row. An MRR anywhere costs ``1 + wait + data_timeout_s``. Every
enabled page must have ``slice_min >= work_max_s``, the largest ``work_k``.

The block bounds ``work_k`` from above, never below what a fit check asks.
It takes the largest code step of the kind for ``step_k``, the largest
write-back of its sweeps in ``X_k``, the largest row start, Vref restore and
fold commit group of its ``OP_VREF`` entries, and counts a normal commit
group for every sweep, a row sweep included. Each of the three terms is a
fixed part plus a number of ``data_timeout_s`` terms, and the block keeps
for each kind the largest fixed part and the largest number, and checks
``fixed_k + count_k * data_timeout_s <= slice_min``. For the example tables
at the default data timeout the bound is ``work_k`` for read centering,
write centering, write Vref 2D and write drift. It is 362 for write leveling
and 336 for read gate, because their commit groups, which have no data
timeout, are costlier than their code steps, and 444 for read Vref 2D,
because the final deskew step is counted in the resumed row.

Budget rule. Every enabled page must have a ``BUDGET`` of at least
``b + mstr_ack_timeout + slice_min``, with ``b = max(release_allowance,
release_timeout) + o``, because a page with less is never eligible and its
job would wait for ever with its budget untouched.

Checked writes
~~~~~~~~~~~~~~

``coc_regs_check`` applies the no-progress, table, budget and grant rules to
the settings a write would leave. A write that sets the engine enable is
refused with ``pslverr``, and changes nothing, when the settings break any of
them. While the engine is enabled, a write to a global ``QUANTUM``,
``SLICE_MIN``, ``RELEASE_ALLOW`` or ``PORT_STALL``, or to a page ``CTRL``,
``WEIGHT``, ``BUDGET``, ``SLICE_MAX``, ``MSTR_TIMEOUT``, ``UPD_TIMEOUT`` or
``DATA_TIMEOUT`` is refused in the same way when the settings after it would
break one. The rules are evaluated over the enabled pages, so disabling a
page is never refused, and while the engine is enabled the settings always
meet them.

Step-table writes are refused while the engine is enabled, so the tables are
read once, at the engine enable, and hold until it is cleared. ``coc_regs_cost``
reads every entry of the seven tables in 33 cycles a kind (the last one
closes the kind) when the sequencer leaves the table RAM free, and keeps each
kind's fixed part and count of data timeouts (Table rule above).

The checker has one multiplier and works one product a cycle. A write to any
of the registers above, whatever the engine state, starts a pass over the
pages with the write applied. Each page gets its product
``weight * quantum_unit``, its quantum clamped at ``slice_max'``, its rule
terms and then one product ``count_k * data_timeout_s`` for each kind, and
the sums of the grant and fairness rules build up as the pages go by. The
verdict comes ``8*NumSubch + 4`` cycles after the setup phase (after the
walk of the tables for an engine enable), and the APB response waits for it.
Other writes are not checked and do not wait.

The clamped quanta of a pass are kept aside and become the current ones in
the cycle the write is stored, so a refused write leaves them alone. This is
the only place the quantum is computed. The register block hands each page's
clamped quantum and its clamp flag to the scheduler with the page settings,
and the scheduler credits that value and shows the flag in the page status.
While no write is being checked, the checker walks the current settings
without a break, which refreshes the quanta and then evaluates the fairness
rule (Fairness) in ``coc_regs_fair``. The multiplier is 17 by 17 bits, so the
wide products are taken in halves. The walk first takes ``H * (2*Q + E)`` for
the floor ``F``, then six products for each page: ``(Q - q_s) * (q_s + e_s)``
and ``q_s * (E - e_s)`` for ``B_s``, ``q_s * F`` in two halves and
``R * B_s`` in two halves. The halves are added in the cycle their second
product arrives, ``20 * R * B_s`` is formed by shifts one cycle later, and the
page's flag is set or cleared one cycle after that. A walk therefore takes
``14*NumSubch + 3`` cycles, and a flag follows a stored write within
``14*NumSubch + 7`` cycles of its response. A checked write stops the walk,
and it starts again from page 0 after the verdict and again when the write is
stored.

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
4. Before each piece of work it checks that the piece's worst-case cost, the
   write-back of the swept field, the Vref restore and the epilogue all fit
   in the cycles left.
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
     - the sum of the entry costs over its entries, plus one cycle for every eight entries or part of eight
   * - another table entry
     - ``1 + wait_cycles``, plus ``data_timeout`` for an MRR
   * - a new kind or rank inside the slice
     - starts only if ``32 + 2*NumNibbles + 24`` cycles remain, for the table walk and shadow reads

In the code step cost, ``2*W`` and ``settle`` are the scratch writes and the
wait after them, ``bursts*g`` is the issue of the bursts, ``data_timeout`` the
data return after the last read, and ``NumNibbles + 8`` the compare and the
hand-off to the eye.

The extra prologue and epilogue cycles pay for the table RAM cycle that the
sequencer leaves free for APB after eight reads in a row. A single entry
can lose that cycle too, and the 16-cycle margin covers it. A scan of a
whole table loses at most four, which the 24 spare cycles of a new kind or
rank cover. The check of a prologue adds 8 cycles for the work between the
prologue and the next check that no entry cost holds: the latency of the
prologue's fetch, the fetch and decode of the first body entry (an
``OP_VREF`` entry and then the sweep entry for a Vref kind) and the costing
of the sweep. For example, the prologue of the example read centering table
costs 35 cycles and its epilogue 17, so its check needs
``35 + 17 + 16 + 8 = 76`` cycles.

The costs assume that the command port takes a command every cycle and the
delay port a sequencer write every two cycles. A cycle of delay beyond those
rates is a stall cycle, counted as Handshakes and fencing describes. Only the
slice's own commands and writes count, and neither a tracking write that the
PHY refuses nor a shadow readback holds the sequencer's writes beyond their
turn (Delay port and shadow). Every
piece of work started under the fit check ends by its costed end plus its own
stall cycles, and the exit that follows it does the same, because a counted
stall cycle delays the slice by at most one cycle. A slice with ``s`` counted
stall cycles therefore releases by ``rise + limit - 1 + s``, where ``rise`` is
the cycle in which the PHY-master request rises. The count never passes
``port_stall`` without a fence, so the request stays high at most
``port_stall`` cycles past the limit, inside the overrun margin of Scheduling,
and the clamp of the limit keeps it below the 4,096-cycle ownership
watchdog.

A piece that stalls toward the limit is not cut. A cut at a reserve point
followed by the exit would leave a commit group half written in live traffic,
for example a new DRAM Vref with some nibbles still on their old write DQ
codes, and a cut code step would throw away its measurement. The bound above
holds without a cut.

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
result, a fence (on failure) and the end of a job still in hand together. An
MRR holds the next entry until its data returns, and missing data ``data_timeout`` cycles after
the MRR transferred fails the job with a data timeout after the epilogue. A job with no kind or no rank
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

Job ends inside a slice
~~~~~~~~~~~~~~~~~~~~~~~

A slice is not cut short by the end of its job. When a job completes, the
sequencer goes on with the subchannel's next job in the same slice, much as
deficit round robin sends a flow's next packet, so a subchannel whose jobs
are shorter than its quantum still uses its whole quantum. Once the last
epilogue of the job has run and its last entry wait, MRR data and delay
writes are done, the sequencer looks at the job that the subchannel would
start next, the head of the first non-empty queue in the order initial,
firmware, periodic. It tries that job when all of these hold in that cycle:

* a job is queued, the page and the engine are enabled and the subchannel is
  not fenced,
* at least ``32 + 2*NumNibbles + 26`` cycles of the limit remain, the start of
  a new kind or rank from the cost table and two cycles of hand-off.

The job that has completed is reported at once, with ``job_done``, the job
count and the trained flag, as at a slice end. The sequencer then scans the
table of the next job's first kind, reads the rank's shadow words and
fit-checks the prologue, as for any new kind. When the check passes, the job leaves its queue and becomes the active
job in that cycle, and its prologue runs. When it fails, the job stays in its
queue and the slice ends as at any piece that does not fit. The next grant
then carries the head of the queues in class order at that time, which is a
job submitted to an earlier class during the try if there is one. A job with
no kind or no rank of the build leaves its queue and completes in one step,
and the test above is made again for the job after it.

When no job is queued, or the tests fail, the slice ends with the job that
completed. Only the head is tried, so a job of a later class never goes ahead
of it, and the job tried is fixed in the cycle of the test. A job whose
submit reaches the queues in that cycle or later waits behind it, or for the
next grant. A slice therefore
ends with limit left only when its next piece of work does not fit or when
nothing is queued, and the deficit carries what it leaves (Scheduling). For
example, a page at the defaults that runs the example write-drift table back
to back ends a slice only where the next job's pass start or prologue no
longer fits. The tail carried to its next visit is then below that table's
``work_k`` of 243 cycles, where without the hand-off it could be most of a
540-cycle limit.

Every request announces all ranks of the build on ``dfi_phymstr_cs_state_o``,
because a slice can go on with a job that names ranks the first one did not.
Everything else stays per job. A job that fails still ends the slice and
fences the subchannel, and nothing is started after it. The dirty record is
kept per kind and rank, so the epilogue of the finished job has already
cleared it and the first prologue of the next job sets it again. The next job
runs with the data timeout that the slice latched at its grant. The limit,
the overrun margin and the release bound of the slice do not change, because
every piece of the next job is fit-checked against the same limit.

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
cleanup and never goes on with a job, so the job starts or continues at the
subchannel's next grant. The grant's ``new_job`` flag marks the first grant
that carries the job, which can be a cleanup grant. The sequencer then runs
only the cleanup, with the saved context of the pass that was cut, so a
roll-forward uses that pass's base codes. The new job's context is set up at
its next grant, which also brings its first sweep. A job that starts inside
the slice of the job before it (Job ends inside a slice) has no such grant,
because its context is set up as it starts. The last slice of a cleanup can
leave more of its limit unused than the deficit swing covers, so the page can
lose part of that credit at the cap. This comes once after each reset or
recovery, and the fairness target, which is stated for pages that request
retraining without a break, does not cover the cleanup visits. After reset
every record is dirty, so the first windows of each subchannel run the exit entries
of every kind on every rank, and tracking moves no field until it has been
committed since reset.

The swept field enters the record with the first writes of its sweep in a
slice (the scratch codes of a code step or the commits of the group), which
are issued only after their fit check has paid for the write-back. The
training mode enters it when a prologue passes its check. A sweep whose first
code step does not fit leaves nothing to write back, so the slice end after a
pass start inside a slice (the next rank, the next kind, or a job started
after the one before it) runs only what the prologue check paid for. When a
window is lost, the slice stops at once, and the shadow reads of a pass start
or a cleanup piece stop with it. A read that ``coc_dly`` has already granted
returns its word in the next cycle and is dropped, so no shadow read is left
once the sequencer is idle. The compare's code step and MRR capture end in
the same cycle as the window (Compare datapath).

A cleanup is split into pieces of one kind and one rank. A lost window leaves
one piece, the recorded kind and rank. The cleanup after reset has a piece for
every kind and every rank of the build (7 kinds on 4 ranks give 28), run in
kind order and then rank order. A piece is the pair replay if a pair record is
set, the restore of the swept field, the kind's exit entries, and for a Vref
kind whose record has the Vref bit the Vref restore of that rank, after the
roll-forward of a group record (Two-dimensional eyes). Each piece is fit-checked
like any other work, and the slice runs as many pieces as fit. The dirty
record keeps the next kind and rank, so the next grant continues there. Each
piece is indivisible. With its margin it costs

``32 + 2*NumNibbles + 24 + epilogue + 2*W + 18 + 16``

cycles, that is the table walk and shadow reads, the kind's epilogue (an MRR
in it with its ``data_timeout``), the write-back of its swept field with the
most writes, a pair replay and the margin. A Vref kind adds its Vref restore
and its fold commit group, which a roll-forward costs. No prologue runs in a
cleanup, and the exit is part of the piece, so nothing else is added. This is
the cleanup term of the table rule of Scheduling, which refuses settings whose
``slice_min`` is below it, so every piece fits in a slice that gets its turn.
For example, an epilogue of a PRE and an MRW, each with a 32-cycle wait,
costs 67 cycles, so at the default build the piece of a read centering table
costs 76 + 67 + 80 + 34 = 257 cycles. A write Vref 2D table with the same
epilogue and a Vref wait of 32 cycles adds 33 for the restore MRW and 131 for
the commit group, so its piece costs 421 cycles. Their cleanup after reset
costs about 28 * 143 = 4,004 cycles at 4 ranks, so with a 1,024-cycle quantum
and a 200-cycle acknowledge wait it runs five pieces a slice over six slices.
A wait field holds up to 65,535 cycles, so a single entry can make a piece
larger than any slice, and the table rule refuses such a table.

Two commits come in pairs that live traffic must never see split: read gate
coarse with read gate fine, and write DQS from write leveling with the
matching write DQ move. The sequencer commits a pair one nibble at a time,
with the nibble's writes back to back (the stage's own gate field and then
the other, or write DQS and then the four write DQ codes), and it starts the
next nibble only after every write of the last one has landed or been
dropped. At most one pair of a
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
set and the reset cleanup replays no pair, because nothing in the block holds
the codes of a pair that the reset split (see Reset).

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
bursts of the step are still missing. The count starts in the cycle in which
the step's last burst command transfers at the command port (its last RD, or
its last WR in write leveling), and it restarts at every counted burst after
that. A burst that comes exactly ``data_timeout`` cycles after the last
restart still counts. Before that transfer no data timeout is raised, however
long the PHY holds ``cmd_ready_i`` low, because read data cannot be late
before its command has gone out. ``data_timeout`` therefore covers only the
read latency and the gaps between returning bursts. A ``DATA_TIMEOUT`` of 0
acts as 1, for read data and for MRR data alike. For example, with a
``data_timeout`` of 64 and a read latency of 24 cycles, a code step whose RDs
wait 400 cycles at the command port still completes. A data timeout restores
the codes and runs the epilogue while the window holds, then fences. The
sequencer latches the page's ``data_timeout`` at the grant, and a write to
``DATA_TIMEOUT`` during a slice applies from the next grant, because the
slice's fit checks were made with the old value.

An MRR has its own data timeout, counted in the same way from the cycle in
which the MRR transfers, so its data burst may come up to ``data_timeout``
cycles after that cycle.

An MRR result is the first valid read burst of the owner after the MRR is
issued. The device of nibble ``n`` returns its 8-bit value on DQ ``4n``, bit
``i`` on beat ``i``.

A code step or an MRR capture lives only as long as the slice that started it.
The sequencer clears the compare (``clear_i`` of ``coc_cmp``) from the cycle
in which the owner's window is lost until the next slice starts, and in every
cycle in which no slice runs. The clear ends the step and the MRR capture at once and empties the compare
pipeline, and it wins over a step start or an MRR start in the same cycle.
From the next cycle on, no step result, data timeout or MRR result of the cut
step or MRR comes out, so the next owner always finds the compare idle. The
clear is needed because a step cut between its first and last burst command
never sees that last command transfer. Its data timeout would never start, and
the step would stay open. The cut step's code never reaches the eye, and its
job ends with the fence that comes with every lost window (Handshakes and
fencing). Between slices the clear also drops an MRR capture that an MRR data
timeout left armed.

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
nibble's write DQS was committed before, each write DQ bit of the nibble that
was committed before is then committed as its shadow code plus the write DQS
move, right after that nibble's write DQS commit and as one pair with it (see
Dirty record and cleanup). A write DQ bit that was never committed gets no
follow-up write and keeps its code.

A read-gate table holds two ``OP_SWEEP`` entries, ``DLY_GATE_COARSE`` first
and then ``DLY_GATE_FINE``. Each step of either stage writes both gate fields
of every nibble, and a write-back or cleanup of a gate field restores both.
A nibble's two writes go back to back, the stage's own field first, so the
fine stage writes and commits fine before coarse.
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
   for dead lanes, but it is still costed as a gate commit group. A dead lane
   found by the coarse stage ends the job after that stage's commit group, so
   the fine stage does not run and no nibble of the rank is committed. Live
   traffic between slices runs on the old pair, which the write-back
   restores. A
   committed interim pair such as (``c1``, ``N/2``) would lie anywhere from 0
   to ``N - 1`` codes past the edge, up to a cycle late, for the whole fine
   stage.
3. The fine stage starts half a cycle ahead of that sample point, at
   ``P0 = c1*N - N/2``, and step ``k`` writes position ``P0 + k`` for ``k``
   from 0 to ``N + 2*H - 2``. In codes, steps below ``N/2`` borrow from coarse
   (coarse ``c1 - 1``, fine ``k + N/2``), and from ``N/2`` on the fine code
   has wrapped and carried into coarse (coarse ``c1``, fine ``k - N/2``).
4. The fine stage commits the pair of position ``P0 + k`` at its edge ``k``,
   that is coarse ``(P0 + k) / N`` and fine ``(P0 + k) mod N``.

On a clean plant the coarse stage brackets the edge,
``c1*N - N/2 < E <= c1*N + N/2``, so the fine edge is ``k = E - P0`` (1 to
``N``) and the committed pair is the edge itself: coarse ``E / N`` and fine
``E mod N``. This holds for every ``E`` from ``N/2 + 1`` to
``(N - H)*N + N/2``, wherever the edge lies against a coarse sample point or
the fine wrap. An edge at the far end of the bracket needs ``N + H`` fine
steps, because it still needs ``H - 1`` passing steps behind it.

The fine stage runs ``N + 2*H - 1`` steps, so that an edge up to ``H - 1``
codes past the sample point ``c1*N + N/2`` is still found with its ``H``
passing steps. Such an edge comes from a noisy plant. The sample point of
coarse step ``c1`` lies just short of the edge and passes on noise, so the
coarse edge is one step early. The search tolerates glitches shorter than
``H``, so that sample point lies at most ``H - 1`` codes short of the edge,
and the fine edge ``k = E - P0`` lies from ``N + 1`` to ``N + H - 1``. For
example, at ``N = 128`` and ``H = 3`` an edge at ``E = 1,089`` is sampled by
coarse step 8 at 1,088, which passes on the samples 1, 0, 1, so ``c1 = 8``
and ``P0 = 960``. When fine step 128 (position 1,088) fails on its own
samples (0, 0, 1), the steps 129 to 131 pass, the fine edge is ``k = 129``
and the pair (8, 65) is committed. When it passes, the fine edge is
``k = 128`` and the pair (8, 64) is committed, one code early as at any noisy
edge. With only ``N + H`` steps, step 131 would never run and the nibble
would be a dead lane. The extra steps run only while some nibble has no
edge, because a stage ends once its last nibble has found its edge.

Both stages
start from their step 0 whatever pair was committed before, so a gate that
is one cycle off ends at the cycle of the edge. For example, at ``N = 128``
and ``H = 3`` an edge at ``E = 1000`` (coarse 7, fine 104) gives ``c1 = 8``
(sample point 1,088), ``P0 = 960`` and fine edge ``k = 40``, so the pair
(7, 104) is committed. The coarse stage stops after step 10 and the fine
stage after step 42.

Fine step 0 writes the sample point of coarse step ``c1 - 1`` again, because
``c1*N - N/2 = (c1 - 1)*N + N/2``. Every step is decided on its own samples,
so at a noisy edge the two measurements of that position can differ, and the
coarse edge stays the one that the coarse stage found. For example, when
coarse step ``c1 - 1`` fails on the samples 0, 1, 0 and fine step 0 passes on
0, 1, 1 with the next ``H - 1`` steps passing too, the fine edge is ``k = 0``
and the pair of ``P0`` is committed.

A write-leveling step counts ``bursts*g`` once.

For the 2D kinds, each Vref row's composite per-nibble interval goes into a row
history and is folded as the row completes (Two-dimensional eyes below).

Two-dimensional eyes
--------------------

The two Vref kinds train a nibble's timing and its reference voltage together.
We sweep one delay field over the whole circle at each of a list of Vref
settings (rows), hand each row's per-nibble result to the eye unit as the row
completes, and commit the point with the most margin in both directions. Read
Vref 2D moves the host Vref of each nibble through the delay port and sweeps
read DQS. Write Vref 2D moves the DRAM Vref by MRW, which one rank shares, and
sweeps write DQ.

Table layout
~~~~~~~~~~~~

A Vref table holds, in this order, a prologue, one ``OP_VREF`` entry, the row
sweep (the ``OP_SWEEP`` entry right after ``OP_VREF``), for read Vref 2D an
optional final deskew (a second ``OP_SWEEP``), then ``OP_EPILOGUE``, the
epilogue and ``OP_END``. The entry right after the first ``OP_VREF`` must be
its row sweep. A table with a second ``OP_VREF`` there is not allowed. A read
Vref 2D table could read:

.. list-table::
   :header-rows: 1

   * - Entry
     - Contents
   * - 0
     - ``OP_MRW`` entering the read training mode
   * - 1
     - ``OP_CMD`` ACT, wait tRCD
   * - 2
     - ``OP_VREF`` host target, rows 20, 24, ... 48 (first row 20, row count 8, row step 4), 4 codes per row, wait 32
   * - 3
     - ``OP_SWEEP`` row sweep, PRBS, 8 bursts
   * - 4
     - ``OP_SWEEP`` final deskew, field ``DLY_RD_DQ``
   * - 5
     - ``OP_EPILOGUE``
   * - 6, 7
     - ``OP_CMD`` PRE all banks, ``OP_MRW`` leaving the mode
   * - 8
     - ``OP_END``

.. list-table::
   :header-rows: 1

   * - ``OP_VREF`` field
     - Meaning
   * - ``target``
     - 0 host Vref, 1 DRAM Vref. It must be 0 in the read Vref 2D table and 1 in the write Vref 2D table, because the kind decides the target
   * - ``mr_index``
     - DRAM target only: the mode-register table entry whose address the Vref MRWs use. The entry's data field is the Vref restored while no trained value exists
   * - ``first_row``, ``row_step``
     - row ``r`` writes the Vref value ``v(r) = first_row + r*row_step``, modulo 256 for the DRAM and modulo ``N`` for the host Vref code
   * - ``row_count``
     - rows ``R``, from 1 to 32. A count of 0 acts as 1 and counts above 32 act as 32
   * - ``codes_per_row``
     - ``K``, the delay codes that one row counts as in the fold. 0 acts as 1
   * - ``wait_cycles``
     - cycles from the Vref write (the last host write done, or the MRW transferred) to the first code step of the row

The kind fixes the row sweep's field: read DQS for read Vref 2D and write DQ
for write Vref 2D. The field bits of the row sweep entry are ignored, and its
other fields (pattern, hysteresis, threshold, bursts, settle, write first) act
as in a one-dimensional sweep for every row. A final deskew entry must sweep
``DLY_RD_DQ`` and runs as a read-centering sweep. Only the first ``OP_VREF`` of
a table counts, and an ``OP_VREF`` in the table of any other kind is passed
over. The epilogue must not write the Vref mode register, because the
sequencer restores the DRAM Vref itself.

Rows
~~~~

A row ``r`` (0 to ``R-1``) writes ``v(r)``, waits ``wait_cycles``, then sweeps
every code from 0 to ``N-1`` as a normal code step and hands the row to the eye.

* Read Vref 2D writes ``v(r)`` as a scratch ``DLY_HOST_VREF`` write to every
  nibble of the rank, in nibble order. Each code step writes read DQS as
  scratch codes, ``c`` plus the tracking change of the nibble since the kind
  began on that rank, exactly as a read DQS sweep in the tracked frame.
  Read DQ stays at its shadow code.
* Write Vref 2D issues one MRW to the rank with the address of mode-register
  entry ``mr_index`` and data ``v(r)``. Each code step writes every bit's write
  DQ as the scratch code ``q_b + c - N/2`` (modulo ``N``), where ``q_b`` is the
  bit's shadow code. We sweep an offset around the committed codes rather than
  one code for all four bits, because a nibble's bits can be skewed by up to
  1 UI after write centering, and one common code would leave no code at which
  all four pass. Offset ``N/2`` is the committed point.

A nibble passes a code when all four of its bits pass (the composite pass),
and the sequencer gives that pass to every lane of the nibble. The eye unit
folds bit 0 of each nibble. With read DQ deskewed first (a read centering in
the same or an earlier job), the four bits' eyes line up against DQS and the
composite region is nearly as wide as the narrowest bit. Without a deskew a
skew of 1 UI can leave the region empty. An uncommitted bit sweeps around its
shadow code all the same.

Fold
~~~~

Row ``r`` of nibble ``n`` gives the interval ``I(n, r)``, which is the one-dimensional
eye search result (Eye search above) of the nibble's composite pass at the row
sweep's hysteresis: empty, the whole circle (start 0, length ``N``), or start
``s`` and length ``w``. The composite pass region is the stack of these
intervals, one row high each, with a row counted as ``K`` codes.

A stack is a run of ``k`` consecutive rows ``a`` to ``b``. Its common interval
``J(n, a, b)`` is built from the top row down: ``J = I(n, b)``, then ``J`` is
cut with ``I(n, b-1)``, and so on to ``I(n, a)``. Cutting an interval ``J``
with an interval ``I`` gives:

* empty, when either is empty;
* the other one, when one of them is the whole circle;
* otherwise the codes of both. Two arcs of one circle can share two separate
  pieces. The longer piece is kept, and on equal lengths the piece that starts
  at the start of ``J``.

A stack's square side is ``min(k*K, length of J)``. Its trained row is
``b - k/2`` (integer division, so the lower of two middle rows). The code of an
interval is ``(start + (length - 1)/2) mod N``. For odd ``k`` the trained code is
the code of ``J(n, a, b)``. For even ``k`` it is the code of ``J(n, a, b-1)``,
whose rows are centered on the trained row, when that interval is not empty
and its code lies in ``J(n, a, b)``, and the code of ``J(n, a, b)`` otherwise.
Rows ``a`` to ``b-1`` keep the code of a tilted eye at the middle of the trained
row and not half a row away. The second condition keeps the code inside the
square where two arcs meet in two pieces. The side and the sum below always
use ``J(n, a, b)``.

Read Vref 2D picks for each nibble the stack with the largest side. On equal
sides the stack with the larger sum ``k*K + length of J`` wins, so that a tie
goes to the stack that covers more of the region. On equal sums the stack with
the smaller top row ``b`` wins, then the one with fewer rows. A stack of side 0
never wins, and a nibble whose side is 0 (no row passed at all) has an empty
region.

Write Vref 2D picks one stack for the whole rank. The rank side of a stack is
the smallest side over the nibbles, ``min(k*K, length of J(n, a, b))`` taken
over every nibble ``n``, which is the smallest nibble margin. The stack with the
largest rank side wins, with the same tie rules, where the sum is ``k*K`` plus
the smallest length of ``J`` over the nibbles. Its row is the shared Vref.
Each nibble's timing center is the trained code of its own intervals on that
stack.
When the largest rank side is 0, the region is empty.

For example, with ``K`` 4, ``N`` 128 and a nibble whose rows 0 to 4 pass codes
40 to 55, 38 to 57, 36 to 60, 39 to 58 and 50 to 52, the stack of rows 1 to 3
has ``J`` 39 to 57 (length 19) and side ``min(12, 19) = 12``. The stack of rows
0 to 3 has length 16 and side 16, which is the largest, so the nibble trains at
row 1 (``3 - 4/2``) and code ``40 + 15/2 = 47`` from rows 0 to 2, which share
codes 40 to 55.

A region that is symmetric about a point between two rows shows why the sum
decides. With ``K`` 4, ``N`` 128 and rows 0 to 7 passing codes 60 to 67, 56 to
71, 52 to 75, 48 to 79, 48 to 79, 52 to 75, 56 to 71 and 60 to 67, no stack has
a side above 16. Six stacks reach 16, and their sums are 32 (rows 1 to 4), 36
(rows 1 to 5), 40 (rows 1 to 6), 40 (rows 2 to 5), 36 (rows 2 to 6) and 32
(rows 3 to 6). Rows 2 to 5 win the tie at 40 on the smaller top row, so the
nibble trains at row 3 (``5 - 4/2``) and code ``52 + 23/2 = 63`` of rows 2 to
4, half a row from the middle of the region. On side alone rows 1 to 4 would
win and train at row 2. When every row passes the same interval, the sum grows with every row,
so the stack of all rows wins and the nibble trains at its middle row, or the
lower of the two middle rows. Eight rows of 16 codes at ``K`` 4 train at row 3,
where rows 0 to 3 would give row 1 on side alone.

A tilted eye shows why an even stack takes its code from the rows below its
top row. With ``K`` 4, ``N`` 128 and eight rows, row ``r`` passing codes
``40 + 4r`` to ``71 + 4r``, nine stacks tie at side 16 and sum 36 (four rows
with a length of 20, five rows with a length of 16). Rows 0 to 3 win on the
smaller top row and train row 1. Their ``J`` of 52 to 71 would give code 61,
which is the middle of the eye half a row higher. Rows 0 to 2 share codes 48 to
71, so the nibble trains at code ``48 + 23/2 = 59``, and the middle of row 1 is
59.5.

The eye unit keeps each row's intervals in a row history and folds row ``b``
as soon as it arrives, by walking the history from row ``b`` down to row 0 and
updating the best stack. Next to ``J`` the walk cuts a second interval that
leaves out row ``b`` and starts as the whole circle, which gives
``J(n, a, b-1)`` for the code of even stacks. This is the same as comparing
every stack in the order of top row, then row count, with a later stack replacing the best only
when its side is larger, or its side is equal and its sum is larger. Nothing
is scanned after the last row. On equal sides ``s`` the sum is ``s`` plus the
larger of ``k*K`` and the length of ``J`` (the smallest length for write Vref
2D), so the unit keeps and compares that larger value and needs no adder in
the compare.

Eye commands of the 2D kinds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row is a START, a CODE for every code, then a ROW command with the row
index, ``K`` and the shared flag (set for write Vref 2D). The ROW command
finishes the row's search, stores the intervals, folds the row and pulses
done, with no results. Row 0 clears the subchannel's fold. A FINISH with the
fold flag then streams the fold result, one per nibble, followed by done. For
every lane the center field holds the nibble's timing center, the width field
the nibble's own side on the chosen stack, ``best_row`` the chosen row index,
and ``empty`` the empty flag. When a shared region is empty, the nibbles with
no passing row at all are flagged empty, or every nibble when each of them
passes somewhere. The fold result stays until the subchannel's next row 0, so
a commit group cut by a lost window can ask for it again.

Commits
~~~~~~~

After the last row the sequencer checks that the commit group fits, asks for
the fold result and commits in this order.

* Read Vref 2D: the host Vref ``v(row)`` of every nibble in nibble order, then
  the read DQS of every nibble in nibble order, at the timing center plus the
  tracking change since the kind began. Then the final deskew, if the table has
  one, sweeps read DQ at the new Vref and DQS and commits each bit's center as
  read centering does, which aligns every bit's sampling point to its own eye
  relative to the nibble's DQS, wrap included.
* Write Vref 2D: one MRW of ``v(row)`` to the rank, whose value becomes the
  rank's trained DRAM Vref when the MRW transfers at the command port, then
  the write DQ of every bit in nibble order at ``q_b + center - N/2``.

A nibble with an empty region keeps its codes. The other nibbles of a read
Vref 2D are committed, and then the job fails with ``ERR_EMPTY_EYE``, recorded
with the kind, the rank, the lowest empty nibble and bit 0, after the restore
and epilogue, without the final deskew. An empty write Vref 2D region commits
nothing and fails the same way, with the lowest nibble flagged empty. The
sequencer keeps the trained DRAM Vref of every subchannel and rank in flops,
with none after reset. The flops change only when a commit MRW transfers, so
they hold what the DRAM holds outside a row sweep.

The Vref commit and the timing commits of the rank form one commit group,
because live traffic must never see a new Vref with old timing codes or the
reverse. Each subchannel has a group record, beside its pair record. The
record is set when the first Vref commit of the group is issued (the first
host Vref commit or the MRW) and cleared once the last timing commit has
landed. It counts the timing commits that have landed so far, and the rank
and kind are those of the dirty record. The delay port reports the writes of
the sequencer as landed or dropped in issue order, and once one is dropped or
the window is lost no later one lands, so the commits that landed are the
first ones issued. The count goes on until every write in flight has been
reported, after the window is lost too. A record still set when a window is
lost keeps the subchannel dirty and survives a fence.

The cleanup rolls such a group forward. It asks the eye for the kept fold
result again, writes the Vref commit again (the host Vref of every nibble
whose region is not empty and whose timing commit had not landed, or the MRW
of the chosen row), issues the timing commits after the ones that landed, in
the same order and with the codes the commit group would have written, and
then restores the Vref as any cleanup does. Commits that landed are not
repeated, because a write DQ commit is computed from the
shadow code that it replaces and a read DQS commit from the tracking change,
and both have moved for a landed commit. Tracking moves nothing while the
record is dirty, so the codes of the later commits come out as in the cut
group. When the cleanup's own window is lost, the record keeps the count
reached and the next cleanup continues from there. Firmware may rewrite the
tables between the lost window and the cleanup, so the group record also keeps
the ``OP_VREF`` fields that the roll-forward and its restore use (first row,
row step, ``mr_index``, codes per row and wait) from the group's start, and
the roll-forward runs with them even when the table no longer holds an
``OP_VREF`` entry. The MRW takes its address from entry ``mr_index`` of the
mode-register table when it is issued, so firmware must not change that
entry while a subchannel is dirty. A Vref bit without a group record, whose
table has lost its ``OP_VREF`` entry, is cleared by the cleanup without a
write, like any Vref of a kind without ``OP_VREF`` (Slices, restore and
cleanup). For example, when the acknowledge falls after the write DQ commits
of nibbles 0 to 5 of rank 0 have landed, the cleanup sends the MRW of the chosen row, commits the write DQ of
nibbles 6 to 9 at ``q_b + center - N/2`` from their unchanged shadow codes,
and the rank ends with the new Vref and every new write DQ code.

Slices, restore and cleanup
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The job context holds the row index and the code within the row. A slice that
resumes a row sweep first writes that row's Vref again and waits, then
continues at the stored code, because the last slice end restored the Vref.
The eye keeps the row's search state and the fold across slices. A window
lost during the commit group leaves the group record set, and the cleanup
rolls the group forward from the kept fold result (Commits above).

Every slice end inside a Vref sweep restores, next to the swept field, the
Vref. For the host Vref these are writes of ``DLY_HOST_VREF`` to every nibble
of the rank in nibble order: a restore of the shadow code where the nibble's
host Vref has been committed, and otherwise a scratch write of the page's
default host Vref (``HOST_VREF``, ``N/2`` after reset, of which the low
``CodeWidth`` bits are used). The register is read once per restore, when
its walk starts, so a write during a restore takes effect at the next one. A subchannel whose host Vref was never committed
therefore runs live reads between slices, and after a job that fails, at the
default rather than at a row's scratch Vref. Firmware sets the default to the
host Vref the PHY holds before its first read Vref 2D, usually its power-on
value. For the DRAM Vref the restore is
one MRW of the rank's trained DRAM Vref, or of the data of entry ``mr_index``
when the rank has none, issued before the first epilogue entry and followed
by ``wait_cycles``.

The write-back of the swept field restores only the codes whose committed
flag is set (Delay port and shadow). A read DQS nibble or write DQ bit that was
never committed, for example a write DQ bit whose region was empty in an
earlier job, therefore keeps the scratch code of the last code step, and only
the host Vref falls back to a default.

The dirty record has a Vref bit. It is set before the first Vref write of a
slice and cleared by the slice end's Vref restore, or once the commit group
has landed when no nibble of it is empty. While a group record is set the
bit stays set. A cleanup of a record with the Vref bit restores the Vref as a
slice end does, after rolling the group forward if its group record is set,
along with the swept field and the exit entries.

The reset cleanup writes no Vref, neither host nor DRAM. The block cannot
tell after a reset whether the reset cut a Vref sweep, and writing a default
would replace a trained Vref that the read DQS or write DQ codes in the PHY
still match. The PHY keeps its host Vref and the DRAM its Vref through the
reset, as the PHY keeps its codes, so a reset that cuts a Vref 2D sweep leaves
the rank at a row's Vref until the kind runs again (see Reset). A cleanup
writes a Vref only when its record has the Vref bit, which only a Vref 2D row
sweep or commit group sets, so the DRAM Vref is written only by a cleanup
after a write Vref 2D sweep was cut.

A Vref kind whose table has no ``OP_VREF`` entry runs no rows. Each of its
``OP_SWEEP`` entries is passed over, its other entries run as written, and the
kind completes with nothing committed. No slice end or cleanup of that kind
writes a Vref, except the roll-forward of a group record, which uses the
fields kept in the record, so ``mr_index`` is never read from a table without
an ``OP_VREF``.

The costs of the fit checks, with the terms of the cost table above:

.. list-table::
   :header-rows: 1

   * - Work
     - Cost in cycles
   * - row start (Vref write and wait)
     - ``2*NumNibbles + wait_cycles + 8`` (host), ``1 + wait_cycles + 8`` (DRAM)
   * - code step of a row
     - the code step cost of the row sweep entry (``W = NumNibbles`` for read DQS, ``4*NumNibbles`` for write DQ)
   * - row fold
     - ``NumNibbles + 48``
   * - fold commit group
     - ``4*NumNibbles + NumNibbles + 8`` (host), ``1 + wait_cycles + 2*4*NumNibbles + NumNibbles + 8`` (DRAM)
   * - Vref restore, added to the write-back
     - ``2*NumNibbles`` (host), ``1 + wait_cycles`` (DRAM)
   * - roll-forward of a group record in a cleanup, added to the Vref restore
     - the fold commit group cost

Tracking
--------

Early and late counts are accumulated every cycle for every nibble of every
subchannel, except from the rise of that subchannel's PHY-master request to
the fall of its acknowledge. A subchannel's interval restarts, with its partial
counts dropped, whenever a read DQS write of a tracking move lands on any of
its ranks and when read DQS is committed on it, so no count taken on an old read DQS code drives a move. When the
interval expires, its nibbles go through the shared PI datapath, one nibble a
cycle. The output passes the dead band, is limited to the programmed step and
becomes a pending read DQS move. The integrator holds while a move is pending.
A read DQS move applies to the nibble on every rank on which read DQS has
been committed since reset, in ascending rank order, and is written as the
shadow value plus the move (a delta write). Tracking
moves no field that has not been committed since reset.

The detector compares the delayed read DQS of a nibble with the edges of the
nibble's data at the pins, ahead of the per-bit read DQ delays, and the read
gate only opens and closes the strobe around a burst. Read DQS is therefore
the only code that changes what the detector sees. Read DQ, gate, write and
Vref commits, write DQS landings and job ends leave the interval running,
because the counts before them were taken on the read DQS code that is still
in place. (The testbench's plant derives its counts from the read DQS code of
rank 0 and the drifting true center alone.) Restarting at every job end would
drop up to an interval of counts at each retrain, which a subchannel that
retrains without a break cannot afford.

A read DQS commit restarts the subchannel's interval and drops its partial
counts in the commit cycle, and also drops a PI result still in the
datapath. Without this a move computed from counts taken before
the commit can land after it. A read DQS commit drops the nibble's pending
move for the committed rank only, because the other ranks still hold the code
that the move was computed against.

A landing or a commit that restarts the interval while the expired sums of the
subchannel still stream through the datapath also ends that stream, so the
nibbles not yet streamed get no move from that expiry and wait for the next
one. This can happen only when a window requested before the expiry opens
while its sums stream, because a new request waits for the stream.

The loop works in exact integer arithmetic. Each nibble sums ``D``, the late
count less the early count of every valid phase-detector cycle, in a 21-bit
signed accumulator. A late sample means read DQS sampled early, so a positive
``D`` and a positive move add read DQS delay. The interval counts only
accumulating cycles and is ``track_interval`` or 256 cycles, whichever is
larger. Intervals are back to back: the next one starts in the cycle after an
expiry, and counts taken while the expired sums stream through the datapath
belong to it. While a subchannel's dirty record is set its counts are taken on
codes that may be scratch codes, so nothing is accumulated. A record that is
set and cleared inside one PHY-master window leaves the interval running,
because no count is taken in the window and its slice end has written the
swept field back from the shadow, so the PHY holds the codes that the counts
before the window were taken on. A commit in the window restarts the interval
as above. A record still set outside a PHY-master window (after a lost window
or a reset) restarts the interval in every cycle until its cleanup has run,
and no move is requested before that. A subchannel that retrains without a
break therefore still reaches an expiry after one interval of counting cycles,
however often its slices end.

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
drops the pending moves that have not started (see the cut batch below), and
enabling tracking starts a fresh interval. A dirty record only holds them.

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

The loop needs live reads. While a subchannel retrains without a break, its
counts are taken only between its own slices, so an interval of 4,096
counting cycles spans about 4,700 cycles of wall clock with eight pages of
equal weight and about 8,200 with two. A lone page would get only a few live
cycles between back-to-back slices, so the scheduler lets it rest after each
slice (Rest of a lone tracking page), and its interval also spans about 8,200
cycles. The target then holds at one, two and eight pages retraining without
a break, because only read DQS changes restart the interval.

Write drift keeps, per rank and nibble, a baseline count and the correction
already applied. A baseline count (read in a write kind's epilogue) stores
the baseline and zeroes the rank's applied corrections and pending moves. A
measured count gives ``wanted = round(gain * (count - baseline) / 256)``,
clamped to 511, and the move is ``wanted - applied`` through the same dead
band and step limit. It is added to the applied correction when it lands.
Here ``round()`` rounds a half up, toward plus infinity (at a gain of 0.5,
differences of +1, +3, -1 and -3 give a wanted correction of +1, +2, 0 and
-1). Counts read before the rank's first baseline are ignored.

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

A subchannel with pending moves raises its own PHY-update request, but not
while the sums of an expiry of it wait for the PI datapath or go through it,
which takes at most ``NumSubch*(NumNibbles + 1) + 5`` cycles from the expiry.
The moves of one expiry therefore share a window, unless a request raised
earlier is granted while they stream. A request already up is not withdrawn
for an expiry. Requests of different subchannels are independent. A batch is at most
``2*NumNibbles*NumRanks`` writes. Windows drain in grant order, the lower
subchannel first on a tie. A batch goes rank by rank in ascending order, read
DQS moves by nibble and then write DQS moves.

A batch takes only the read DQS moves that were pending when it started. A
move that becomes pending while its subchannel's batch runs waits for the next
window, because the batch may already have passed a lower rank of its nibble.
Every read DQS move therefore lands on its ranks in ascending order, and never
on a later rank in an earlier window than a lower one. For example, at two
ranks, an expiry whose results arrive while a batch of write DQS moves writes
rank 1 leaves its read DQS moves pending on both ranks, and the next window
writes them, rank 0 first.

With the port always ready and
tracking served every other cycle, a batch of ``W`` writes ends within
``2*W + NumRanks + 5`` cycles of its start, which is the later of its grant
and the moment the last write of the batch granted before it leaves the delay
port. A batch ends when its last write leaves the port, and the PHY-update
request falls within 4 cycles of that end, whether the batch wrote all its
moves or was stopped. Each counted stall cycle of its window (Port stalls)
adds one, and each shadow readback that takes a tracking turn at the read
port adds two (Delay port and shadow). Stalls of sequencer writes add
nothing, because they never hold a tracking write beyond its turn. A window
counts at most ``port_stall`` cycles. One that passes it is fenced in the
next cycle, and its writes still in the delay port drop within three cycles
of the fence, so stalls add at most ``port_stall + 4`` cycles to a batch
either way, and a later batch waits no longer for it. Readbacks take a turn at most once in any 16 cycles, so a
stretch of ``T`` cycles holds at most ``ceil(T/16)`` of them. With every
window granted in one cycle the last batch therefore ends within
``floor(8*(B + 2)/7)`` cycles, where
``B = NumSubch*(4*NumNibbles*NumRanks + NumRanks + 9 + L) + 1`` is the bound
without readbacks. That is 981 cycles at the default build and 1,731 at the
maximum, both at ``L`` 16.

The memory controller holds traffic from the acknowledge rise until the
request falls, so the PHY-update type must cover the window to the request
fall, not to the last write. With every window granted in one cycle the last
request falls within ``floor(8*(B + 2)/7) + 4`` cycles of that grant, which
is 985 cycles at the default build and 1,735 at the maximum, both at ``L``
16. A single window of ``W`` writes that starts at its grant is open for at
most ``2*W + NumRanks + 9`` cycles plus its stall and readback cycles. For
example, a window with one write at the default build writes within 9 cycles
of its grant and drops its request within 13.

A batch stops early when its subchannel is announced as the scheduler's next
candidate, because the candidate's PHY-master request cannot rise while its
update window is open (Scheduling). The batch of an overdue candidate stops
instead when its lift ends (Overdue tracking updates). From the cycle of the
announcement, or of the end of the lift, the batch starts no new move:

* a window still waiting for its turn in grant order is closed at once, with
  nothing written,
* a draining batch writes only the later ranks of the read DQS moves whose
  first write was already issued, so every move reaches all ranks of its
  nibble or none, and the write already offered to the port is never
  withdrawn,
* the window is closed once every write of the batch has transferred.

The stop holds until the batch ends, even when the announcement moves on,
because the batch does not go back to a rank it has passed. Every move not
written stays pending and goes out in the subchannel's next window, a read DQS
move with the value issued to its first rank. For example, at two ranks a
subchannel announced while its batch is writing rank 0, nibble 6 finishes
nibble 6 on rank 0, writes nibbles 0 to 6 on rank 1 and closes. Nibbles 7 to 9
and its write DQS moves wait for the next window.

A stopped batch writes at most ``NumNibbles*(NumRanks - 1) + 1`` writes after
the announcement, so with the port always ready its last write lands within
``2*(NumNibbles*(NumRanks - 1) + 1) + NumRanks + 5`` cycles of the
announcement (29 at the default build, 71 at the maximum). Stall cycles of
the window add at most ``L`` and readbacks two each, as above, so with
``S = 2*(NumNibbles*(NumRanks - 1) + 1) + NumRanks + 5 + L`` the last write
lands within ``floor(8*(S + 2)/7)`` cycles of the announcement (53 at the
default build and 101 at the maximum, both at ``L`` 16). The request then
falls as for any batch, and the window closes when the memory controller
drops its acknowledge, within ``release_timeout``.

A batch can also be cut by a disable or a fence, and neither may leave the
ranks of a nibble apart. A read DQS move is started once its first write has
been issued to the delay port. A disable or a fence drops the read DQS moves
that have not started and the write DQS moves not yet issued. It keeps every
started move, with the value and step limit of its first write, for the ranks
on which it has not landed.

When tracking is disabled, the subchannel's batch stops as it does at the
announcement of a candidate. It starts no new move, writes the later ranks of
the read DQS moves it has started and closes its window. A window still
waiting for its turn does the same and normally has nothing to write. For
example, at two ranks, a disable while the batch writes rank 0, nibble 6
finishes nibble 6 on rank 0, writes nibbles 0 to 6 on rank 1 and closes. The
moves of nibbles 7 to 9 are dropped on both ranks.

A fence closes the window at once, so the block cannot finish the started
moves in it. A write dropped at the port has not landed. Once every write of
the batch has landed or been dropped, a started move that landed on no rank is
dropped as well, so it is gone from every rank. The others keep their missing
ranks through the fence. After recovery the subchannel raises its PHY-update
request under the usual rules (Handshakes and fencing), even with tracking
disabled, and the first window writes only the rest of the started moves, in
rank order, before any new move. Each of these writes adds the move to the
shadow value of its rank, which still holds the code the move was computed
against, so every rank of the nibble ends up moved by the same amount. New
moves of other nibbles wait for the next window, and the PI update of a nibble
that owes a rest is skipped until it has landed, as for any pending move. A
fence inside that window leaves whatever is still missing for the window after
the next recovery.

A read DQS commit of a rank drops that rank's share of the rest, like any
pending move, because the retrain sets that rank from a measurement, and the
other ranks still get their share. For example, if a fence leaves +1 on
nibble 3 of rank 0 only, and a job commits read DQS of nibble 3 on rank 1
before the first window after recovery, that window writes nothing for
nibble 3. Had the job committed rank 0 instead, rank 1 would still get the +1.
A dirty record left by a lost PHY-master window holds the rest like any other
pending move until its cleanup has run.

A reset clears every pending move, the rest of a cut move included. After
reset no field counts as committed and the shadow holds no committed code, so
nothing is carried. A reset that lands inside a batch therefore leaves the PHY
codes of a nibble's ranks up to one move apart, like the other codes that a
reset cuts, until read DQS is committed again on every rank (Reset). Tracking
moves nothing before that commit.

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
     - tracking of subchannel ``s`` disabled or fenced, integrators cleared. A move that has landed on some rank keeps the rest, and one that has landed on none is dropped unless one of its writes still lands before the next expiry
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

``coc_dly`` takes write requests from the sequencer and from tracking. The
write kinds are scratch (code to the PHY only), commit (code to the PHY and the
shadow), delta (shadow value plus a signed move, to the PHY and the shadow) and
restore (shadow value to the PHY). A sequencer write may transfer only while
its subchannel's PHY-master window is live, and a tracking write only while
its PHY-update window is live.

Each source has its own path through the unit, and only the shadow read is
shared. Stage A takes one request a cycle and reads its shadow word, and when
both sources wait and both can be taken, they alternate. Stage B merges the
write into its word, and stage C holds it in the port slot of its source.
When both slots hold a write, the port offers them in alternate cycles, the
slot that was not offered in the cycle before going first. Otherwise it offers
the slot that holds a write. The choice is made from registers, so a turn
whose write has just lost its window leaves the port idle for that cycle. A
write that the PHY refuses therefore holds up only the writes of its own
source queued behind it, and the other source still gets every other cycle,
which is the share that the sequencer costs and the tracking batch bound pay
for. With the port always ready, a source that keeps its slot filled
transfers at least one write every two cycles, and a source alone at the port
one a cycle.

A write waiting in a slot is dropped, and its source told, when its live flag
has been low for two cycles in a row. The first low cycle is not enough,
because ``coc_dfi`` clears a window flag one cycle after the acknowledge
falls. Each slot drops on its own, so one cycle can see a drop in one slot and
a transfer or a drop in the other. The two slots never hold live writes of one
subchannel, because the PHY-master and PHY-update windows of a subchannel
never overlap, and a write whose window has gone leaves its slot before the
other window of its subchannel can open.

The shadow is a 1R1W RAM with one word per subchannel, rank and nibble. A
commit or delta is a pipelined read-merge-write at one write a cycle for each
source. The shadow word is written when the write transfers at the port, so a
dropped write leaves it unchanged, and at most one write lands in a cycle.
Because the RAM returns old data when one word is read and written in the same
cycle, a write that lands in the read cycle is forwarded into the read data.
While a write waits in stage B, every write that lands on its word is taken
into the word it holds. It moves into its slot in the cycle the write in the
slot leaves, and merges over that write if it lands then. Only a write that
transfers is a bypass source, so a dropped write never leaks into the next
merge, and drops happen in the slots only, one at a time and in issue order
per source. A write of the other source can land on the word of a write
waiting in a slot only after the waiting write's window has gone, and the
waiting write then drops before it could transfer, so it never writes a stale
word.

A shadow word holds the 13 codes of its nibble in the slots of the shadow
readback (read DQ of bits 0 to 3, write DQ of bits 0 to 3, read DQS, gate
coarse, gate fine, write DQS and host Vref) and a committed flag for each
slot. Read DQ and write DQ therefore carry a flag per bit, and the other
fields one per nibble. A commit sets the flag of its own slot and no other,
and only the initialization sweep clears a flag. The sequencer keeps the flags
of the rank it works on, read from the shadow at the start of a pass and set
by the pass's own commits. A slice-end write-back, a cleanup restore or the
write DQ follow-up of a write DQS commit writes a slot only when its flag is
set. A bit or nibble that was never committed keeps whatever code the PHY
holds, and the host Vref alone is written with the page default instead
(Slices, restore and cleanup).

For example, take the first read centering of a rank after reset, with bit 2
of nibble 1 failing at every code. The commit group commits bits 0, 1 and 3
and skips bit 2, so the write-back restores those three bits and writes
nothing to bit 2. Bit 2 keeps the last scratch code (``N-1``) in the PHY, and
its readback slot returns code 0 with the committed flag clear. Had bit 2 been
committed by an earlier job, it would keep that code and its flag.

The read port serves the pipeline first, then sequencer reads, then APB
readback. An APB read that has waited 15 cycles reserves the read port. It
takes the port in the first cycle in which stage A would take a tracking
request, nothing, or a sequencer request right after another one. A sequencer
turn that follows a cycle without one is never taken, so the sequencer keeps
its write every two cycles. Such a turn is taken by the sequencer, which
leaves the next cycle to the read, so a reserve waits at most one cycle. An
APB read is therefore granted at the latest in the 17th cycle of its request,
counting the cycle in which the request is raised as the first.

The reserve cycle counts as a tracking turn, so when both sources wait the
sequencer goes next. For example, with both sources waiting in every cycle,
tracking taken in cycle 10 and a reserve reached in cycle 11, the sequencer is
taken in 11, the read in 12, the sequencer again in 13 and tracking in 14.
Tracking thus loses at most two cycles of its share for each readback that
takes a reserve. There is at most one reserve in any 16 cycles, because the
next read starts its wait afresh.

The unit also counts the port stalls of each window for Handshakes and
fencing (Port stalls).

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
   * - more than ``port_stall`` counted stall cycles in a slice
     - ``coc_seq``, ``coc_dly``
     - command on offer withdrawn, the slice's write dropped from its port slot, request dropped, fenced, dirty record kept
   * - more than ``port_stall`` counted stall cycles in a PHY-update window
     - ``coc_dly``, ``coc_dfi``
     - the window's write dropped from its port slot, request dropped, fenced
   * - empty eye or dead lane
     - ``coc_eye``
     - good bits committed, failing bit keeps its code and its committed flag, restore and epilogue, job stopped, fenced

The two state machines of a subchannel follow these rules, which the
handshake model of the protocol models document checks.

* The PHY-master request rises only when the PHY-update machine is idle, or
  backing off with its response window over, and the update acknowledge is
  low. A handoff can therefore take a response window on top of the
  acknowledge latency.
* The PHY-update request rises only when the PHY-master machine is idle with
  its acknowledge low, the scheduler does not hold it (the next candidate,
  unless overdue under Scheduling), tracking does not defer it (an expiry on
  its way through the PI datapath, Tracking), and its dirty record is clear.
* An update acknowledge that falls while its request is high fences at once.
  Moves that already transferred are in the PHY and the shadow together, so
  nothing is dirty.
* An update acknowledge that rises with no request and outside the response
  window fences, and so does an acknowledge of either kind that rises while
  the other handshake is open.
* A protocol fault on either handshake while a PHY-master window holds fences
  at once and counts as a lost window, and so does a port stall of the slice.
  Only an empty eye, a dead lane and a data timeout finish the restore and
  epilogue first.
* While fenced, both acknowledges are ignored except that either one high
  restarts the low-time count of a recovery.
* The update backoff must be at least the response window, so that a crossed
  grant is always seen while backing off. The backoff always lasts at least the
  response window.
* After reset both machines wait as in a release. An acknowledge
  that is high when the reset ends is not a fault, and neither request of the
  subchannel rises until both acknowledges have been seen low. One still high
  ``release_timeout`` cycles after the reset fences as a stuck acknowledge.

Timeouts count exactly. A PHY-master request without an acknowledge stays
high for ``mstr_ack_timeout`` cycles and the fence is raised in the cycle it
falls. An acknowledge still high ``release_timeout`` cycles after its request
fell fences in that cycle. A timeout register of 0 acts as 1. The release
timeout of a slice's release is the value latched at its grant. The sequencer
must release by the cycle ``rise + limit - 1 + s``, with ``s`` the slice's
counted stall cycles (Port stalls below), and a release in the cycle the
watchdog expires counts as a release. A sequencer fence (empty eye, dead lane,
data timeout) takes effect in the cycle after the acknowledge falls. An update
acknowledge first seen in cycle ``W + k``, where ``W`` is the first cycle in
which the withdrawn request is low, is a crossed grant for ``k`` below
``response_window``, so a window of 0 has none. The backoff lasts at least the
response window whatever ``upd_backoff`` says. A withdrawn request counts at
most one refusal, and a request withdrawn because its subchannel became the
next candidate counts a refusal only when a crossed grant follows it. When both
handshakes of a subchannel fault in the same cycle, the PHY-master cause is
reported. Type and rank fields are latched at the request rise and are zero
while the request is low.

A fence drops the subchannel's requests, flushes its queues and reports the
dropped jobs, stops its tracking and blocks its delay writes. Its status and
interrupt are set in its own page. Nothing of another subchannel changes.
Firmware recovers a subchannel by writing its recover bit. The fence clears
after both acknowledges have been low for ``recover_time`` cycles, and the
subchannel rejoins the round robin with a cleared deficit and fresh tracking
state, except that the rest of a read DQS move cut between ranks still lands
first (Tracking). The acknowledge and release timeouts are limited to 2,000 cycles, so
detection and fencing land within 2,048 cycles of the cycle in which the
acknowledge should have changed.

Port stalls
~~~~~~~~~~~

The PHY may hold ``cmd_ready_i`` or ``dly_ready_i`` low, but the bounds of
Scheduling hold only for a PHY that meets the port-stall limit
``port_stall`` (global ``PORT_STALL``): within any one window the block never
counts more than ``port_stall`` stall cycles. A stall cycle is delay beyond
the rates that the costs pay for, one command a cycle and one write every two
cycles for each source at the delay port. Each window has its own count, and
only its own commands and writes count for it.

* A command counts in every cycle in which it is on offer with
  ``cmd_ready_i`` low.
* A delay write waits in every cycle from the first in which it is on offer
  up to the cycle before it transfers or is dropped. While the two sources
  alternate, a refused write goes on waiting in the cycles in which the other
  source's write is on offer. A cycle in which a write of the window waits
  counts for the window while the window is live, except the write's first
  cycle on offer when the other source's write was not on offer in the cycle
  before, and the cycle right after a transfer of a write of the same source.
* A slice counts from its grant to the fall of its PHY-master request, and a
  cycle in which both its command and its write count counts once.
* A PHY-update window counts from the acknowledge rise to the request fall.
* ``port_stall`` is latched at the grant of a slice and at the acknowledge
  rise of a PHY-update window, and a new value applies from the next window.

The costs pay two cycles a write, so a port that takes one write every two
cycles from a source alone never counts. The first refused cycle of a write
offered after a gap is exempt by the first exception, and the refused cycle
after a transfer by the second. For example, a sequencer write that finds
``dly_ready_i`` low for three cycles right after a transfer of its slice
counts two, because only the first of them is exempt. A sequencer write that
alternates with tracking writes and is refused once in its turn also counts
two, that cycle and the tracking write's cycle after it, because its next
turn comes two cycles later. Its refused cycle is not exempt, because the
tracking write was on offer in the cycle before and no sequencer write
transferred then. Every write has at most one refused cycle that does not
count, so every counted cycle delays its source by at most one cycle against
one write every two cycles. A slice with ``s`` counted cycles therefore
releases by ``rise + limit - 1 + s`` (Slices and the sequencer).

The rule errs only toward counting. A write that is first on offer right
after the other source's write and is refused counts from that first cycle,
even when it has only just entered its slot. A count needs a waiting write
of the window itself, so a write that the PHY refuses never counts for
another window.

When a count passes ``port_stall`` in a cycle, the window's subchannel is
fenced with ``ERR_PORT_STALL`` in the next cycle. In that fence cycle a
command of the window on offer falls without a transfer, and the window's
write in its port slot is dropped, whether or not it is on offer in that
cycle, and reported to its source as dropped. Without this, a command stalled
at the fence could reach the DRAM after the request fell, while the
acknowledge still waits out its release. For a slice the fence is a lost
window, because the restore would need the stalled port itself.
``fenced_o`` rises and the slice's PHY-master request falls in the cycle
after the fence cycle, and the dirty record stays for the cleanup after
recovery. Its
``ERROR_INFO`` record names the slice's kind and rank. For a PHY-update
window it is an update-window fault. Moves that transferred are in the PHY
and the shadow together, and the Tracking section says what becomes of a move
started on some ranks.

A stall fences only the window whose commands or writes the PHY held. The
sequencer and tracking writes go on beside each other at one write every two
cycles or better, so a refused tracking write never delays the engine owner's
slice past its own bound, and a refused sequencer write never delays a
tracking batch. Tracking windows drain one at a time in grant order, so a
refused tracking write delays the windows granted after it, by at most
``port_stall + 4`` cycles each (Tracking), but it never counts for them. A
PHY that holds ``dly_ready_i`` low for every write fences each window that
has a write at the port, each for its own writes. A PHY that takes a write
only every other cycle, in step with the alternation, serves one source fully
and refuses the other in every turn, so only the refused window counts. The
command port serves only the owner, so a command stall fences the owner
alone.

For example, with ``port_stall`` 16, a slice whose RD waits 16 cycles for
``cmd_ready_i`` releases at most 16 cycles late and is not fenced. Had the RD
waited 17 cycles, the owner would be fenced in the cycle after the 17th, with
the RD withdrawn. In the same way, a tracking write of page 3 that the PHY
refuses for 40 cycles while page 0 owns the engine makes page 3's window
count its 17th cycle at most 18 cycles into the hold, and page 3 is fenced in
the next cycle with the write dropped. Page 0's sequencer writes go on in
alternate cycles, count nothing, and its slice ends within its bound. A
window of page 5 granted after page 3's starts its batch once page 3's writes
have left the port, and its moves land on every rank.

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
     - 13 codes and a committed flag per code, ``13*(CodeWidth+1)`` bits a word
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

The block has one clock and one reset domain. ``coc_rst_sync`` samples
``rst_ni`` at every rising edge of ``clk_i`` through two flops that have no
asynchronous clear, and its output is the reset of every other flop. That
reset therefore asserts and releases only just after a rising edge, and it
reaches the clears as a timed signal of ``clk_i`` (recovery and removal are
checked at every flop). ``rst_ni`` itself may change at any time. The memory
controller and the PHY are not reset with the block and sample its outputs at
every edge, so the outputs change only after a rising edge, also when the
block enters or leaves reset.

We count edges from the first rising edge at which ``rst_ni`` is low (edge 1).
When ``rst_ni`` changes inside the setup and hold window of an edge, either
that edge or the next one is edge 1. The block runs normally in the cycles that end at edges 1 and 2, so it samples
its inputs and transfers can complete there. It enters reset just after
edge 2, and from the cycle that begins at edge 2 its outputs hold the values
below. For example, a command with ``cmd_valid_o`` and ``cmd_ready_i`` high in
the cycle that ends at edge 2 has transferred, and ``cmd_valid_o`` is low in
the next cycle. Leaving reset is counted the same way. From the first rising
edge at which ``rst_ni`` is high (edge 1 again), the block leaves reset just
after edge 2 and first samples its inputs and changes state at edge 3. Below,
"the first cycle after reset" is the cycle that ends at that edge.

A low pulse on ``rst_ni`` is taken for certain when it is at least two periods
of ``clk_i`` long (6.0 ns), because it then spans a rising edge at which the
first flop samples it cleanly. The block then stays in reset for at least one
cycle, which clears every flop. A shorter pulse is either taken in the same
way or missed as a whole. The first flop may go metastable on it and has a
full cycle to settle before the second samples it. The clock must run while
``rst_ni`` is low.

At power-on the flops start at unknown values, and so do the outputs, until
the block takes its reset at edge 2. ``rst_ni`` must therefore be held low
with ``clk_i`` running, and the memory controller and the PHY must not act on
the block's outputs before that edge. From there on every control output is
known.

While the block is in reset, the outputs are as follows.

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
     - both state machines waiting for their acknowledge to be low, then
       idle, no subchannel fenced
   * - sequencer
     - idle. Every subchannel's dirty record is set for every kind and its
       trained flag is clear
   * - tracking
     - integrators, accumulators and pending moves zero, and no field is
       counted as committed
   * - step-table, shadow and eye-state RAMs
     - undefined while the block is in reset, then cleared by the
       initialization sweep

Each RAM owner sweeps its RAM one word a cycle, starting in the first cycle
after reset. The step table is written to zero (every entry ``OP_END``), every
shadow code to zero and every committed flag clear, and the eye state to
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
Up to edge 2 after ``rst_ni`` falls the logic behind every port still runs,
so a transfer there is an ordinary transfer of the port. Whatever it changed
inside the block is then reset with everything else.

A transfer in flight when the block enters reset (just after edge 2) is
handled as follows.

.. list-table::
   :header-rows: 1

   * - Transfer
     - When the block enters reset
     - In the first cycle after reset
   * - APB
     - a transfer with ``pready_o`` high in the cycle that ends at edge 2
       has completed. Otherwise ``pready_o`` stays low, a transfer in its
       access phase is dropped by the block, and a write that was already
       applied is lost with the register's reset
     - a transfer still held by the requester (``psel_i`` high) is taken as a
       new transfer and served once the initialization sweep is done, so a
       write is applied once, after the reset. A new setup phase is accepted
       and stretched the same way
   * - DFI PHY-master or PHY-update handshake
     - the request falls after edge 2. A slice or update batch in progress
       ends with no release sequence, and the codes it wrote stay in the PHY
     - an acknowledge that is still high is taken as the release of the
       window that the reset cut short. The handshake raises no request
       until it is low, and it fences only when it stays high for the
       release timeout
   * - command or delay write
     - a transfer with valid and ready high in the cycle that ends at edge 2
       has completed. The valid is low from the next cycle, and a valid that
       was still waiting falls without a transfer, whatever ``cmd_ready_i``
       or ``dly_ready_i`` does
     - no valid is high, and ``cmd_ready_i`` and ``dly_ready_i`` are ignored

A memory controller that follows the release rule drops its acknowledge
within the release timeout after the request falls, so a reset of any length
leaves a healthy subchannel unfenced. Both state machines of every
subchannel leave reset waiting for their acknowledge to be low, as in a
release after their request has fallen, and only then go to idle. A
PHY-master acknowledge held over a reset is not charged to the deficit or
the budget.

After reset the PHY keeps whatever codes it held, including scratch codes of
an interrupted sweep. Because every dirty record is set, the first PHY-master
windows of each subchannel run the exit entries of every kind on every rank
before any job, so no DRAM stays in a training mode. The PHY codes are trained
again by the job that firmware submits after reset. The reset cleanup writes
no host or DRAM Vref (Two-dimensional eyes), so firmware must run the Vref 2D
kinds again after a reset that may have cut one. The group record of a Vref
commit group is reset like the pair record, so a reset inside a commit group
leaves the rank's Vref and timing codes apart until the kind runs again.

A reset can also land inside a paired commit, after the first write of a
nibble's gate pair has landed and before the second (fine, then coarse), or
between write leveling's write DQS and its write DQ. No cleanup can repair
such a pair, because the block keeps no delay code across a reset. The pair
record is control state and is reset with everything else, and the
initialization sweep clears the shadow, so neither holds a code of either
half afterwards. Rewriting the pairs from the shadow in the reset cleanup
would write nothing, since no field is committed then. Keeping the record
through the reset would need flops that the reset leaves alone, and with a
single reset their content after power-on would mean nothing. The PHY
therefore keeps a gate pair up to one cycle off, or a write DQS without its
matching write DQ, in the same way as it keeps the scratch codes of an
interrupted sweep.

At the ports the split pair stays as it is until the nibble is trained again.
The cleanup windows after the reset write no gate, write DQS or write DQ
code, because they restore only codes whose committed flag is set. The next
read-gate job writes both gate fields at every step of both stages and commits a whole
pair for every nibble with an edge, whatever the PHY held. Write leveling
after a reset commits write DQS alone, because write DQ has not been
committed since the reset, so the write DQ codes stay apart from it until
write centering commits them. Firmware must therefore run read gate, write
leveling and write centering after a reset before it relies on reads or
writes of the subchannel.
