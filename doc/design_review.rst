Design review
=============

The architecture was reviewed before any RTL was written, by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and a recomputation of every budget. A second
round of cases was worked through the plan and the requirements later. The
table keeps each fault that held, the fix now in the design, and the test or
run that covers it. The status column says whether that test exists and
passes on the main branch. "Passes" means the test is in the regression list
and passed when the table was last checked against a run of it. A test marked
"planned" is in the test plan of the verification document and has not been
written yet. The formal results are those recorded in the README for
``make formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R1
     - A periodic read Vref 2D job takes about 60 slices. With read DQS
       tracking frozen for the job, a drift of one step per 20,000 cycles
       leaves live traffic 20 steps off, and the Vref rows are measured at
       different drift.
     - high
     - Tracking runs through every job. DQS sweeps are offset by the tracking
       change since the job began, read from the shadow at each slice start,
       and a DQS commit adds that change. Pending moves of a committed field
       are dropped and the integrator is kept.
     - top-level ``r1_vref_drift``, passes at seed 1 with every nibble
       within one step. It failed by two steps on one nibble before the
       job hand-off and delay-port changes, and the committed read DQS has
       no bound in the specification (README, known issues)
   * - R2
     - A read deskew retrain sweeps DQ with back-to-back reads, and the phase
       detector counts those training reads, so the loop walks live read DQS
       the wrong way. Counts taken before a move are reused after it.
     - high
     - No accumulation from the PHY-master request rise to the acknowledge
       fall. The interval restarts with its counts dropped when a move lands
       or a job ends.
     - tracking unit test ``hold_windows`` and top-level ``track_window_pd``
       (a retrain with phase-detector activity inside its windows), pass
   * - R3
     - Write drift of 3 steps with a step limit of 1. Moving write DQS does
       not change the DRAM's oscillator count, so every drift job moves
       again, and a write retrain that absorbed the drift is undone.
     - high
     - Per rank and nibble a baseline count and an applied correction. The
       move is the wanted correction less the applied one. A write DQS or
       write DQ commit zeroes the correction, drops pending write moves and
       reads a new baseline.
     - tracking unit test ``write_drift`` (converges in 3 updates, then a write
       commit and drift counts move nothing) and top-level
       ``track_write_drift``, pass
   * - R4
     - Hysteresis 4, 7-bit codes, an eye passing at codes 110 to 127 and 0 to
       2. The three passes from zero never open a run, and the center comes
       out at 118.5 instead of 120.
     - medium
     - The eye rule is defined on the circle. The RTL counts raw passes from
       code zero and extends a run open at the top code by them.
     - eye unit tests ``directed`` and ``random``, top-level ``rd_center_wrap``
       and ``wr_center_wrap``, all pass
   * - R5
     - Weights 10,1,1,1,1,1,1,1 with a unit of 512. One slice per visit caps
       subchannel 0 at 4,096 cycles a round (53% against 59%), and its
       deficit grows without bound.
     - medium
     - Quantum clamped at the slice maximum with the clamp in status, deficit
       capped at one quantum plus the worst overrun, fairness condition
       stated with handshakes and unused slice tails.
     - scheduler unit tests ``clamp``, ``fair_equal`` and ``fair_weighted``, and
       top-level ``fairness_top`` and ``fairness_weighted``, all pass
   * - R6
     - Tracking had priority at the delay port. Seven batches of up to 560
       writes queue ahead of the owner's last step and write-back, and push
       the owner past its slice limit.
     - high
     - Sequencer and tracking alternate when both wait. Step, write-back and
       epilogue are costed at that share. The update interval has a minimum.
     - top-level ``r6_last_step``, passes
   * - R7
     - Budget left is the release allowance plus 100, so the slice limit is
       100. A legal acknowledge after 300 cycles puts occupancy 200 cycles
       over budget.
     - medium
     - The slice is counted from the request rise. Eligibility needs budget
       for the release allowance, the acknowledge timeout and a minimum
       slice. Each cycle is charged to the window in which it falls.
     - scheduler unit test ``budget`` and top-level ``budget_straddle`` (slices
       straddling window boundaries under a binding budget), pass. The formal
       budget property is checked to 48 cycles
   * - R8
     - A firmware job queued behind a long job of its own subchannel waits
       about 164,000 cycles.
     - medium
     - Jobs of one subchannel run one at a time. The 40,000-cycle bound covers
       the active job's wait, first slice and between slices, and the queue
       status shows jobs waiting behind their own subchannel.
     - scheduler unit fairness tests and top-level ``fairness_top`` print and
       check the largest wait, all pass
   * - R9
     - The acknowledge falls early in a write Vref 2D slice. Scratch DQ codes
       and a swept DRAM Vref stay in place, and traffic resumes on them after
       recovery. A watchdog cut or a reset mid-slice does the same.
     - high
     - A dirty record per subchannel survives a fence. A fence inside a held
       window finishes restore and epilogue first. Otherwise the first
       window after recovery runs a cleanup. After reset every record is
       dirty.
     - top-level ``recover_with_job``, ``recover_no_job`` and
       ``reset_mid_slice``, pass
   * - R10
     - A PHY-update request is withdrawn at its timeout T and the controller
       acknowledges at T+1. The acknowledge rises with no request, and a
       healthy subchannel is fenced.
     - medium
     - An acknowledge rising within the response window after a withdrawal is
       a crossed grant. Nothing is written, the acknowledge must fall within
       the release timeout, and a refusal is counted.
     - top-level ``crossed_grant``, passes
   * - R11
     - A delay write waits with ready low. The acknowledge falls in cycle t
       and ready rises in cycle t, so the write transfers outside the window.
     - medium
     - Command and delay valids are gated in the same cycle by the live
       acknowledge and may fall without a transfer.
     - top-port assertions in every top-level test, ``backpressure_r11``
       passes, and the formal window property, proved by k-induction

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - S1
     - Tracking has moved write DQS from 40 to 52. A periodic job's write
       leveling commits 40 again and leaves write DQ behind, so live writes
       run 12 steps off until write centering commits, and for good if the
       mask holds only write leveling.
     - high
     - When write leveling commits a nibble's write DQS, the nibble's write
       DQ codes move by the same amount in the same window, in the PHY and
       the shadow.
     - top-level ``wr_level``, passes
   * - S2
     - The acknowledge falls early during a sweep and the subchannel recovers
       with no job. Cleanup waits for a window that is granted only to a
       subchannel with a job, so live reads keep the scratch codes.
     - high
     - A dirty record makes an enabled, unfenced subchannel eligible without
       a job, and recovery is reported complete after the cleanup.
     - top-level ``recover_no_job`` and scheduler unit test ``limits``, pass
   * - S3
     - Offsetting a read DQ sweep by the read DQS tracking change corrects the
       drift twice. A bit centered at 35 is committed at 30.
     - high
     - The offset applies only when the swept field is itself a tracked DQS
       field. DQ sweeps and commits carry none.
     - top-level ``s3_dq_drift`` (read DQ sweep while read DQS is tracked by
       19 steps), passes
   * - S4
     - A quantum shorter than the acknowledge latency. The slice limit passes
       before the window opens, the deficit never builds up, and the job is
       granted forever without progress.
     - medium
     - Enabling the engine is refused while an enabled page has a quantum
       below the acknowledge timeout plus the minimum slice plus the release
       allowance.
     - top-level ``enable_refused``, passes
   * - S5
     - Hysteresis 8 and an eye at codes 121 to 127 and 0 to 20. The seven
       passes at the top never open a run, so the center comes out at 10
       instead of 6.5.
     - medium
     - The eye rule is defined on the circle. The RTL extends a first run
       that starts at code zero downwards by the raw passes ending at the top
       code.
     - eye unit test ``directed``, passes
   * - S6
     - All controllers refuse PHY updates for a long stretch. A subchannel's
       PHY-master request waits about 1,000 cycles for its pending update
       request to time out, uncharged, and the round grows past the fairness
       bound.
     - medium
     - The next candidate's unacknowledged update request is withdrawn, and
       no new one rises until its PHY-master request has risen.
     - top-level ``upd_refused_long`` (a retrain's first slice is not delayed
       by the refused update requests), passes

Code review findings
--------------------

