Protocol models
===============

The DFI handshakes and the delay-write pipeline decide most of what can go
wrong between subchannels, so we checked both with Murphi models before the
RTL of ``coc_dfi``, ``coc_sched`` and ``coc_dly`` was written. The models sit
in ``dv/model`` and run with rumur through ``dv/model/run.sh``, which compiles
the generated checker with ``gcc -O2 -mcx16`` and fails on any violated
property, deadlock or run past five minutes. ``make model`` runs both. It is
not part of CI.

Each model has a few constants named as rule switches (for example
``HoldMasterInResponse``). They are all true in the decided protocol. Setting
one to false brings back the counterexample listed below for that rule, which
is how the directed tests were derived.

Handshake model
---------------

``coc_handshake.m`` is clocked. Every step is one clock edge at which both
state machines of each subchannel react to the acknowledges of the current
cycle, after which each controller picks any value for its two acknowledges
in the next cycle. The controllers are therefore unconstrained: they can
grant, delay, refuse, drop an acknowledge early, acknowledge late, or stick.
Controller 0 can also break for good (stuck high or stuck low). Between clock
edges the model submits jobs, expires tracking intervals, writes the recover
bit, raises an empty-eye or data-timeout fault, and lets the scheduler pick
any eligible subchannel as the next owner.

The model contains, per subchannel, the PHY-master state machine (IDLE, REQ,
WIN, REL, FENCED), the PHY-update state machine (IDLE, REQ, WIN, REL,
BACKOFF and CROSS for a crossed grant), the dirty record, the recover bit and
the low-time count, one job, and one tracked field with a one-cycle PI
pipeline and one pending move. The sequencer runs a slice as cleanup (when
dirty), sweep with a scratch write, commit (final slice only), restore and
epilogue, one transfer per cycle. Timeouts are two cycles (acknowledge,
release, response window, backoff, recover low time).

Checked properties:

=======================================  ===========================================================
property                                 how it is checked
=======================================  ===========================================================
one owner of the engine                  a PHY-master request exists only for the owner
engine transfers                         only for the owner, in WIN, with its acknowledge high
tracking writes                          only in the subchannel's update WIN with its acknowledge high
retrain wins                             no tracking move lands after a commit made after its counts
one handshake at a time                  never both requests, and no PHY-master request while the
                                         controller may legally raise the update acknowledge
no live window while dirty               no update window and no sweep while dirty, and a healthy
                                         status with a dirty record only inside the owner's window
isolation                                the step of one subchannel, fences included, changes no
                                         state of the other
unexpected messages                      a grant to a busy sequencer or a window with no work is an
                                         error state
deadlock and progress                    rumur's deadlock check, and from every state subchannel 1
                                         can reach clean idle (even with controller 0 broken for
                                         good) and subchannel 0 can too unless its controller broke
=======================================  ===========================================================

The progress property is of the "can always reach" kind. It shows there is no
state from which recovery or progress is impossible, but it says nothing about
fairness or waiting bounds.

Delay-write pipeline model
--------------------------

``coc_dlypipe.m`` follows ``coc_dly`` cycle by cycle. Stage A alternates
between the sequencer and tracking when both wait and both can be taken, and
issues the shadow read. Each source has its own stage B, where the field is
merged into the word with the read data of the cycle before, and its own
stage C, the port slot. While both slots hold a write the port offers them in
alternate cycles, and otherwise the slot that holds one. The offered slot
writes the shadow on transfer (COMMIT, DELTA), and a slot holds its write
while it is not taken. The shadow RAM returns old data when a word is read and
written in the same cycle. Each subchannel has one word of two 2-bit fields.

Each subchannel has a PHY-master and a PHY-update live flag (window granted
and acknowledge high), and at most one of them is high. A sequencer write can
transfer only while the PHY-master flag of its subchannel is high, and a
tracking write only while the PHY-update flag is high. Between any two clock
edges the controller can drop a high flag or raise one after a low cycle. The
sources issue regardless of the windows, so a write can also meet the other
kind of window or none at all.

Writes are dropped only in the slots. A write there is dropped when its own
live flag has been low in this cycle and in the previous one, whether or not
its slot is offered. In the first
low cycle the valid is gated and the write holds, because the acknowledge may
just have fallen while the window flag is still up. A drop sends a one-bit
notice to the write's source and leaves the shadow alone.

The sequencer issues two requests (SCRATCH, COMMIT or RESTORE, to any word
and field, codes 1 or 2) and tracking issues two DELTA requests of plus
one. A reference shadow is updated whenever a COMMIT or DELTA
transfers, and every transfer is checked against it.

=======================================  ===========================================================
property                                 how it is checked
=======================================  ===========================================================
data                                     the shadow always equals the reference, and every shadow
                                         write changes only its own field
port code                                SCRATCH and COMMIT send their code, DELTA sends the reference
                                         plus the move, RESTORE sends the reference
order                                    per source, transfers happen in issue order
read after write                         a RESTORE or DELTA after a write of the same word sees it,
                                         through the port-code check
window                                   no transfer unless its source's live flag for its
                                         subchannel is high
drop order                               every drop notice is for the oldest write of its source
                                         that has neither transferred nor been dropped
service                                  a waiting source is passed over in at most one cycle in
                                         which stage A could take it
turn                                     a slot that holds a write is offered at least every
                                         other cycle
progress                                 with the port ready and a live window on every subchannel,
                                         some request retires or is dropped within three cycles
=======================================  ===========================================================

Results
-------

Both runs used rumur 2025.02.02 on a machine shared with other builds, so
the times are only a guide.

================  ===========  ===========  ========  ===========
model             states       rules fired  seconds   result
================  ===========  ===========  ========  ===========
coc_handshake     1,944,576    19,731,456   141       no error
coc_dlypipe       9,200,236    40,968,208   114       no error
================  ===========  ===========  ========  ===========

The handshake model took 81 s to 220 s over three runs, most of it in the
single-threaded liveness pass. The pipeline model's row is from its run with a
stage B and a slot per source, in ``make model`` on eight threads of a loaded
machine. It took 142 s on two threads and 187 s on eight under a heavier load.

Counterexamples and the rules they added
----------------------------------------

Each row is a counterexample found with the rule switched off, cut down to
the events that matter. Each one becomes a directed test.

====  ===========================================================  ============================================================
case  events                                                       rule added
====  ===========================================================  ============================================================
H1    Subchannel 1 has a pending move and raises its update        The PHY-master request rises only when the update state
      request. The controller does not answer, the request times   machine is IDLE, or in BACKOFF with the response window
      out and is withdrawn. One cycle later the controller         expired, and the update acknowledge is low.
      raises the update acknowledge (a legal crossed grant), and
      the scheduler picks subchannel 1 in the same cycle. Its
      PHY-master request rises while the crossed grant is high.
H2    The tracking interval of subchannel 1 expires in the cycle   A commit of a tracked field also drops the PI result for
      before its final slice commits read DQS. The PI result is    that subchannel and field that is still in the pipeline.
      still in the pipeline when the commit drops the pending
      moves, enters the pending table one cycle later and lands
      in the next update window.
H3    Subchannel 1 commits read DQS in its final slice. Its        A commit of a tracked field restarts that subchannel's
      interval expires during the restore of the same window,      interval and drops its partial counts in the commit cycle.
      with counts taken before the commit. The move is computed
      after the drop and lands.
H4    An update acknowledge rises with no request during           The PHY-update request stays low while the dirty record is
      subchannel 1's sweep, so the subchannel is fenced with a     set.
      dirty record. After recovery the interval expires, the
      update window opens before any PHY-master window and the
      move lands on scratch codes.
D1    A tracking DELTA to word 1 lands in cycle t. In the same     A write that lands in the read cycle on the same word is
      cycle stage A accepts the next DELTA to word 1 and reads     forwarded into the read data that stage B holds. The
      old data, while stage C refills with a RESTORE of word 0.    stage C bypass at merge time stays.
      At merge the word in C differs, so the second DELTA adds
      its move to the stale code and the first move is lost.
D2    A DELTA to field B of word 1 sits in C while subchannel 1    Only a write that lands is a bypass source for stage B.
      has a PHY-master window, and a COMMIT to field A of word 1   Writes are dropped only in stage C, when the live flag of
      waits in B. Tracking's live flag has been low for two        the write's source has been low in this cycle and the
      cycles, so the DELTA is dropped, and in the same cycle the   previous one.
      COMMIT merges with the word in C as its base. It carries
      the dropped move in field B, lands, and the shadow holds a
      move the PHY never got.
====  ===========================================================  ============================================================

Decided rules
-------------

The rules below complete the handshake and pipeline rules where the models
needed a decision. Those without a case above were decided by reasoning and
are enforced by the models as written, not found by them.

``coc_dfi``:

* An update acknowledge that falls while the update request is high in WIN
  fences the subchannel at once, as on the PHY-master side. Pending moves are
  dropped with the fence. Writes that already transferred are in the PHY and
  the shadow together, so nothing is dirty.
* An update acknowledge that rises in IDLE, or in BACKOFF after the response
  window, fences. An acknowledge of either kind that rises while the other
  handshake is open is the same fault.