A code review of the landed RTL found the cases below. The rules they led
to are in the design specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - C1
     - Hysteresis 3 and a DQS edge one code before the coarse sample point
       that first sees it. The old fine window ended at that sample point, so
       the nibble showed a single passing code and was fenced as a dead lane.
       An edge one code past the sample point before it left a single failing
       code and gave a whole-circle result. The coarse stage also swept every
       coarse code.
     - high
     - The read gate has a linear edge search of its own. The coarse stage
       stops once every nibble has H passing steps, and the fine stage starts
       half a cycle ahead of the coarse sample point and runs ``N + H`` steps,
       so every edge in the coarse bracket gets its H passing steps. The
       committed pair is the edge itself, by the rule in the specification
       (Eye search).
     - top-level ``gate_offsets`` (edges at every offset around a coarse
       point and the fine wrap) and ``gate_off_cycle`` (a gate one cycle
       off), pass. ``gate_off_cycle`` seed 2 needs the test model that keeps
       each stage's own samples, because fine step 0 measures the sample
       point of coarse step ``c1 - 1`` again
   * - C2
     - The acknowledge falls after a nibble's gate coarse commit has landed
       and before its fine commit, or between write leveling's write DQS
       commits and the write DQ walk. Live traffic resumes on a split pair.
       A job failing between the gate stages left the coarse result with the
       old fine code.
     - high
     - Pairs are committed one nibble at a time under a pair record in the
       dirty record. A record still set after a lost window is replayed as
       commits by the cleanup window, which rolls the pair forward. The
       coarse stage commits nothing (third review case N4).
     - top-level ``pair_split`` (window lost between the halves, the
       plant's codes checked before traffic resumes), passes
   * - C-S1
     - Eight subchannels at equal weights and the old defaults (quantum 1,024,
       slice minimum 256). The top-level share of subchannel 1 was off by
       0.0076 of the window, 6.1% of its 0.125 share, while the specification
       asked only for 0.05 of the window. Unused slice tails longer than the
       release timeout plus 64 were dropped at the deficit cap.
     - high
     - Fairness is stated relative to each share. A fairness rule on the
       settings is derived from the deficit swing and flagged in
       ``STATUS.fairness_unmet``. The cap carries every unused tail, and the
       defaults (quantum unit 128, slice minimum 128) meet the rule with a
       bound of 4.7%.
     - scheduler unit tests ``fair_equal`` and ``fair_weighted`` (weights
       16,7,7,7,7,7,7,7, and 28,3 at two subchannels) print the worst
       relative error of every subchannel, pass. Top-level ``fairness_top``,
       ``fairness_weighted`` and ``share_*`` measure relative to each share,
       pass
   * - C-S2
     - With controllers that acknowledge and release late but inside their
       timeouts, seven slices at the register limits make a grant wait of
       up to 58,905 cycles by the old formula, above the 40,000-cycle target.
     - high
     - Grant rule: the sum of ``slice_max + release_timeout +
       response_window + 64`` over the other enabled pages must be at most
       40,000 cycles. Engine enables and writes while enabled that break it
       are refused with ``pslverr``.
     - unit test of the setting rules (``sched_check_random``,
       ``sched_check_directed``), pass, and the formal grant bound at the new
       formula. Top-level ``setting_rules``, passes
   * - C-S3
     - Writes of weight, quantum unit, slice limits and timeouts while the
       engine is enabled were not checked, so a quantum could be made too
       short for progress after the enable.
     - medium
     - ``coc_regs_check`` checks every write against the no-progress rule
       and the grant rule on the settings it would leave, in four pipelined
       cycles, and a register write takes four wait states.
     - unit test of the setting rules with random writes while enabled,
       pass. ``enable_refused`` and top-level ``setting_rules`` pass
   * - C-S4
     - The next candidate's PHY-update window is held open by delay-port
       backpressure, and the others end their slices short of deficit
       (small quantum, slow releases). They were credited only when there
       was no candidate at all, so the engine waited for the held candidate
       and the others waited about 150,000 cycles. A stand-in grant also left
       the pointer on the candidate, so by reasoning a subchannel behind it
       could wait for nearly two rounds.
     - high
     - When the engine is free and the candidate cannot raise its request,
       the first eligible subchannel that can is granted and the pointer
       moves past it. The candidate loses the turn and keeps its deficit.
       With nobody grantable, every subchannel short of deficit that can
       raise its request is credited.
     - scheduler unit tests ``held_update`` and ``held_short`` (one window
       held for 150,000 cycles), pass, and ``held_short`` fails on the
       previous RTL. The formal grant bound with the batch drain left free
       passes to its stated depth, and did not reach the fault on the
       previous RTL at that depth
   * - TR1
     - A read DQS move of +3 is computed under a step limit of 3 and waits
       behind refused update windows. Firmware lowers the step limit to 1,
       and the move still lands as +3, against the step-limit invariant. The
       step proof missed it because it held the page settings constant.
     - medium
     - Every tracking write is limited again by the page's step limit in the
       cycle it is issued to the delay port. A write-drift applied correction
       takes the move as issued, and later ranks of a read DQS move carry the
       issued value. The proof lets page writes come in any cycle.
     - tracking unit test ``step_lower`` and the unbounded step proof in
       ``make formal``, pass. The proof fails at step 10 on a copy without
       the limit at issue
   * - TR2
     - DQS ramping one step per 20,000 cycles with one step of jitter, at the
       default gains, dead band and interval. The integrator winds up while
       the one-step limit slows the pull-in and overshoots once locked, and a
       dead band compared with the rounded output waits for 1.5 steps. The
       tracked code ends 2.01 steps from the true center.
     - medium
     - The integrator keeps its old value when the step limit cuts the move,
       and the dead band is compared with the exact output. The integrator
       stays below 16 steps, so its clamp is gone.
     - tracking unit test ``pi_numpy`` against the NumPy model, 1.25 and 1.22
       steps on its two seeds, passes
   * - TR3
     - The tracking testbench's model counted phase-detector samples while a
       subchannel's dirty record was set, which the specification excludes,
       so ``fence_dirty`` predicted moves that the unit rightly never made.
     - low
     - The model takes no counts while dirty and restarts the interval when
       the record clears. The test now drives counts while dirty and checks
       that none of them moves a code after the cleanup.
     - tracking unit test ``fence_dirty``, passes
   * - TR4
     - A move waits for both ranks of a nibble and a retrain commits read DQS
       of rank 0 only. The unit dropped rank 0's move and kept rank 1's, but
       the testbench model and the NumPy model dropped both, and the
       specification did not say which.
     - low
     - A read DQS commit drops the pending move of the committed rank only,
       because the other ranks still hold the code the move was computed
       against. The specification and both models now say so.
     - tracking unit test ``retrain_wins`` (subchannel 3), passes

   * - C-S5
     - A slice ended at its job's end and the deficit was capped at
       ``q + e``. At the defaults a page whose jobs are write-drift jobs of
       about 250 charged cycles got one job per visit, about 7% of the engine
       against 12.5%, whatever its weight.
     - high
     - A slice whose job ends with limit left goes on with the head job of
       the queues in class order while its pass start and first prologue fit
       (Job ends inside a slice). The deficit carries what the slice leaves.
     - scheduler unit ``sched_short_*`` and top-level ``share_short_equal``,
       ``share_short_weighted``, ``share_short_spread``, pass. They fail on
       the previous RTL (short-job pages far below their share)
   * - C-S6
     - A PHY that held page 3's tracking write 40 cycles fenced page 3 and
       also page 0, the engine owner, whose sequencer write waited behind it.
     - high
     - Each stream has its own merge stage and port slot, offered in
       alternate cycles, and a stall cycle counts only for the window whose
       own write the PHY refused (Port stalls).
     - top-level ``stall_held_tracking``, ``stall_held_owner``,
       ``stall_under_back_to_back``, ``stall_meets_ack``,
       ``stall_meets_reset``, pass. ``window_unit`` proves the count rule at
       the pins, the re-offer within two cycles and the turn of each slot

Third review
------------

A third round worked cases through the rules written after the code review:
the read-gate search and the pair record, the two-dimensional eyes, the
scheduling rules (fairness relative to each share, the grant rule, the
stand-in for a candidate that cannot raise its request, the deficit cap), the
slice limits and the tracking loop.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - N4
     - ``N = 128``, ``H = 3``, DQS edge at ``E = 1000``. The coarse stage
       committed the interim pair (8, 64), which lies 88 fine codes (1.375 UI)
       past the edge. The fine stage runs 43 steps here and up to 131, far
       more than one slice, and every slice end restored that pair, so live
       reads between slices ran with a gate about one cycle off both the old
       and the new pair.
     - high
     - Nothing is committed between the gate stages. The gate search keeps
       ``c1`` per nibble with the subchannel's job context, the write-back
       between slices restores the old pair, and only the fine stage commits,
       so a job that stops between the stages leaves the old gate.
     - ``top_gate_offsets``, ``top_gate_off_cycle`` and ``top_pair_split``
       of the training test layer, which is not yet in this regression. Run
       against this fix, the gate tests pass. ``top_pair_split`` still
       expects the interim pair on the nibbles after the split one, so it
       fails until it expects the old pair. With that expectation it passes
   * - N5
     - Write leveling has ``W = NumNibbles``, and the cost table gave its
       commit group as ``2*W + NumNibbles + 8 + 8*NumNibbles``, 118 cycles at
       ten nibbles, while the text and the RTL give 198. The table left out
       the four write DQ writes per nibble that follow each write DQS commit.
     - medium
     - The table now has one formula, ``2*(W + F) + NumNibbles + 8`` plus the
       pair wait, with ``F = 4*NumNibbles`` for write leveling. The RTL already
       costed the write DQ writes and is unchanged.
     - none beyond the existing write-leveling tests. No test measures a
       leveling commit group against its fit check
   * - N6
     - Four ranks, seven kinds, every epilogue a PRE and an MRW with 32-cycle
       waits. The cleanup after reset costs about 2,000 cycles, more than a
       1,024-cycle quantum less a 200-cycle acknowledge wait. Taken as one
       piece it could never pass its fit check, and the subchannel would be
       granted forever. An entry's 16-bit wait can exceed the 4,096-cycle
       slice maximum alone.
     - medium
     - The RTL already splits the cleanup into pieces of one kind and one
       rank, keeps the next piece in the dirty record and runs as many as fit
       a slice. The specification now says so and names ``clean_max``, the
       costliest piece, which firmware must count in ``slice_min`` under the
       no-progress rule. Nothing in the design checks ``slice_min`` against
       the tables.
     - ``top_reset_cleanup_pieces`` and ``top_max_reset_cleanup_pieces``
       (200-cycle exit waits on every kind, cleanup over many windows in kind
       and rank order, each window within the slice maximum, then a job)
   * - N14
     - A reset lands after a nibble's gate coarse write and before its fine
       write. The pair record is reset, so no cleanup replays the pair, and
       the PHY keeps a gate up to one cycle off until the nibble is trained
       again. The specification said only that no record is set after reset.
     - low
     - None in the design, because the block keeps no delay code across a
       reset. The record is reset, and the shadow is cleared by the
       initialization sweep, so a replay from either would write nothing,
       and a record kept through the reset would need state that does not
       depend on the reset. The Reset section states the outcome at the
       ports. Firmware runs read gate, write leveling and write centering
       after a reset.
     - ``top_reset_pair_split`` (a reset between the halves of a gate pair
       and of a leveling pair, the split pair kept through the cleanup, then
       made whole by a gate, leveling and write-centering job), passes
   * - N14b
     - A reset pulse of three cycles inside an open window, with a controller
       that drops its acknowledge 20 cycles later as the release rule allows.
       In the first cycle after reset the acknowledge is still high, counts
       as an acknowledge with no request, and fences a healthy subchannel.
     - low
     - After reset both handshakes wait as in a release. An acknowledge high
       when the reset ends is not a fault, no request rises until both
       acknowledges are low, and one still high after the release timeout
       fences as a stuck acknowledge.
     - top-level ``reset_ack_held``, ``reset_mstr_ack``, ``reset_upd_ack``
       and their ``_rise`` forms, pass
   * - N12
     - The specification gave write drift a landed flag per word and did not
       say where the amount lives or what a commit, a baseline or a fence
       does to it. (a) A +1 lands on rank 0, nibble 2, a write-centering
       commit and the epilogue baseline follow, and the next read adds the
       stale +1, so write DQS is pushed one step off the trained point. (b) A
       +1 lands and a fence clears the pending moves with its amount, so the
       next drift job applies it again. The unit already cleared the landed
       flag on a commit or baseline and kept the amount through a fence, so
       (a) and (b) did not happen as written. It did lose the amount when
       tracking was disabled or fenced between the transfer of the write and
       its landing, because a landing was counted only while the move was
       still pending, and the next count moved write DQS by +1 again.
     - medium
     - A write DQS landing always sets the landed flag, and the amount stays
       per word in state that a disable or fence does not clear. A commit or
       baseline of the rank sets the zero flag and clears the landed flags.
       The specification gives the effect of every event on the flags and
       the amount.
     - tracking unit test ``drift_landed``: the commit and baseline case,
       tracking disabled in the cycle after the transfer, and a fence after
       rank 0 landed and before rank 1. Passes, and fails on the unit before
       the fix with a second +1 after the disable
   * - N13
     - Step limit 3, +3 computed for nibble 4, rank 0 is issued +3, firmware
       writes a step of 1 and rank 1 is issued +1. The specification said
       both that later ranks keep the issued value and that the ranks can be
       left apart. The unit limited each write again, so rank 1 stayed two
       steps off rank 0 until its next commit.
     - low
     - The step limit is taken once per move, at the issue of its first
       write, and every later rank of a read DQS move uses it. The invariant
       and the step proof speak of the step in force when the first write of
       the move was issued, and the proof build now has two ranks.
     - tracking unit test ``step_lower`` (subchannels 3 and 4) and the step
       proof in ``make formal``. ``step_lower`` fails on the unit before the
       fix with rank 1 moved -1 against -6
   * - N1
     - Write Vref 2D on rank 0. The MRW of the chosen row transfers and clears
       the Vref bit, the write DQ commits of nibbles 0 to 5 land, and the
       acknowledge falls before nibble 6. The cleanup restores only the swept
       field, so nibbles 6 to 9 return to their old offsets while the DRAM
       keeps the new Vref, and recovery reports a healthy subchannel. Read
       Vref 2D has the same gap between the host Vref and the read DQS
       commits.
     - high
     - The Vref commit and the timing commits of a rank are one commit group.
       A group record per subchannel is set at the first Vref commit and
       cleared once the last timing commit has landed, and it counts the
       timing commits that have landed, which are the first ones issued. The
       Vref bit stays set while it is set. The cleanup rolls the group forward
       from the fold result that the eye keeps: the Vref commit again, then
       the timing commits after the ones that landed, then the Vref restore.
       The record keeps the ``OP_VREF`` fields of the group's start, so a
       table rewritten before the cleanup does not change the roll-forward. The piece costs the
       fold commit group on top of the restore. The trained DRAM Vref changes
       when the commit MRW transfers at the command port
     - top-level ``top_vref_group_wr`` (cut after 26 of 40 write DQ
       commits) and ``top_vref_group_rd`` (cut inside the host Vref commits,
       then inside the read DQS commits of a second job), pass with the fold
       tie rule of N3 in place
   * - N2
     - A read Vref 2D job runs on a subchannel whose host Vref was never
       committed. Every slice end skips the restore of the uncommitted field,
       so live reads between slices run at the scratch Vref of the last row,
       and a job that fails with an empty region leaves it there.
     - medium
     - A page register ``HOST_VREF`` (reset ``N/2``) holds a default host Vref. A
       host Vref restore writes it as a scratch write to every nibble of the
       rank whose host Vref was never committed, at every slice end and
       cleanup of a read Vref 2D sweep. The reset cleanup writes no host Vref,
       for the reason given under N15
     - top-level ``top_vref_default_host`` (every slice end at the default,
       then an empty nibble left at the default and uncommitted), passes
   * - N3
     - Hysteresis and ``codes_per_row`` 4, a diamond eye symmetric about row
       3.5. The stacks of rows 1 to 4 and 2 to 5 tie at side 16, the smaller
       top row wins, and the trained row is 2 instead of 3 or 4. With every
       row passing the same interval the fold picks a row 1.5 rows from the
       bottom of the region.
     - medium
     - On equal sides the stack with the larger sum ``k*K`` plus the length
       of ``J`` wins (the smallest length over the nibbles for a shared
       Vref), and only then the smaller top row and the fewer rows. The eye
       unit compares the larger of ``k*K`` and the length, which orders equal
       sides as the sum does, so the best-stack compare stays one stage. The
       stack height is kept past one circle, because the sum needs it
     - eye unit test ``fold_directed``: the diamond and the equal rows, each
       per nibble and shared, train at row 3, and six rows at ``K`` 255 train
       at row 2. The random ``fold`` tests use the new rule. Passes, and fails
       on the unit before the fix with rows 2, 1 and 0
   * - N15
     - A table set with no ``OP_VREF`` in its write Vref 2D table leaves
       ``mr_index`` undefined, and the reset cleanup can then write entry 0 of
       the mode-register table as the DRAM Vref. After a reset that did not
       cut a Vref sweep, the cleanup replaces a trained Vref with the table
       default while the write DQ codes stay trained for the old one.
     - low
     - A cleanup writes a Vref only when its record has the Vref bit, which
       only a Vref 2D row sweep or commit group sets. The reset cleanup writes
       no Vref, because after a reset the block cannot tell whether a sweep
       was cut. A Vref kind whose table has no ``OP_VREF`` passes over its
       ``OP_SWEEP`` entries, runs its other entries and completes with nothing
       committed, so ``mr_index`` is never read without an ``OP_VREF``. A reset
       that cuts a Vref sweep leaves a row's Vref in place until the kind runs
       again, which is listed in the known issues
     - top-level ``top_vref_no_entry`` (no Vref MRW, no delay write, nothing
       committed) and ``top_vref_reset_dram`` (no Vref write in the cleanup
       after reset, the trained DRAM Vref kept), pass, and so do the reset
       tests
   * - N7
     - Weights 2,1,...,1, quantum unit 392, ``slice_min`` 128, release
       timeout 200. Page 0 runs to its limit of 784 and releases 150 cycles
       late, so its deficit is -150. Read as written (eligible only with a
       positive deficit), its next turn is skipped with a credit and the turn
       after is credited again under the cap, so it gets 1,342 cycles per two
       rounds against 784 per round for each light page, 11.5% under its
       share.
     - high
     - The specification states classic deficit round robin: one credit at
       the turn, then the test in the same turn. The deficit is now charged
       only while the PHY-master request is high, so a release is charged to
       nobody and a slice leaves at worst -16 (the overrun margin). The
       no-progress rule asks for a clamped quantum of at least
       ``mstr_ack_timeout + slice_min + 16``, which ``coc_regs_check``
       enforces, so one credit always gives a limit that holds the
       acknowledge wait and a useful slice, and no turn is skipped.
     - scheduler unit test ``overrun`` (this case, every slice held up to 16
       cycles past its limit, 150-cycle releases against a release timeout
       of 200), passes. Setting-rule unit tests ``random`` and ``directed``
       pass with the new rule. Fixed
   * - N8
     - Eight pages at weight 4, quantum unit 1,024, other registers at
       default. Page 0 stops 10 cycles short and releases in 150 cycles, so
       its deficit is -140. Read as written, it is passed over at its next
       turn and its job waits 14 visits (54,656 cycles).
     - high
     - The N7 fix. The release is not charged to the deficit, and the
       no-progress rule makes every credited deficit at least
       ``mstr_ack_timeout + slice_min``, so every acknowledge comes within
       its limit and no turn is skipped at legal settings. The grant bound of
       one visit of every other page then holds, and the visit still counts
       the release and response windows, which take wall-clock time.
     - scheduler unit test ``overrun_wait`` (this case), passes. The
       top-level test ``top_wait_worst_s1`` (slice maximum 3,642, both
       PHY-master timeouts 2,000, acknowledges and releases at 1,999 cycles)
       passes with the testbench changes for the new rule, with a largest
       wait of 35,382 cycles against a grant bound of 39,998. With the
       earlier testbench it measured 37,536 and failed on its own job-end
       check. Fixed
   * - N10
     - Defaults, eight pages. Page 7's update window is acknowledged when
       page 6 is granted and stays open about 900 cycles, longer than page
       6's visit. Page 7 cannot raise its request at its turn, the pointer
       moves past it, and the same happens every round with no bound.
     - medium
     - A candidate that cannot raise its request keeps its turn. Stand-ins
       are taken one slice each from a second pointer, the round-robin
       pointer stays on the candidate, and passes are not credited at a
       stand-in grant. The candidate stays announced, so ``coc_dfi`` holds
       off its new update requests. From the announcement its tracking batch
       also starts no new move: a waiting window closes unwritten, and a
       draining batch finishes only the ranks of the read DQS moves it has
       started. The open window then closes within
       ``2*(NumNibbles*(NumRanks - 1) + 1) + NumRanks + 9`` cycles plus the
       release, and each cycle the PHY holds ``dly_ready_i`` low adds one.
     - scheduler unit test ``candidate_turn`` (this case at eight and two
       subchannels), passes with the victim granted after one stand-in and a
       largest wait of 4,169 cycles. It fails on the previous RTL, where the
       victim is never granted. ``held_update`` and ``held_short`` pass with
       the model's new turn rule. The batch stop is covered by the
       assertions ``stop_started_only_a`` and ``close_waiting_only_a`` of
       ``coc_track`` in every top-level test, and by the top-level test
       ``batch_stop``, which passes (update request down at most 16 cycles
       after the grant of the turn before, no stand-in, no move split over
       ranks). Fixed
   * - N11
     - Budget with 600 cycles left, so the limit is 536. The PHY holds
       ``cmd_ready`` low for 3,000 cycles in the epilogue (legal
       backpressure), and the slice runs to the 4,096-cycle watchdog, about
       3,560 cycles over budget. The budget invariant and the deficit swing
       ``e`` break, and a visit can last 4,096 plus the release and response
       windows plus 64 cycles, so the grant rule's sum is 43,176 at its
       accepted limits. The same holds for ``dly_ready`` stalls.
     - medium
     - Fixed with the port-stall limit (fifth review). The PHY may hold a
       port not ready for at most ``PORT_STALL`` counted cycles in a window,
       a slice releases by its limit plus its counted stall cycles, and the
       budget, deficit, grant and fairness rules count the limit. A count
       past it fences the subchannel with ``ERR_PORT_STALL``. The exit is
       reserved by the fit check, and nothing is abandoned (fifth review Q5)
     - ``slice_cut_cmd``, ``slice_cut_dly``, ``stall_cmd_under``,
       ``stall_dly_under``, ``stall_cmd_over``, ``stall_dly_over``
   * - N9
     - The defaults are said to meet the fairness rule with a bound of 4.7%,
       at ``slice_min`` 128. The costliest work needs 198 (a write-leveling
       commit group at ``NumNibbles`` 10) or 294 (a code step at data
       timeout 256). At 198 and quantum 512 the bound is 5.27%, and at the
       default timeouts no accepted quantum meets the rule from
       ``slice_min`` 186 on.
     - medium
     - The release and handoff are no longer charged, and the defaults
       change: ``slice_min`` 294 (the costliest code step at the default
       data timeout), quantum unit 140 (quantum 560, the smallest the
       no-progress rule accepts) and release timeout 32. The fairness rule
       now counts every page's worst release and response window as
       uncharged time, and its bound at the defaults and eight equal pages
       is 4.57%. A memory controller that needs a release timeout of 77 or
       more leaves eight equal pages flagged.
     - figure computed from the rule's formula, not measured. Setting-rule
       unit test ``directed`` checks that the defaults enable the engine
       with no page flagged, passes. Fixed at the defaults

Fourth review
-------------

A fourth round worked cases through the rules written for the job wait and
fairness at the defaults, the slice end under port backpressure, the tracking
batch stop, the Vref commit group, the default host Vref, the fold's tie rule
and the read-gate fine stage. It read the specification only.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - P1
     - Slice limit 536, and the PHY holds ``cmd_ready_i`` low from the first
       epilogue entry. A slice cut at its limit drops the PRE and the MRW that
       leaves read training mode, and the request falls. The controller
       resumes traffic with a bank open and the DRAM in training mode, or
       with a sweep's scratch read DQ code live after a ``dly_ready_i`` stall
       in the restore, until the next window's cleanup. A PHY that stalls in
       every window cuts every cleanup, so the record stays dirty.
     - high
     - The cut at the limit was withdrawn before it landed. The port-stall
       limit (fifth review) now bounds a stalled slice at its limit plus the
       counted stall cycles, with the exit reserved by the fit check and
       run with the request held, so a stall never leaves scratch codes or
       training mode behind a window that ends in time
     - ``slice_cut_cmd``, ``slice_cut_dly`` and the ``stall_*`` tests check
       the released window's codes and mode
   * - P2
     - The no-progress rule counts ``slice_min`` as the costliest piece, but
       the fit check adds the write-back, the Vref restore, the epilogue and
       16 cycles. With the read Vref 2D example table at the defaults, a row's
       code step costs 20 + 8 + 256 + 18 = 302 cycles and its fit check
       302 + 20 + 20 + 67 + 16 = 425. A credited deficit of 544 to 560 with
       the acknowledge at 199 cycles leaves 345 to 361, so no step runs and
       the job's working slices come two rounds apart, up to 58,800 cycles.
     - high
     - Fixed. ``slice_min`` must cover the whole fit check of the costliest
       first piece of every programmed table (the table rule, checked by the
       block at the engine enable), and the register defaults meet the
       refused rules with every example table of the interface
       specification
     - ``wait_default_*`` at the defaults with each example table and late
       acknowledges, ``wait_worst``
   * - P3
     - A page with deficit 5 stands in, so its limit would be 5, and an
       acknowledge at 150 cycles would leave it at -149.
     - medium
     - Not a fault. Every grant, a stand-in's too, credits one quantum
       (capped) before the limit is taken, and a stand-in must be eligible,
       so its limit is at least ``mstr_ack_timeout + slice_min``. Scheduling
       now says so
     - the grant model of the sharing tests checks every limit, stand-ins
       included (``grant_upd_held``, ``batch_stop``)
   * - P4
     - Nothing requires ``release_allowance`` to cover the release timeout.
       At an allowance of 64 and a release timeout of 300 (accepted by the
       grant rule), a budget of 600 left gives a limit of 536, the release
       takes 299 cycles, and the occupancy of 835 exceeds the budget by 235.
     - medium
     - Fixed. The budget reserve is the larger of the release allowance and
       the release timeout, plus the overrun margin, and the budget proof
       runs with it
     - ``budget_release``, the scheduler unit test ``budget_release``,
       ``make formal`` (budget)
   * - P5
     - Release timeout 300 on page 0 and 32 on the others. Page 0 holds the
       engine and the DFI for 560 + 299 cycles of a 4,779-cycle round, 18%
       against its 12.5% target, while the rule is met because the release
       is not counted.
     - low
     - Fairness now states that the target counts request-high cycles, the
       engine's own cycles, and that a slow release holds more wall time
       than the share without being counted
     - none needed
   * - P6
     - The design and interface specifications gave two outcomes for a
       sequencer write held in the delay unit at a slice cut.
     - medium
     - Gone with the withdrawn cut. Both documents state only the
       acknowledge-fall rule again
     - none needed
   * - P7
     - A window lost inside a read Vref 2D commit group, the subchannel
       fenced and the job dropped, then firmware submits the job again. If
       the new job's context were set up at its first grant, the cleanup's
       roll-forward would add the new tracking base (45) to the fold center
       instead of the cut pass's base (40) and commit 5 steps off.
     - medium
     - Not a fault of the design. A grant that begins dirty runs the cleanup
       with the saved context of the cut pass, and the new job's context is
       set up at its next grant. The Dirty record section said otherwise and
       now says this
     - none yet. ``vref_group_rd`` cuts a group and recovers without
       resubmitting a job in between
   * - P8
     - Write Vref 2D, ``first_row`` 20, ``row_step`` 4, chosen row 3, so the
       Vref is 32. The window is lost after nibbles 0 to 5 and firmware
       rewrites ``first_row`` to 40 before the cleanup, which then sends MRW
       52 with every write DQ code centered for 32. A removed ``OP_VREF``
       dropped the group without an error.
     - medium
     - The group record keeps the ``OP_VREF`` fields it needs (first row, row
       step, ``mr_index``, codes per row, wait) from the group's start, and
       the roll-forward and its restore use them. The MRW address is still
       read from mode-register entry ``mr_index`` when it issues, so firmware
       must not change that entry while a subchannel is dirty (not enforced)
     - none yet for a table rewritten between the lost window and the
       cleanup. Fixed in the RTL, not shown by a test
   * - P9
     - ``HOST_VREF`` reset to 64 gives host Vref code 0 at ``CodeWidth`` 6,
       and a write of it during a restore could give nibbles of one rank
       different defaults.
     - low
     - ``HOST_VREF`` resets to ``2**(CodeWidth-1)``, and a restore reads it
       once, when its walk starts
     - ``regs_header`` (default and minimum builds) checks the reset value
       against the interface specification. Fixed
   * - P10
     - ``K`` 4, ``N`` 128, a tilted eye with row ``r`` passing codes
       ``40 + 4r`` to ``71 + 4r``. Nine stacks tie at side 16 and sum 36,
       rows 0 to 3 win on the smaller top row and train row 1 at code
       ``52 + 19/2 = 61``, while the eye's middle at row 1 is 59.5. An even
       stack's ``J`` is centered between two rows and its trained row is the
       lower one, so the code is off by half the tilt per row. It does not
       need a tie: with rows of 32 codes tilted by 5 codes a row, stacks of
       four rows win alone at side 16 and train 2.5 steps off.
     - medium
     - An even stack takes its code from ``J(n, a, b-1)``, whose rows are
       centered on the trained row, as long as that interval is not empty
       and its code lies in ``J(n, a, b)``. The walk cuts this second
       interval next to ``J`` from the whole circle, one more interval per
       nibble and one more cut per step in the same stage, and the center
       stage picks between two codes. The side, the sum and the trained row
       are unchanged. Preferring odd stacks on equal sums needs only a
       parity bit, but it leaves the even stack that wins alone off by half
       the tilt, so it was not taken
     - eye unit test ``fold_directed``: the tilted eyes at 4 and 5 codes a
       row, per nibble and shared, train at row 1 and codes 59 and 60, and
       the diamond, the equal rows and the worked example keep their rows
       and codes. The random ``fold`` tests use the new rule. Top-level
       ``vref_tilt_rd`` and ``vref_tilt_wr`` (default and minimum builds)
       check the tilted eye against the testbench's fold model
   * - P11
     - ``N`` 128, ``H`` 3, a gate edge at ``E`` = 1,089. Coarse step 8
       samples 1,088, one code short of the edge, and passes on noise
       (samples 1, 0, 1), so ``c1`` is 8 instead of 9. The fine stage
       covers 960 to 1,090, and the edge needs steps 129 to 131, but only
       ``N + H`` = 131 steps run (0 to 130). Fine step 128 fails on its own
       samples (0, 0, 1), so the nibble has no edge and a healthy subchannel
       is fenced as a dead lane.
     - medium
     - The fine stage runs ``N + 2*H - 1`` steps, so an edge up to ``H - 1``
       codes past the sample point of ``c1`` is still found with its ``H``
       passing steps. This needs no new state. The per-step fit cost is
       unchanged, and the extra steps run only while a nibble has no edge,
       so they cost time only on a noisy or dead nibble. A retry of the fine
       stage from ``c1 + 1`` would cover an edge further out, but needs a
       per-nibble retry flag and up to ``N + H`` more steps. An edge more
       than ``H - 1`` codes past a coarse sample point that passed on noise
       is still a dead lane, because the search tolerates only glitches
       shorter than ``H``.
     - top-level ``gate_late_pass`` (a coarse sample point one code short
       of the edge passing on noise, at ``E`` = 1,089 and at random coarse
       steps on every rank), default and minimum builds. It fails on the
       previous RTL with the subchannel fenced as a dead lane, and passes
       with the fix, as do ``gate_offsets``, ``gate_off_cycle``,
       ``pair_split``, ``reset_pair_split``, ``train_accuracy`` and
       ``wr_level``

Fifth review
------------

A fifth round worked cases through the rule changes for the port-stall
limit, the one cost of the fit check and the setting rules, the budget
reserve at every accepted release and the data timeout, before they were
built. It read the requirements and the specifications only, and assumed
DDR5 waits of its own for the step tables.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - Q1
     - With the pass start, the prologue and the whole exit in ``slice_min``,
       a per-bit read centering table at ten nibbles needs about 336 cycles
       and a write Vref 2D table about 418. The fairness rule's swing
       ``slice_min + 32 + L`` enters the eight-page bound about 21 times, so
       at a 200-cycle acknowledge timeout no ``slice_min`` above 328 (at
       ``L`` 16) keeps the bound within 5%.
     - high
     - The fairness rule was derived again (Fairness). It counts each page's
       own swing once and the others' swings weighted by its share, and the
       charged cycles of a window from below, so at the defaults
       (``SLICE_MIN`` 444, ``QUANTUM`` 135) its bound is 4.45% with every
       example table and no page shows ``fairness_unmet``
     - scheduler unit ``sched_fair_adversary`` (1,330.9 cycles against the
       bound of 1,333.5 at the defaults), setting-rule bench ``fairness``,
       top-level ``share_default_wr_vref`` and ``share_default_mix`` (every
       register at reset, worst share error 1.44% and 1.62%), pass
   * - Q2
     - The first draft added the pass start, the prologue and the exit
       around the cleanup piece too, which already holds them, so it asked
       385 cycles of a read centering table whose real need is 336.
     - medium
     - ``work_max`` takes the cleanup piece plus the margin on its own
     - ``table_rule``, the setting-rule unit bench (``cost``)
   * - Q3
     - A slice that resumes a Vref row first writes the row's Vref again and
       waits. The draft left that row start out, so with ``slice_min`` at
       the draft's figure of 711 a write Vref 2D slice acknowledged at 199
       cycles had 712 left against a need of 717 and ran no step.
     - medium
     - the row start and one code step of the row sweep are a first-piece
       term of every Vref kind
     - ``wait_default_wr_vref``, ``wait_default_rd_vref``, ``wait_worst``
   * - Q4
     - A PHY that takes one delay write every two cycles meets every cost,
       but counting every cycle with a write waiting and ready low gives 40
       counted cycles in each per-bit code step and in each 40-write
       tracking batch, so such a PHY would be fenced in every window.
     - high
     - only delay beyond the costed rate counts: a source earns one token a
       cycle up to two, a transfer spends two, and a cycle counts when the
       source has a write waiting, two tokens and no transfer
     - ``dly_half_rate``
   * - Q5
     - Abandoning a piece at a reserve point before the limit: a 3-cycle
       stall on the commit MRW of a write Vref 2D group puts the group past
       the reserve point after the DRAM Vref and six nibbles' write DQ have
       been committed. Live traffic then runs on the new Vref with four
       nibbles of old codes, with no fence.
     - high
     - nothing is abandoned. The fit check reserves the exit, a stalled
       piece runs to its end, and the request falls by
       ``rise + limit - 1 + s`` with ``s`` at most ``L``
     - ``stall_cmd_under``, ``stall_dly_under``; the assertion ``release_by_limit_a`` in every test
   * - Q6
     - Page 5's tracking write stalls 17 cycles at ``L`` 16 while page 2's
       restore writes wait behind it. Both counts pass ``L``.
     - medium
     - first stated as a limit: a PHY that stalls the shared port past
       ``L`` fenced every subchannel whose work waited through the stall.
       Since each stream has its own port slot and a stall counts only for
       the window whose own write was refused, only page 5 is fenced (C-S6)
     - ``grant_upd_held``, ``stall_dly_over``, ``stall_held_tracking``
   * - Q7
     - At a port-stall fence the command on offer stays valid while the
       acknowledge may stay high for the release timeout, and can transfer
       after the request fell.
     - medium
     - the offered command or write falls in the fence cycle without a
       transfer, and its source is told it was dropped
     - ``slice_cut_cmd``, ``slice_cut_dly``, ``stall_*_over`` (nothing of the fenced subchannel transfers after the fence)
   * - Q8
     - ``PORT_STALL`` raised from 16 to 200 during a slice with limit 4,064
       lets a legal 150-cycle stall run into the ownership watchdog, and a
       release timeout raised from 32 to 300 during a budget-limited slice
       overruns the budget by 203 cycles.
     - medium
     - the settings a window's bounds rest on are latched at its grant
     - ``stall_cmd_latched`` (the port-stall limit only; the release and data timeouts are latched the same way but not tested)
   * - Q9
     - A step-table write's walk of about 46 cycles does not fit the few
       idle cycles between slices, and a table written between slices
       changes an exit cost that a running slice has already reserved.
     - medium
     - step-table writes are refused while the engine is enabled, and the
       table rule is checked at the enable write
     - ``table_rule``
   * - Q10
     - ``BUDGET`` 1,000 with a release timeout of 300 and ``slice_min`` 483
       is below the eligibility threshold of 1,015, so the page is never
       granted with its budget untouched.
     - medium
     - budget rule, refused: ``BUDGET >= b + mstr_ack_timeout + slice_min``
     - ``table_rule``, the setting-rule unit bench
   * - Q11
     - The candidate's update window waits behind the owner's stalled write
       (up to ``L``) and then stalls itself (up to ``L``), 16 cycles past the
       stated close bound.
     - low
     - the bound added ``2*L``. Since each stream has its own port slot, the
       candidate never waits behind another stream's stalled write, and the
       close bound of Grant bound and job wait counts its own stalls and the
       readback cycles (89 cycles at the defaults)
     - ``grant_upd_held`` (the candidate fenced within the limit), ``batch_stop``; the close bound itself is stated, not measured
   * - Q12
     - An exit MRR issued after an abandoned code step's RD can take that
       read's burst as its oscillator count.
     - low
     - gone with Q5, because no step is abandoned
     - none needed
   * - Q13
     - Text left stale by the change: ``ERROR_INFO`` cause bits 1 to 10, the
       deficit floor of -16, and slice-cut tests with 3,000-cycle stalls
       against a limit of at most 1,023.
     - low
     - text corrected, tests rewritten with stalls at and past ``L``
     - ``slice_cut_cmd``, ``slice_cut_dly``

Sixth review
------------

A sixth round worked cases through three drafted changes: a slice that goes
on with the next job, the fairness rule derived again, and a port slot per
stream at the delay port with stalls counted per window. It read the
requirements, the specifications and the drafts only. The job hand-off and
the delay-port slots were built after it. The fairness rule was built
alongside it, and its two findings below were checked against the built rule.
V6 and V7 were found later by the stall tests.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - V1
     - The draft tried the next job only when its ranks were among those the
       slice's request announced. A page whose write-drift jobs alternate
       ranks 0 and 1 ended every slice after one job of about 235 cycles,
       its deficit sat at about 797 between visits, and it got 5.9% of the
       engine against 12.5% with ``fairness_unmet`` clear.
     - high
     - Every PHY-master request announces every rank of the build, and the
       next job is tried with no rank condition. A cleanup slice still ends
       with its cleanup, and such visits are outside the fairness target
       (Dirty record and cleanup).
     - every top-level training test checks the announced ranks
       (``run_rd_job``), pass. No test yet runs short jobs of alternating
       ranks (known issues)
   * - V2
     - The drafted rule left out ``q_s + e_s <= slice_max'_s`` and measured
       shares against clamped quanta. Page 0 at weight 5 with ``SLICE_MAX``
       556 met every refused rule, no page was flagged, and page 0 got about
       12.8% against its target of 15.2%.
     - medium
     - The condition is part of the rule, and while any enabled page misses
       it every enabled page is flagged
     - setting-rule bench ``fairness`` (a clamped quantum flagging every
       page, and one page alone), pass
   * - V3
     - The new rule needs six products a page, but the specifications still
       gave the flag latency of the old walk, ``10*NumSubch + 4`` cycles.
     - low
     - The flag follows a write within ``14*NumSubch + 7`` cycles (119 at
       the default build), stated in Fairness and in the interface
       specification
     - setting-rule bench ``fairness`` measures 119 cycles, pass
   * - V4
     - With both streams waiting and firmware polling shadow readback, the
       APB reserve cycle of the shared read stage delayed both streams
       without a counted stall. A 40-write code step ended 6 cycles past its
       cost with a count of 0.
     - medium
     - The reserve never takes a sequencer turn that follows a cycle without
       one. A readback is granted at the latest in the 17th cycle of its
       request, and tracking loses at most two cycles per readback, which
       the batch bounds count
     - ``window_unit`` proves the readback grant and both stage A shares
       (``seq_share_a``, ``trk_share_a``), top-level
       ``stall_under_readback`` seeds 1 to 3, pass
   * - V5
     - After a failed try the draft said the tried job starts at the next
       grant, but a job of an earlier class submitted during the try becomes
       the head first.
     - low
     - The next grant carries the head of the queues in class order at the
       slice end, stated in the specification with a row in the accesses
       that meet
     - the transaction-level grant model returns a job whose start fails to
       its queue. No test submits an earlier class during a try (known
       issues)
   * - V6
     - The PHY-update type was sized to a batch's last write, but the
       controller holds traffic until the request falls. A one-write window
       was open 11 cycles against a bound of 9.
     - medium
     - The request falls within 4 cycles of every batch's last write, and
       the type must cover the acknowledge rise to the request fall, 985
       cycles at the default build and 1,735 at the maximum at ``L`` 16
     - the window watch of the stall tests, pass
   * - V7
     - ``shadow_wait_bound_a`` and ``trk_alternation_a`` still held the
       readback and the tracking turn to the rule from before the port slots,
       and fired in ``stall_under_readback`` although the design met the
       stated bounds.
     - low
     - both assertions follow the specification, and ``trk_share_a`` was
       added
     - ``stall_under_readback`` seeds 1 to 3, ``window_unit``, pass

Seventh review
--------------

A seventh round worked cases through four changes to tracking under
retraining: the interval no longer restarts at a dirty record that is set and
cleared inside one PHY-master window, an overdue subchannel's update request
is let through while it is the next candidate (Overdue tracking updates in
the design specification), the interval restarts only when read DQS changes
(Tracking), and a lone tracking page rests after its own slice (Rest of a
lone tracking page). The cases were worked through the rules when they were
written, and no round independent of the change has read them yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - W1
     - Two pages at the register defaults, both retraining without a break.
       Each page is the owner or the announced candidate in nearly every
       cycle, so the candidate hold keeps its update request down, and every
       slice end restarted its interval. No update request rose in 240,000
       cycles and read DQS ended 12 steps from the true phase. With one page
       the page is always the candidate. With eight pages a page's interval
       restarted at each slice end and mostly expired while it was the
       candidate, and read DQS ended 8 steps off.
     - high
     - The interval restarts only at a dirty record seen outside a
       PHY-master window. An overdue candidate's hold is lifted early in
       another owner's slice, while the window can still close by that
       slice's limit, or while no other subchannel is eligible
     - top-level ``track_retrain_ramp`` passes at eight pages (2 steps,
       every page with update windows). Two pages get update windows on both
       pages and reach 3 steps once at seed 1 (W7). Tracking unit test
       ``dirty_in_window`` passes, and fails on the previous RTL
   * - W2
     - One page retraining without a break, so only about 5 cycles between
       slices of 540 take live reads (2,108 counting cycles in 240,000 at the
       minimum build). An interval of 4,096 counting cycles then spans some
       450,000 cycles, and no loop at the register defaults can follow a ramp
       of one step in 20,000 cycles.
     - high
     - While no other page has work, the scheduler holds a tracking page's
       next grant after its own slice until the engine has been free for as
       long as that slice's request was high. The page trains at about half
       duty, and its wait grows by at most its own visit
     - ``track_retrain_ramp`` at the minimum build passes at seeds 1 and 2
       (1 step, 29 read DQ retrains in 240,000 cycles)
   * - W3
     - One page retraining without a break while the controller refuses
       every update window. After each slice the lone page's lifted request
       waits out ``upd_ack_timeout`` and the response window before the next
       grant, 208 of every 748 cycles at the defaults.
     - low
     - One lifted request per turn, so the loss is bounded and stated. The
       job wait stays far inside 40,000 cycles
     - none yet
   * - W4
     - Eight pages, every update window granted in one cycle, the candidate
       overdue and lifted. Its window waits behind the batches granted with
       it and is still waiting when the lift ends.
     - not a fault
     - The window closes at the end of the lift with nothing written, as at
       an announcement, and the moves go out once the page is no longer the
       candidate
     - none yet
   * - W5
     - An overdue candidate's lifted window is fenced by an acknowledge that
       falls. The page's flag of a spent lifted request stayed set through
       the recovery until its next grant, so its first turn after recovery
       had no lift.
     - low
     - The flag clears while the page is fenced
     - none yet
   * - W6
     - An owner's slice ends well before its limit while an overdue
       candidate's lifted window drains. The engine waits up to ``c_s`` for
       that window after the owner's release, time that the fairness rule
       does not count.
     - low
     - The wait stays inside the owner's visit of the grant bound. The
       fairness rule states that it assumes no such wait, and at eight pages
       at the defaults no page becomes overdue while update windows are
       granted
     - stated, not measured
   * - W7
     - Two pages at the register defaults retraining without a break. Each
       page counts only during the other's slices, so an interval spans
       about 8,200 cycles, and with one step per update and a dead band of
       one step read DQS reached 3 steps from the true center once in
       240,000 cycles at seed 1.
     - medium
     - The restarts at the read DQ commits and job ends of the retrains
       dropped up to an interval of counts each. The interval now restarts
       only at read DQS commits and read DQS landings, because the detector
       sees no other code, so no count taken on an old read DQS code drives a
       move and no other count is dropped
     - ``track_retrain_ramp`` at two pages passes at seeds 1 and 2 (2 steps).
       Tracking unit test ``hold_windows`` checks that a read DQ commit keeps
       the counts
   * - W8
     - Read Vref 2D under the drift ramp with tracking now moving read DQS
       between the job's slices. At seed 4 the commit of one nibble misses
       the one-step check by one step. The design before this change misses
       it the same way on another nibble at seed 4, so the check sits at the
       edge of its margin on both designs.
     - low
     - none
     - ``r1_vref_drift`` seeds 1 to 3 pass, seed 4 fails (not in the
       regression)
   * - W9
     - Two pages. Right after the owner's slice its registered eligibility
       is low for a few cycles while its next job and deficit settle, so the
       overdue candidate counted as alone and its hold was lifted at the
       handoff. By reasoning, its request could then rise as the engine
       became free, and the owner would be granted again as a stand-in in
       the candidate's turn. At one page the lifted request and the grant
       could also rise in the same cycle, which withdraws the request.
     - medium
     - The second case of the lift needs the engine idle after its handoff
       settling, and the idle engine holds a lone overdue candidate's grant
       until its lifted request has risen and fallen
     - scheduler unit test ``overdue_lift`` at eight and two subchannels
       (the hold against the lift rule in every cycle of the candidate),
       which found the early lift at two subchannels
   * - W10
     - A lone tracking page rests while every other page with a job is short
       of deficit. Such pages are credited only at the next grant, so a rest
       that counted only eligible pages as wanting the engine would have
       held them all for a slice. Also, a page that becomes eligible during
       the rest is the candidate only a cycle later, and the resting page
       was granted ahead of it in that cycle.
     - medium
     - A page short of deficit ends the rest as an eligible one does, and the
       rest ends a cycle after another page wants the engine
     - scheduler unit test ``short_weighted`` at two subchannels, which found
       the grant ahead of the eligible page (the scheduler benches draw each
       page's ``track_enable`` at random)
   * - W11
     - Write-drift jobs on every page, the victim's detector always late.
       The write trace shows both ranks of one nibble at the same code, then
       a window writing rank 0 alone, and every later move on both ranks.
       That fits a move computed while read DQS was committed on rank 0
       only, which the rank rule of Tracking writes to rank 0 alone. The
       test's check takes every window's move to reach all ranks. Before
       this change a commit of any field restarted the interval, which
       likely kept it from expiring between the two rank commits.
     - not a fault
     - The design follows the rank rule of Tracking, so the test's check was
       wrong. A nibble's first move after the victim's bring-up job may
       reach only the ranks committed when it was computed, and the check
       leaves it out
     - top-level ``batch_stop``, passes

Faults seen at the ports
------------------------

The cases below were seen at the top-level ports of the built design, with
input that the interface and design specifications allow, at the default
build and, where a row says so, at the minimum build. Each was mended at its
cause, and the mend changed the specification where the row says.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - F1
     - One page, ``QUANTUM`` 1,016, read and write centering, ``dly_ready_i``
       high in every other cycle. The first write of each burst of scratch
       writes found the port not ready and counted a stall cycle, although
       it transferred within the two cycles that the costs pay for. The
       counts of a slice's code steps passed ``PORT_STALL`` and the page was
       fenced with ``ERR_PORT_STALL``. Both builds.
     - high
     - A write counts in every cycle it waits, except its first cycle on
       offer when the other source was not on offer the cycle before, and
       the cycle after a transfer of its own source (Port stalls). The
       testbench's stall models count by the same rule
     - ``stall_costed_rate`` (both builds) and ``stall_refused_in_turn``,
       pass
   * - F2
     - Read centering jobs back to back with tracking on and read DQS
       drifting. Every slice set and cleared the dirty record, which
       restarted the tracking interval, and the next candidate's update
       requests were held off, so with one or two pages no update request
       rose in 240,000 cycles and read DQS ended 11 to 12 steps off.
     - high
     - The interval restarts only at read DQS commits and landings, an
       overdue candidate's update request is let through, and a lone
       tracking page rests after its own slice (Seventh review, W1 to W11)
     - ``track_retrain_ramp`` at one, two and eight pages, seeds 1 and 2,
       pass
   * - F3
     - Short jobs kept queued on one page with a quantum of 135 to 254. A
       read centering pass started with 78 cycles left marked its swept field
       dirty at decode, its first code step did not fit, and the slice end
       wrote back all 40 read DQ codes and released 20 cycles past its limit.
       Both builds.
     - high
     - The swept field is marked dirty at the sweep's first code step, which
       a fit check has paid for, and the pass-start check also pays for the
       cycles up to that step (Slices and the sequencer)
     - ``pass_start_limit`` and ``pass_start_limit_longest`` (both builds),
       pass
   * - F4
     - ``MSTR_TIMEOUT`` acknowledge timeout 2 and a controller that never
       acknowledges, with a read centering job submitted. The fence was
       raised as specified, and two cycles later ``shadow_in_slice_a`` fired,
       because the pass start's shadow reads went on after the lost window.
       Both builds.
     - medium
     - The lost-window flush also ends the shadow reads of a pass start
       (Dirty record and cleanup)
     - ``ack_lost_in_pass_start`` (both builds), pass
   * - F5
     - ``DATA_TIMEOUT`` 0 and read data one cycle after each command. Read
       centering completed, and the next write-drift job was fenced with
       ``ERR_DATA_TIMEOUT`` at its first MRR. Both builds.
     - medium
     - A data timeout of 0 acts as 1 for MRR data as for read data (Compare
       datapath)
     - ``mrr_timeout_zero`` (both builds), pass
   * - F6
     - Read centering of a rank with nothing committed, one bit failing at
       every code. The write-back after the commit group wrote code 0 to the
       failing bit, and its readback slot read as committed, because the
       shadow kept one committed flag per field and nibble. Write centering
       did the same for a write DQ bit.
     - high
     - One committed flag per readback slot, so read DQ and write DQ are
       flagged per bit, and every restore writes only bits whose own flag is
       set (Delay port and shadow)
     - ``empty_bit_fresh_rd`` and ``empty_bit_fresh_wr`` (both builds), pass
   * - F7
     - ``rst_ni`` asserted between two clock edges. The flops driving the
       PHY-master and PHY-update requests, the command and delay valids and
       ``pready_o`` cleared at once, so the outputs changed inside the setup
       and hold window of the memory controller's and the PHY's flops, which
       are not reset. The constraints false-pathed ``rst_ni`` everywhere.
     - high
     - The synchronizer samples ``rst_ni`` with no clear of its own, so the
       block enters reset just after a clock edge, and the false path is
       limited to the synchronizer's first stage (Reset). Layout checks time
       the paths through the clears to the outputs
     - ``reset_between_edges`` (both builds), pass. Layout of every unit
       (README)
   * - F8
     - Three pages tracking with read DQS committed on both ranks, page 0 at
       ``kp`` 245, ``ki`` 11, dead band 1, step limit 4 and an interval of
       256, detector counts that move nibbles 0 and 8 at every expiry, and
       each PHY-update request acknowledged one to six cycles after it rose.
       The request rose with nibble 0's move while the rest of the expiry
       still streamed through the PI datapath, and nibble 8's result arrived
       after the batch had passed rank 0. Its move was written on rank 1 in
       that window and on rank 0 only in the next, so the ranks stood a move
       apart while traffic ran between the windows.
     - medium
     - A batch takes only the read DQS moves that were pending when it
       started, and a move that becomes pending during its subchannel's batch
       waits for the next window. A new PHY-update request waits while an
       expiry of its subchannel is on its way through the datapath, so the
       moves of one expiry share a window (Tracking, Handshakes and fencing)
     - ``track_rank_order`` (default build seeds 1 and 2, maximum build
       seed 1), unit tests ``batch_late_move`` and ``request_after_stream``,
       the rank-order proof of the tracking unit and the assertion
       ``first_write_lowest_rank_a``, pass
   * - F9
     - Two pages enabled with tracking off, the example write-leveling and
       write-drift tables and the example mode-register table. Page 3 ran
       write leveling on rank 0, and page 7 had a write-drift job queued.
       The controller dropped page 3's PHY-master acknowledge, with the
       request still high, in the cycle after the first write burst of a
       code step. Page 3 was fenced as specified and page 7's job started,
       but page 3's step was still open in the compare, because its data
       timeout waits for the step's last burst command. Page 7's MRR met it
       and ``mrr_owner_a`` fired. Long random runs that dropped
       acknowledges beside write-drift jobs failed the same way in two of
       twenty seeds.
     - medium
     - The sequencer clears the compare in the cycle the owner's window is
       lost and while no slice runs. The clear ends the step, the MRR
       capture and the compare pipeline at once and wins over a step or
       MRR start in the same cycle (Compare datapath)
     - ``mstr_drop_mid_step`` (default build seeds 1 and 2, maximum build
       seed 1), ``mstr_drop_random``, unit test ``clear``, the assertions
       ``owner_change_idle_a`` and ``clear_ends_a``, and the compare
       properties of the owner proof, pass

Eighth review
-------------

An eighth round worked cases through the mend of F8, reading the tracking,
PI, write-drift, handshake and delay units, and ran a scratch bench of those
units with random refusals, stops, disables, commits of one rank, port
backpressure, port-stall fences and lost windows with writes in the delay
port, at one, two and eight subchannels and two and four ranks (more than 50
runs of 200,000 to 400,000 cycles). It found no remaining way for the ranks
of a move to land out of order, and the two cases below. The scratch bench is
not part of the project. The top-level scheduler and sequencer were not in it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - X1
     - A first form of the mend kept tracking's request for a window up once
       raised, while ``coc_dfi`` held it back for the next candidate. When the
       hold ended during the stream of the next expiry the request rose, its
       window wrote only the moves already pending, and the rest of that
       expiry took a second window.
     - low
     - ``coc_dfi`` takes a deferral flag from tracking that blocks only the
       rise of the request, in every state from which it can rise, and
       tracking's request is again the level of its pending moves
       (Tracking, Handshakes and fencing)
     - ``request_after_stream`` (unit), ``track_rank_order``, pass
   * - X2
     - A read DQS landing while an expiry's sums stream through the datapath
       restarts the interval and ends the stream for the whole subchannel,
       so the nibbles not yet streamed lose that expiry's sums although
       their codes did not change. Nibble 0's move held through a PHY-master
       window landed in the stream of the next expiry, and nibble 8, with
       256 cycles of late counts, got no move from it. This was so before
       the mend.
     - low
     - None in this landing. The specification states it (Tracking), and
       the README lists it. It needs a window requested before the expiry
       to open during the stream, which the deferral makes rarer
     - none in the project, seen in the scratch bench

Ninth review
------------

A ninth round worked cases through the mend of F9, reading the compare,
the sequencer with its slice, sweep, command and Vref parts, and the eye
unit, for every way a slice can end or lose its window while the compare
holds a step or an MRR capture, and for the meetings of the clear with a
step start, an MRR start and the last burst. It ran a scratch bench of the
whole block in which one page's acknowledge was dropped at random points of
its windows beside another page's write-drift jobs (four seeds of 40 drops
each), and the existing top-level tests of lost windows, fences and stalls.
It found no remaining way for a cut step or MRR to reach another owner, and
the cases below. The scratch bench is not part of the project.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - Y1
     - A first form of the mend gated the compare's burst count and MRR
       capture with the clear, which follows the PHY-master acknowledge
       inputs through the sequencer's lost-window logic. That put the
       acknowledge pins on the load enable of the 640-bit capture register.
     - low
     - The clear stops only the valid flags of the compare pipeline and its
       timeout flag, which has the same effect at its outputs (Compare
       datapath)
     - unit test ``clear`` with clears of one cycle, ``make synth`` and
       ``make pnr`` of the compare and sequencer units, pass
   * - Y2
     - The sequencer's assertion ``cmp_in_slice_a`` allowed a compare start
       in the abandon state, which cannot happen, because the lost window
       sends the sweep to idle in the same cycle.
     - low
     - The assertion allows a start only while the slice is busy
     - every top-level test, pass
   * - Y3
     - After an MRR data timeout the compare's MRR capture stays armed until
       the slice ends. A late burst of that MRR that comes in the cycle
       before the next MRR of the same slice transfers reaches the
       sequencer after that MRR has started its wait, and is taken as its
       data. The data timeout fences the subchannel, and the next MRR of the
       slice is one of the epilogue. This was so before the mend, and the
       specification's rule that an MRR result is the first burst after the
       MRR does not allow it.
     - low
     - None in this landing. The README lists it. It needs MRR data later
       than the data timeout
     - none, found by reasoning