* A protocol fault on either handshake while a PHY-master window holds fences
  at once and counts as a lost window. Restore and epilogue do not run and
  the dirty record stays set. Only the internal faults (empty eye, dead lane,
  data timeout) finish restore and epilogue first.
* In FENCED both acknowledges are ignored except that either one high
  restarts the low-time count of a recovery. A late PHY-master acknowledge
  after a PHY-master timeout is therefore harmless.
* The backoff after a withdrawn update request must be at least the response
  window, so that a crossed grant is always seen in BACKOFF. The register
  check or the specification must say so. The model ran with both at two
  cycles only.
* The PHY-update request rises only when the PHY-master machine is IDLE with
  its acknowledge low, the subchannel is not the scheduler's candidate, and
  the dirty record is clear (H4).
* Recovery is reported complete when the fence clears on a clean record, or
  otherwise at the end of the cleanup window.

``coc_sched`` and ``coc_seq``:

* A dirty record makes an unfenced subchannel eligible without a job. Its
  window starts with the cleanup and goes on to the job's slice in the same
  window when a job is waiting.
* Withdrawing the candidate's update request opens a response window, and the
  PHY-master request waits for it (H1). A handoff can therefore take the
  response window on top of the acknowledge timeout, and the eligibility
  margin and the grant bound must include it.

``coc_track``:

* A commit drops pending moves and any PI result in flight for its field (H2),
  and restarts the interval of its subchannel (H3).

``coc_dly``:

* The data stage B holds must equal the shadow after every write that landed
  up to and including its read cycle (D1), and after every write that lands
  while it waits for its slot. One way is a register of the word
  written in the previous cycle, applied when the read data arrives.
* The window check runs in the slots only. A sequencer write checks the
  PHY-master live flag of its subchannel and a tracking write the PHY-update
  flag. The write is dropped when that flag has been low in this cycle and in
  the previous one (D2). In the first low cycle the acknowledge may just have
  fallen while ``coc_dfi`` still holds the window flag, so the valid is gated,
  nothing transfers and the write waits.
* Only a write that transfers and writes the shadow is a bypass source for
  the merge in stage B. A dropped write never is (D2).
* Drop notices are one-bit pulses without a tag, one line per source. At
  most one write of each source is dropped per cycle, and the writes of a
  source leave its slot in issue order, so each notice belongs to the oldest
  write of its source that has neither transferred nor been dropped. The
  sources count notices in that order.
* The slots are chosen from registers only. A write of the other source can
  land on the word of a write waiting in a slot only after the waiting write's
  live flag has been low for two cycles, so the waiting write is dropped and
  never lands its stale word.

What the models leave out
-------------------------

The handshake model has two subchannels, one job and one tracked field per
subchannel, one pending move, and a port that is always ready. It has no
deficit, budget, slice limit or watchdog, and the scheduler picks any eligible
subchannel rather than running the round robin. The dirty record is one bit
and a cleanup is one transfer. Only controller 0 can break for good, because
the two subchannels are symmetric. Isolation is checked by comparing the
other subchannel's state around each subchannel's step and by the progress
property, not by comparing whole runs with and without a fault. It leaves out
the deferral of an update request while an expiry is in the PI datapath
(Tracking in the design specification), which holds a rise back for a
bounded time, and it has not been run again since the deferral was added.

The pipeline model has one word per subchannel (one rank, one nibble), two
fields, two requests per source, codes of 1 or 2 for SCRATCH and COMMIT and
tracking moves of plus one.
It has no APB readback on the read port and no rank ordering. A live flag
can rise again after a single low cycle, which is faster than any real
handshake, so the model is stricter than the hardware there. Its first form,
with three sequencer requests, all four code values and a "can always
retire" liveness property, ran past five minutes and was cut down to the
sizes above. The bounded progress check replaces the liveness property.
With a stage B and a slot per source and moves of plus and minus one it
explored 30,120,243 states in 579 s on two threads, so the moves were cut to
plus one. A lost or doubled move still shows as a wrong code. The model has no
port-stall counts. Their rule is checked against the ports by the
``window_unit`` proof and by assertions in every simulation.

Neither model has the port-stall fence. The handshake model's port is
always ready, and in the pipeline model a write in its slot drops only after
its live flag has been low for two cycles, while the hardware also drops it
in the cycle of a port-stall fence of its window. That drop also happens in
the slot, one at a time and in issue order per source, which is all that the
drop notices rely on.

Neither model checks timing beyond the small counters, fairness, or the
40,000-cycle and 2,048-cycle bounds, which are left to simulation and
formal proofs.
