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
     - drives APB, the DFI acknowledges, read capture and samples, with random command and delay backpressure that meets the port-stall limit (it counts every held-back cycle against each subchannel with a request up and holds both readies high once a window reaches ``PORT_STALL``), forced stalls for the stall tests, and holds of ``dly_ready_i`` for the writes of one subchannel or for every write, judged on the write on offer in each cycle, with a record of every write the PHY takes
   * - plant model
     - ``dv/tb``
     - PHY delay codes from the delay port, DRAM mode registers from MRW, per-bit read and write eyes, leveling feedback, gate samples, eyes that narrow away from the best Vref, dead bits and nibbles, read latency, MRR data
   * - controller model
     - ``dv/tb``
     - acknowledges PHY-master and PHY-update requests with programmable latency
   * - transaction-level model
     - ``dv/tb``
     - recomputes each code step's pass vector from the returned data, feedback and gate samples and predicts every committed center, leveling edge, gate pair, 2D Vref and the fault record of a failed sweep, and counts the port stalls of every window at the pins to predict each port-stall fence. Its grant part predicts each grant, slice limit and deficit, and after a job end inside a slice whether the head job of the queues starts in the same slice, from the cycles left against the pass start and the first prologue with its exit
   * - top-port assertions
     - ``dv/tb``
     - ownership, window and stability rules of the interface specification (a command valid that falls without a transfer outside an acknowledge fall must be followed by a fence of its subchannel, and a refused delay write must be on offer again within two cycles, giving way in between only to a write of another subchannel, unless its acknowledge falls or its subchannel is fenced), in every top-level test
   * - eye unit testbench
     - ``dv/unit``
     - an independent implementation of the circular eye rule against random and directed pass patterns, and of the two-dimensional fold against random and directed Vref regions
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
   * - ``queue_full``
     - with the engine off, a submit to each full queue dropped and flagged in ``ERROR`` and ``IRQ_STATUS``, then periodic misses every 29 cycles against write-one-to-clear accesses to ``ERROR`` and ``IRQ_STATUS``, modelled cycle by cycle so that every clear that meets a miss must leave the bit and ``irq_o`` set, and ``MISSED_COUNT`` exact at every read, then one miss a cycle up to saturation at 65,535 and held there
     - in regression, also at the minimum build
   * - ``error_info_both``
     - a data timeout reported by the sequencer at the end of its slice and a PHY-update acknowledge with no request reported by the handshake unit, the acknowledge swept across the sequencer's report with both timed on ``irq_o`` from the exit MRW: the first record wins, the sequencer's when both arrive in one cycle, and that case must be reached. With a PHY-master acknowledge drop swept instead, the two reports never met: a drop early enough to meet the report lost the window before the sequencer's report, so only the handshake's came
     - in regression, also at the minimum build
   * - ``cmd_withdrawn``
     - a command held by a stalled command port while the acknowledge falls: held until the fall, withdrawn in that cycle, no command of the subchannel until recovery, the fence and its record, then a fresh job after the cleanup against the model
     - in regression, also at the minimum build
   * - ``track_upd_drop``
     - a PHY-update acknowledge falling inside its window while tracking moves read DQS with an interval programmed below the minimum: the fence within its bound and its record, no request or tracking write while fenced, the other pages untouched, tracking moving again after recovery and the loop, at the minimum interval, against the NumPy model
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
     - the same with ``SLICE_MIN`` at the cost of the read-centering table at a data timeout of 24 and the other registers at their defaults, the weights and quantum unit found by search at the edge of the rules: the longest round at equal weights, the longest at the smallest weights of the form w + 2, w, w + 1, w that fit (4,2,3,2,4,2,3,2 under the present rule), and the widest spread of one heavy page over seven light ones. A second job is always queued, and each subchannel's worst relative error is reported
     - in regression
   * - ``share_short_equal``, ``share_short_weighted``, ``share_short_spread``
     - write-drift jobs, each shorter than a quantum, on the even pages and read centering of rank 0 on the odd ones, with every page's initial queue topped up to two jobs so that the next job is always queued. The registers keep their defaults with equal weights, then with page 0 at the heaviest weight the fairness rule accepts beside weights 5 and 4, then at the widest spread of page 0 over seven light pages and the quantum unit that the rules accept (found as in ``share_spread``, with only the two example tables programmed and ``SLICE_MIN`` at their cost). Each share must lie within 5% of its target share, relative to that share, over every sliding 262,144-cycle window of PHY-master request-high cycles. The worst error is printed beside the fairness rule's bound, which the testbench computes from its own model of the rule, and every grant and every job end inside a slice is checked against the model
     - in regression
   * - ``share_default_wr_vref``, ``share_default_mix``
     - every register at its reset value apart from the page enables and interrupt enables, the example tables, every acknowledge and release one cycle before its timeout, and write Vref 2D jobs on every page or kind ``s`` modulo 7 on page ``s``, the next job always queued. A write Vref 2D job outlasts the run, so the first test has no job end in its windows, while the second has several hundred. ``STATUS.fairness_unmet`` of every page must equal the testbench's model of the fairness rule, and each share must lie within 5% as above, with the rule's bound printed beside the measured figure
     - in regression
   * - ``wait_worst``
     - every active job's wait for the engine at the worst settings the rules accept (both PHY-master timeouts 2,000, the longest slice maximum the grant rule accepts), with the example step tables, read Vref 2D jobs on even pages and write-drift jobs on odd ones, every acknowledge and release one cycle before its timeout: the wait for a grant and for a working slice (one that sends a read, a write or a mode-register read, or ends its job) within 40,000 cycles, every grant against the model
     - in regression
   * - ``wait_default_wl``, ``wait_default_gate``, ``wait_default_rd``, ``wait_default_wr``, ``wait_default_rd_vref``, ``wait_default_wr_vref``, ``wait_default_drift``
     - the same at the register defaults, with jobs of one kind on even pages, for each kind: the defaults inside the rules with every example table, the engine enable accepted, every wait for a working slice within 40,000 cycles
     - in regression
   * - ``table_rule``
     - a step-table write while the engine is enabled refused with the entry kept, the engine enable refused with a table whose costliest piece outgrows ``SLICE_MIN`` and accepted with the example tables, and while enabled a ``DATA_TIMEOUT``, ``SLICE_MIN``, ``BUDGET`` and ``PORT_STALL`` write refused or accepted as the rules say
     - in regression
   * - ``budget_release``
     - eight pages at a release allowance of 64 and a release timeout of 300, every release one cycle before it, slices limited by a budget of the reserve, acknowledge timeout, ``SLICE_MIN`` and 200 cycles: occupancy per budget window within the budget on every page, every grant against the model
     - in regression
   * - ``dly_half_rate``
     - the delay port ready every other cycle through read and write centering jobs on every page: no port-stall fence
     - in regression
   * - ``rd_center_stall``
     - a read centering with ``PORT_STALL`` 200 and ``DATA_TIMEOUT`` 64, the command port held low for 104 cycles from a read once a slice: no data timeout, no fence, every center against the model
     - in regression
   * - ``grant_upd_held``
     - the candidate's PHY-update window held by delay-port backpressure: the candidate fenced with ``ERR_PORT_STALL`` within ``PORT_STALL`` and four cycles, the others granted within the grant bound while the port stays held, the candidate granted within the grant bound after its recovery
     - in regression
   * - ``slice_cut_cmd``, ``slice_cut_dly``
     - in a slice limited by its budget, the PHY holds ``cmd_ready_i`` low from the epilogue (or ``dly_ready_i`` low 200 cycles into the slice) for 3,000 cycles: the fence with ``ERR_PORT_STALL`` (error bit, ``ERROR_INFO`` cause, fence interrupt, ``FENCE_COUNT``) within four cycles of the count passing ``PORT_STALL``, nothing of the subchannel transferred after it, the other subchannels unfenced and granted as the model says, the budget per window kept, and after recovery a cleanup that leaves the committed codes in the PHY and the DRAM out of training mode
     - in regression
   * - ``stall_cmd_under``, ``stall_dly_under``, ``stall_cmd_over``, ``stall_dly_over``
     - the same with exactly ``PORT_STALL`` counted stall cycles (no fence, the request down by the limit plus the stall cycles, no scratch code or training mode left, no dirty record) and with one more (fenced as above). Delay-port stall cycles are counted past the costed rate of one write every two cycles
     - in regression
   * - ``stall_cmd_latched``
     - ``PORT_STALL`` lowered to 4 inside a slice, then a command stall of the old limit in that slice: no fence, because the slice keeps the limit latched at its grant
     - in regression
   * - ``batch_stop``
     - a candidate's PHY-update window open at the grant of the turn before its own: the window closes, no stand-in after a visit longer than twice the batch-stop bound and release, every read DQS move of a window on every rank of its nibble, the candidate's wait within the grant bound
     - in regression. The victim's windows follow its own slice at a fixed period, so its tracking interval is redrawn between 256 and 320 every 4,096 cycles to sweep their phase against the grant
   * - ``stall_held_tracking``
     - a tracking write of page 3 held past ``PORT_STALL`` (120) while page 0 owns the engine with a sequencer write due and a batch of page 5 or 6 is granted behind page 3's: page 3 alone fenced with ``ERR_PORT_STALL`` and a handshake record, the owner's slice released by its limit plus its own stall cycles, every batch granted in the hold landing whole on every rank with the model's moves, and pages 0, 5 and 6 against a clean run of the same seed (owner centers and job count, tracking writes, codes and queues)
     - in regression
   * - ``stall_held_owner``
     - the owner's sequencer write held past ``PORT_STALL`` with batches of pages 3, 5 and 6 waiting: the owner alone fenced with ``ERR_PORT_STALL`` and a record naming read centering on rank 0, the other pages' batches whole, and their tracking writes within 1% of a clean run with the same codes and queues
     - in regression
   * - ``stall_under_back_to_back``
     - sixteen holds in turn on the owner's slices and the update windows of pages 3, 5 and 6, each ending at ``PORT_STALL`` or one less counted cycles, then four holds of the whole port for one cycle less than ``PORT_STALL`` while the owner's slice and a batch both write, with the owner's slices limited by its budget in 8,192-cycle windows: nothing fenced, every slice released by its limit plus its own stall cycles, every batch within its bound, the owner's budget per window kept, and no page's error state or job count changed
     - in regression
   * - ``stall_under_readback``
     - ``stall_under_back_to_back`` with firmware reading shadow words back without a break, so that every batch bound carries its readback term, and every readback complete within 20 cycles of its setup (19 wait states)
     - in regression, seeds 1 to 3
   * - ``stall_meets_ack``, ``stall_meets_reset``
     - a held tracking write whose update acknowledge falls at half the limit (fenced for the drop alone, the write never taken), then after recovery held past the limit with the acknowledge stuck high (one more fence, for the port stall, and no recovery while the acknowledge stays high). A reset at half the limit: nothing fenced, the write never taken, and after the cleanup windows a retrain whose writes are held for the whole limit again is not fenced
     - in regression
   * - ``stall_costed_rate``
     - one page at ``QUANTUM`` 1,016 with read and write centering on every rank, the command port always ready and ``dly_ready_i`` high in every other cycle, at a plant read latency drawn from the seed: no stall cycle in the port-stall model, no fence, and some slice with more writes refused in their first cycle after a gap than ``PORT_STALL``. Then a write of a fresh job held from a transfer on, fenced as the model predicts
     - in regression at the default and minimum builds, a known issue
   * - ``stall_refused_in_turn``
     - the owner's write refused once in its turn between two tracking writes of page 3, again and again in one slice: two counted cycles a refusal in the model, and the owner fenced when the model's count passes ``PORT_STALL`` and not before
     - in regression
   * - ``pass_start_limit``, ``pass_start_limit_longest``
     - one page with write-drift jobs on every rank kept queued and one job in four drawn as read centering on every rank, both ports always ready, every acknowledge and release after three cycles, ``QUANTUM`` drawn from 135 to 254 (or 1,020 at ``PORT_STALL`` 0): every release by ``rise + limit - 1 + s`` at the pins, with the limit from the grant model and ``s`` from the port-stall model, and some job started inside a slice
     - in regression at the default and minimum builds, a known issue
   * - ``ack_lost_in_pass_start``
     - after the cleanup window, an acknowledge timeout of 2 and a controller that never acknowledges, then a read centering job: the fence with ``ERR_MSTR_ACK_TIMEOUT`` alone within the timeout of the request rise, one request, nothing transferred and no assertion
     - in regression at the default and minimum builds, a known issue
   * - ``mrr_timeout_zero``
     - ``DATA_TIMEOUT`` 0 with every burst returned in the cycle after its command: read centering of one burst a step against the model, then write drift on every rank, both complete with nothing fenced
     - in regression at the default and minimum builds, a known issue
   * - ``mstr_drop_mid_step``
     - the example tables on two pages with every other register at its reset value apart from the job-done interrupt enable, every PHY-master request acknowledged one to six cycles after it rises, and the leveling page's acknowledge dropped with its request high in the cycle after the first WR of its second to sixth code step while a write-drift job waits on the other page: the leveling page fenced for the drop within the flag latency with nothing sent after the drop, its record, ``DROPPED_COUNT`` and dirty record. The write-drift job's four commands come in one window with the table's waits, each MRR answered, no delay write, its status and counters. Then the recovery, a cleanup window of the leveling exit MRW alone with the never-committed write DQS left on the lost step's scratch codes, and a second leveling against the model and the plant's edges that commits write DQS alone
     - in regression at the default and maximum builds. The minimum build has one subchannel and cannot run it
   * - ``setting_rules``
     - engine enable and writes while enabled against the grant, no-progress, table and budget rules (``pslverr`` and nothing changed exactly when a rule breaks), including ``PORT_STALL`` and ``BUDGET`` writes, ``STATUS.fairness_unmet`` against the fairness rule, directed and random writes near the edges
     - in regression
   * - ``table_apb_wait``
     - step-table reads and refused writes back to back while the sequencer walks a long table in short slices, wait states against the interface bound
     - in regression
   * - ``enable_refused``
     - engine enable refused while a quantum is too short for a useful slice
     - in regression
   * - eye unit tests
     - random patterns and hysteresis, wraps, glitches, ties, empty and whole-circle eyes, edge search, restarts, and the fold per nibble and shared over random regions with wraps, split cuts, ties, empty regions, 32 rows, restarted sweeps, repeated fold results and the row fold time against its cost
     - in regression
   * - compare unit tests
     - fixed and PRBS patterns, thresholds, burst counting with other subchannels active, data timeout counted from the transfer of the last burst command (command stalls past the timeout before it), write bursts, MRR capture, and code steps of every source and MRRs cut by the clear (``clear``) in their start cycle, before and between bursts, after the last burst command, in the compare pipeline and in the MRR wait, with the clear held for one cycle or longer and the owner's data still coming. Nothing of a cut step or MRR may come out after its clear, and the steps and MRRs after it, of the same or another subchannel, must give the results that the model predicts for them alone, each with the latency of the first uncut one of its kind. The assertions ``owner_change_idle_a`` and ``clear_ends_a`` of ``coc_cmp`` run in these tests and in every top-level test
     - in regression, ``clear`` at the default build on seeds 1 and 2 and at the minimum build on seed 1
   * - scheduler unit tests
     - class queues, fairness at equal weights and at the widest spread the fairness rule accepts, each share's worst error relative to that share, quantum clamp, budgets, budget occupancy with releases of 250 to 299 cycles against an allowance of 64 (``budget_release``), slice limits, cleanup grants, a PHY-update window held open for 150,000 cycles, slices that overrun their deficit at every grant, a candidate kept in its turn behind one stand-in, an overdue candidate's update hold checked against the lift rule in every cycle (``overdue_lift``), a lone page's rest after each of its slices with tracking enabled and none without (``lone_rest``), and slice ends chosen to push one page's share error up at the register defaults and with one heavy page, measured over every sliding window against the fairness rule's own bound (``fair_adversary``, ``fair_adversary_weighted``)
     - in regression
   * - setting-rule unit tests (``sched_check``)
     - random and directed writes against the no-progress, table, budget, grant and fairness rules written from the specification, with random table summaries and walk times, the register defaults with the summary of the example tables, verdict timing, each page's clamped quantum after each store, the fairness flag after each write, the fairness rule met at the defaults and met and unmet one step apart at equal and unequal weights, a slow release and a slice maximum one cycle short, a clamped quantum flagging every page, the flag latency (``fairness``), and the walk of the example tables against their fixed parts and data-timeout counts worked out by hand (``cost``)
     - in regression
   * - tracking unit tests
     - the loop against a NumPy model, step limit and dead band, the step limit lowered while moves wait, holds, retrain wins, refused windows, fence and dirty, an interval that runs on across busy windows whose dirty record is set and cleared inside them (``dirty_in_window``), write drift, landed write-drift moves through a commit, a disable and a fence, batches, batches cut between ranks by a disable and by a fence (recovery with tracking disabled, new moves waiting behind the rest, a read DQS commit before the rest), and 40 random disables and fences at random points of random batches, a read DQS move that becomes pending while its subchannel's batch is on rank 1 and the moves of one expiry on nibbles 0 and 8 under a fast grant, each written on rank 0 first in the next window (``batch_late_move``), and every subchannel expiring in one cycle with the first cycle in which each may raise a request measured against the deferral bound, every move of an expiry in one window and a request that is up staying up while the next expiry streams (``request_after_stream``). Every read DQS write of every unit test is checked to find each lower rank that still owes the move written earlier in the same window
     - in regression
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
   * - ``wr_center``, ``wr_center_wrap``
     - one subchannel's write centering over many slices, write-first bursts read back, every center against the model and within one step of the plant's truth, eyes wrapping past code zero by 1 to H-1 codes
     - in regression, also at the minimum and maximum builds
   * - ``train_accuracy``
     - read and write centering on every subchannel at once, per-bit skews up to 1 UI and eyes 0.3 to 0.6 UI wide, at least 99% of centers within one step of the truth, misses listed and the figure printed
     - in regression at every build, the first and last rank at the maximum build
   * - ``empty_bit_wr``
     - a write DQ with no passing region while its nibble passes, fenced and recorded, good bits committed, a bystander's job unaffected
     - in regression
   * - ``empty_bit_fresh_rd``, ``empty_bit_fresh_wr``
     - bit 2 of nibble 1 with no read DQ or write DQ eye on a rank with nothing committed: good bits committed, the failing bit written only the sweep codes, so it keeps the last one, and its readback slot reads ``0x000``. Then on a fresh run the same bit fails after a job that committed it, and keeps its code and flag
     - in regression at the default and minimum builds, fails on the design as it stands (README, known issues)
   * - ``wr_level``, ``wr_level_dead``
     - write leveling against the model and the true edge, then a second leveling that moves each write DQ with its write DQS in the window of the DQS commit (S1), and a nibble with no feedback edge fenced as a dead lane
     - in regression
   * - ``s3_dq_drift``
     - read DQS drifting and tracked by up to 19 steps while a read DQ sweep runs over many budget windows, centers equal to the model with no tracking offset (S3)
     - in regression
   * - ``gate_off_cycle``, ``gate_offsets``
     - read gate pairs against the two-stage search, an edge moved by one cycle, and clean edges at every offset within H + 2 codes of a coarse sample point, within 2 codes of the fine wrap and at both ends of the valid range
     - in regression
   * - ``pair_split``
     - a window lost inside the commit of a gate pair and of a write DQS with its write DQ move, recovery, then every pair matched in the PHY and the shadow after the cleanup, the split one rolled forward
     - in regression
   * - ``rd_vref2d``, ``wr_vref2d``
     - read Vref 2D after a read centering (host Vref and read DQS per nibble against the fold of the measured rows, then the final deskew within one step of the truth) and write Vref 2D after a write centering (one DRAM Vref per rank by the smallest nibble side, write DQ moved per nibble)
     - in regression
   * - ``model_examples``
     - the training model's fold and gate search against the worked examples of the design specification, with no traffic
     - in regression
   * - ``r1_vref_drift``
     - a read DQS drift ramp at the tracking target's rate through a read Vref 2D job spread over many budget windows, live read DQS within two steps of the truth, the committed read DQS within one step of the truth at its commit, every Vref row swept (R1)
     - in regression, passes at seed 1. The bound it checks is not one the specification guarantees (README, known issues)
   * - ``fold_tie_rd``, ``fold_tie_wr``
     - both Vref 2D kinds on a diamond region whose best Vref lies between two rows and on a region of equal rows, where several stacks reach the largest side: the model's row is the middle row the tie rule gives, and the committed Vref and timing codes equal the model (N3)
     - in regression
   * - ``vref_group_wr``, ``vref_group_rd``
     - a window lost inside the commit group of write Vref 2D (after the MRW of the chosen row and part of the write DQ commits) and of read Vref 2D (after part of the host Vref commits, and after part of the read DQS commits), recovery, then the rank's Vref and every timing code in the PHY and the shadow equal to the fold before any traffic (N1)
     - in regression
   * - ``vref_default_host``
     - read Vref 2D on a page whose host Vref was never committed, with one nibble that passes at no row: every nibble at the page's default host Vref at each slice end, the job failed as an empty eye, the other nibbles committed (N2)
     - in regression
   * - ``vref_no_entry``, ``vref_reset_dram``
     - Vref tables without ``OP_VREF``: their other entries run, nothing is committed and no Vref is written. A reset after write Vref 2D with no sweep in progress: the cleanup after it writes no Vref, so the DRAM keeps its trained Vref (N15)
     - in regression
   * - ``track_disable_batch``, ``track_fence_batch``
     - tracking disabled, and the update acknowledge dropped, while a batch is between the ranks of its read DQS moves: every move on all ranks of its nibble or none (after the recovery for the fence), and the PHY equal to the shadow
     - in regression at the default and maximum builds
   * - ``track_rank_order``
     - three pages tracking after a read Vref 2D job has committed read DQS on every rank, page 0 at ``kp`` 245, ``ki`` 11, dead band 1, step limit 4 and an interval of 256, fixed detector counts that move nibbles 0 and 8 at every expiry, update acknowledges one to six cycles after the request and a delay port that is always ready: over 200 windows of page 0, every read DQS move reaches rank 0 first and each higher rank in order, in the same window or a later one, with the same amount on every rank, and each window of a page after its first carries the moves of both nibbles on every rank
     - in regression at the default and maximum builds
   * - ``reset_pair_split``
     - a reset between the two writes of a gate pair and of a write leveling pair: the cleanup after reset writes no gate or leveling code and commits nothing, the PHY keeps the split pair, then one job of gate, leveling and write centering leaves every pair whole against the model
     - in regression
   * - ``gate_late_pass``
     - one nibble's edge one code past a coarse sample point that passes on the samples 1, 0, 1, so the coarse edge is one step early and the fine edge lies past step ``N``: at coarse step 8 on rank 0, then at a random step on every rank. No subchannel is fenced, and every pair equals the model's and lies within one step of the true edge (P11)
     - in regression at the default and minimum builds
   * - ``vref_tilt_rd``, ``vref_tilt_wr``
     - both Vref 2D kinds on a tilted region, 32 codes wide and 4 codes higher each row, where rows 0 to 3 win and train row 1: the model's row is 1, its code lies within one step of the middle of row 1's eye, and the committed Vref and timing codes equal the model (P10)
     - in regression at the default and minimum builds
   * - ``track_ramp``
     - read DQS phase ramping one step every 20,000 cycles with one step of jitter on every nibble of eight subchannels, default loop registers, a step of 3 to pull in, 280,000 cycles: lock time and worst distance from the true phase after lock (target two steps), every move against the loop model
     - in regression
   * - ``track_retrain_ramp``
     - the ramp of ``track_ramp`` at the default loop registers on one page at the minimum build and on two and eight pages at the default build, each page retraining without a break: one-rank read DQS retrains first, where no read DQS tracking write may reach a committed rank within a fresh interval after its commit window, then 240,000 cycles of read DQ retrains, with read DQS within two steps of the true phase in live traffic and at the delay port, and PHY-update windows on every page
     - in regression, passes at one, two and eight pages
   * - ``track_window_pd``
     - R2: a read deskew retrain with phase-detector counts driven only inside its PHY-master windows moves no read DQS, and the same counts outside the windows do
     - in regression
   * - ``track_retrain_wins``
     - a move pending while a read DQS retrain commits is dropped, so the first move after it comes from counts taken after the commit
     - in regression
   * - ``track_retrain_drift``
     - a read DQS retrain of one of four retraining subchannels under a ramp of one step every 2,000 cycles, with tracking moves landing between its slices, commits within two steps of the true phase
     - in regression
   * - ``track_refused``
     - update windows refused for 160,000 and 400,000 cycles under the ramp: no write while refused, then one step per window, at most one move per nibble and window, within two steps after catching up, every move against the loop model
     - in regression
   * - ``track_fence``
     - a fence during a retrain stops tracking, and after recovery and its cleanup the loop starts from a cleared integrator
     - in regression
   * - ``track_write_drift``
     - R3: a fixed 3-step write drift moves write DQS one step per drift job three times and then never, and after a write retrain drift jobs move nothing
     - in regression
   * - ``reset_alone``, ``reset_mid_slice``, ``reset_mid_batch``, ``reset_mid_apb``
     - outputs low in reset, state after reset, an APB access set up in the reset and in the first cycle after it, a reset inside the initialization sweep, a reset cutting a slice (R9, the first window runs only exit entries and the retrain leaves the PHY on committed codes), a tracking batch and APB transfers, tracking idle until a commit since reset
     - in regression
   * - ``reset_between_edges``
     - ``rst_ni`` asserted and released between clock edges while a slice offers commands and delay writes, another subchannel's PHY-update request is up and a shadow readback is in its access phase. Every output changes only at a rising edge of ``clk_i``, and the outputs are low in every cycle the block spends in reset
     - in regression
   * - ``reset_mstr_ack``, ``reset_upd_ack``, ``reset_mstr_ack_rise``, ``reset_upd_ack_rise``
     - an acknowledge held across the reset, or rising in the first cycle after it, fences its subchannel only, and the recover bit brings it back through a cleanup window
     - in regression
   * - ``reset_keeps_codes``, ``reset_ack_held``
     - PHY codes kept through a reset and the cleanup windows after it, resets of a few cycles inside a PHY-master and a PHY-update window with the acknowledge held past the reset, then a job and tracking windows
     - in regression
   * - ``recover_fresh_job``, ``lost_at_finish``
     - a job after recovery from a lost window sweeps every code again, a window lost at each cycle from 8 to 40 after the last read of a sweep followed by a clean recovery
     - in regression
   * - ``mstr_drop_random``
     - three to all subchannels with random jobs on the example tables (write leveling, read gate, read and write centering and write drift, alone or in pairs, on one rank or two, in any class, write centering only where reads work), tracking on one or two of them, while the controller drops the PHY-master acknowledge of one victim page under a high request at random points of random windows: a number of cycles into the window, right after a read or write burst command of a code step, or while an MRR waits for its data, most of the last two while another page holds a write-drift job that has had no window yet, and now and then in the cleanup window after a recovery. The victim alone is fenced, with the flag one or two cycles after the drop, ``ERR_MSTR_ACK_DROP`` alone in ``ERROR``, a handshake record, its fence count, and the job in hand in ``DROPPED_COUNT``, and nothing of it moves while fenced. It is recovered, must report the recovery, and gets new jobs. Every completed job of every page, the victim's included, commits what the training model predicts, the other pages keep clean error pages, and the moves of the tracking pages match the NumPy loop model, so none is lost or extra. At least three drops, one of them in a code step and one in an MRR wait, within a budget of 1,500,000 cycles. Both readies are held high while an open window of the port-stall model comes within three cycles of ``PORT_STALL``, because the bench's random backpressure counts only refused cycles and can break the limit when the writes of the two sources alternate
     - in regression at the default build and at the maximum build
   * - step-table wait
     - APB reading a step table while the sequencer reads it in consecutive cycles, every access within ten wait states
     - planned. The bound is also an assertion in ``coc_regs`` in every top-level test

Tracking loop at the top level
------------------------------

The top-level tracking tests cannot see the loop's intervals, so the
testbench rebuilds them from the specification. An interval counts every
cycle outside the ignored span of a PHY-master window, starts again at each
tracking write seen at the delay port and at a tracking enable, and expires
after ``max(track_interval, 256)`` counted cycles. The block may place these
events a few cycles away from the port, so the plant drives counts that net
to zero for 16 cycles around each of them and during every PHY-update window.
The sums of each interval and the moves seen at the port go to a sequence
file in the run's log folder, in the format of the NumPy loop model of the
tracking unit tests, and the test runs that model on it as the unit test
does. Every read DQS move must be the one the model predicts. The file ends
at a quiet point of every logged page, with no PHY-update request or
acknowledge and more counted cycles since the last expiry or landing than the
longest deferral of a request, so that no move of the last expiry is still on
its way. The plant of
``track_ramp`` and ``track_refused`` gives 4 net late counts per cycle for
each step of jittered error, within 14 either way.

The tracking pages of ``mstr_drop_random`` also run jobs, so the plant
drives balanced counts inside their own PHY-master windows and for 16 cycles
after each acknowledge falls as well. Without that, a difference of a cycle
in where the block starts counting again after a window moved an integrator
that sat next to the dead band across it, two to six times in a run of about
2,000 updates. The test therefore does not check the exact end of the ignored
span, which ``track_window_pd`` covers only in part.

In every top-level test the observer also checks the rank order of read DQS
tracking writes at the delay port. A write to a rank at or below one that the
nibble's move in progress has reached starts the next move, and a move must
reach every lower rank that tracking has reached before, unless a sequencer
read DQS write to that rank since the previous move could have been a commit.
The ports show neither when a rank was first committed nor which sequencer
writes commit, so the check never fails a legal order but can miss one that
is wrong. A lower rank that lands late passes as the start of the next move,
and only the higher rank that went first is reported.

Port stalls of one subchannel
-----------------------------

A PHY that holds the delay writes of one subchannel must fence that
subchannel alone. The PHY model can hold ``dly_ready_i`` low for the writes
of one subchannel, or for every write, for a number of cycles in which a
write it covers is on offer, until the test ends it, or until the port-stall
count of the held window reaches a target. It looks only at the write on
offer in each cycle, because the delay port may offer a write of the other
stream in the cycle after a refusal. It also keeps every write it takes with
its cycle.

The transaction-level model counts each window at the pins by the rule of
the design specification (Port stalls). A slice counts from its request rise
to its fall, and a PHY-update window from its acknowledge rise to its
request fall. A cycle counts for a window when its own command waits with
``cmd_ready_i`` low, or when a write of the window waits without
transferring. A write waits from its first cycle on offer until it
transfers, also in cycles in which the other source's write is on offer. Its
first cycle on offer is not counted when the other source's write was not on
offer in the cycle before, and neither is the cycle right after a transfer
of its own source. The grant model, ``stall_watch`` of the sharing cases and
the update-window check of the slice cases count delay writes by the same
rule. When a count passes the limit
latched at the start of its window, the model predicts a fence with
``ERR_PORT_STALL`` for that subchannel in the next cycle (its flag up to two
cycles later, as for every fence), and the fence checks of every test reject
any other fence. The cases use a ``PORT_STALL`` of 120, so that batches of
other pages are granted behind a held write before its fence.

The stall cases check these bounds of the design specification at every
window, not only at the held one:

.. list-table::
   :header-rows: 1

   * - Window
     - Bound
   * - slice
     - the request falls by its limit (from the grant model) plus its own counted stall cycles after its rise
   * - PHY-update batch of ``W`` writes
     - its last write within ``2*W + NumRanks + 5`` cycles of its start, plus its own counted stall cycles (``PORT_STALL + 4`` when it is fenced) and two for each shadow readback whose APB access overlaps the batch, and the request down within 4 cycles of that write
   * - batch start
     - the later of its grant and the cycle after the batch granted before it left the port (its last write, or three cycles after its fence)

The specification adds two cycles for a readback that takes a tracking turn
at the shadow read port, which the pins do not show, so every readback that
overlaps a batch is allowed for.

The phase-detector target of each tracked nibble starts 50 codes away and
moves 32 codes further whenever the code comes within 16 codes of it, so
every interval gives a move of the step limit in one direction. Every read
DQS move must add that step of 1 toward the target to the code the PHY
holds, and every nibble must have moved equally on every rank when its
window closes, except on a page whose window was cut by a fence. In
``stall_meets_reset`` the grant model and the release check stop at the
reset, because the grant model does not model the cleanup windows after a
reset.

Measured with the regression seeds on the default build (seed 1, and seed 2
where the list has it, given as the worse of the two):

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
   * - ``stall_held_tracking``
     - page 3 fenced 125 cycles into the hold at a model count of 121 (flag seen at 122), no other fence, the owner's held slice high 473 cycles against a bound of 644 with no own stall cycle, 30 owner writes taken during the hold, pages 5 and 6 with exactly the clean run's tracking writes (840 and 820 at seed 1)
   * - ``stall_held_owner``
     - the owner fenced 126 cycles into the hold, no other fence, pages 3, 5 and 6 with 0% to -2.4% loss of tracking writes against the clean run (more writes, not fewer)
   * - ``stall_under_back_to_back``
     - worst window counts 119 and 120 against a limit of 120, no fence, worst slice margin 269 cycles, about 575 batches checked a run with a worst margin of 3 cycles, the owner's worst budget window 659 of 1,008
   * - ``stall_meets_ack``, ``stall_meets_reset``
     - the drop fenced one cycle after the acknowledge fell at a count of 60, the stuck acknowledge holding the fence for 2,000 cycles with one port-stall pass, and after the reset a retrain held for 119 counted cycles with no fence

In ``stall_under_readback`` both streams often wait at stage A in every
cycle when a readback reserves the read port. A reserve that falls on a
sequencer turn takes the cycle after it, so the read is granted in the 17th
cycle of its request, and one that falls on a tracking turn leaves the next
turn to the sequencer. At
seeds 1 to 3 about 11,250 readbacks complete, the longest in 20 cycles from
setup against a limit of 20, with about 575 batches checked at a worst margin
of 9 to 17 cycles and nothing fenced.

On the design before the port slots, every case but ``stall_meets_reset``
fails: a held write of one page also counts for writes queued behind it, so
the owner is fenced with page 3, or a batch waits behind the owner's held
write past its bound.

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
   * - each window's delay-port stall count by the rule seen at the ports, a refused write on offer again within two cycles unless its window is gone or it is dropped at a fence, and each port slot offered at least every other cycle
     - ``coc_dfi`` with ``coc_dly``, in cycles in which no subchannel has both windows live (the wrapper's free slice starts allow that, the scheduler never does)
     - abc pdr
     - unbounded
   * - an APB shadow read held until granted is granted at the latest in the 17th cycle of its request, the sequencer never waits two cycles in a row at stage A, and tracking does so only in or after a reserve cycle
     - ``coc_dfi`` with ``coc_dly``, as above
     - abc pdr
     - unbounded
   * - every tracking move within the page's step limit
     - ``coc_track`` with two ranks, page writes in any cycle, each write against the step in force when the first write of its move was issued (the wrapper takes the issue of a write and a newly pending move from inside the unit)
     - abc pdr
     - unbounded
   * - the writes of every read DQS move issued in ascending rank order, the first to the lowest rank on which the move is pending
     - ``coc_track`` with two ranks, as above
     - abc pdr
     - unbounded
   * - at most one PHY-master request, commands only to the owner while its request and acknowledge are high
     - ``coc_top``, and ``coc_sched`` with ``coc_dfi``
     - k-induction, and abc pdr on the units
     - k = 4, unbounded on the units
   * - a code step or MRR capture started for one subchannel finds nothing of another subchannel's in the compare (no step, armed capture or pipeline entry), and an MRR never meets a step of another subchannel
     - ``coc_top``
     - k-induction with one helper invariant
     - k = 4
   * - charged cycles per budget window within the budget
     - ``coc_sched`` with ``coc_dfi`` and a sequencer stand-in, small registers
     - k-induction with seven helper invariants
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
the wrapper's budget windows are the scheduler's own, that the scheduler
holds the engine exactly while the sequencer stand-in runs a slice, that no
slice limit exceeds the budget less the reserve, that a slice's request
falls by its limit or ``slice_min`` after a late acknowledge, and that a
PHY-master request belongs to the slice in progress or to the one that
ended in the cycle before. The proof settings have a budget of 24 in a
window of 32, which meets the budget rule with the reserve of
``max(2, 3) + 16``, and the memory controller releases within the release
timeout. With the reserve cut back to the release allowance on a copy of
the RTL, the proof fails in its base case at step 5, on the helper that
bounds the slice limits. With the readback bound tightened to the 16th
cycle in a copy of the wrapper, the delay unit proof fails at step 21, so
the 17th cycle is exact. The unbounded
proof of the grant bound is not claimed: abc pdr ran 25 minutes without a
result, and k-induction still failed on unreachable states, at k = 90 with
the window helper and at k = 40 with further helpers on the stand-in. Isolation beyond the handshake
unit depends on timing and is covered by the top-level isolation tests. Each
proof was shown to fail on a copy of the RTL with one planted fault, except
the step limit inside the PI datapath, whose fault needs a deeper trace than
the engines reached. With the limit at issue removed, the step-limit proof
fails at step 21 with the page's step lowered while a move waits. The
rank-order proof on the tracking unit before the rule that a batch takes only
the moves pending at its start did not finish within its 600-second limit,
because the shortest failing trace needs an expiry. On a copy with the
interval minimum lowered to 4 and the loop settings fixed by assumptions,
bounded model checking finds the fault at step 30 (a PI result arriving while
the batch is on rank 0 with nothing to write, and rank 1 issued first), and
the same copy of the mended unit passes to depth 45.

The compare properties rest on one helper invariant: whatever the compare
holds (a step, an armed MRR capture or a pipeline entry) belongs to the
sequencer's slice owner and is gone once the slice is abandoned. On a copy of
the RTL without the compare clear, k-induction fails on that helper. Bounded
model checking from reset does not reach a real failure there, because the
configuration alone takes 570 cycles (the table RAM sweep and the table check
of the engine enable), and the solver ran out of memory (over 9 GB) at step
560. We therefore simulated the start in Yosys, with the APB writes of a short
program, and checked from its end state with every input but reset free (APB
too in the first case below, and idle in the second). Steps count from the end
of the simulated start. With one MRR in the epilogue of kind 0 and both pages
enabled, subchannel 0's cleanup MRR transfers at step 17, its acknowledge
falls at step 18 with the request high, so it is fenced with the capture still
armed, and subchannel 1's cleanup MRR fails the first property at step 37.
With a write-leveling sweep in kind 0, an MRR in the prologue of kind 1 and a
job on each page, simulated up to the end of both cleanup windows with
acknowledges that follow the requests, subchannel 0's acknowledge falls in the
cycle its first code step starts, the step stays active with bursts still to
count, and subchannel 1's prologue MRR fails the second property at step 48.
The same two checks on the RTL with the clear pass to depth 45 and 60. The
simulated starts and the bounded checks from them are not part of the
project, and ``make formal`` runs only the proof by induction.

Coverage
--------

The top-level bench and the eye, compare, scheduler and tracking unit
benches of the default build are built once, with Verilator line and user
coverage and with their assertions on, and every regression run on them
writes its coverage data next to its log. ``make coverage`` takes the data of
the runs named in ``dv/coverage/coverage.list`` (the first seed of every
default-build test of the regression list), merges it with
``verilator_coverage`` and reports the RTL's line and branch coverage per
file and in total against 90%. It depends on the regression, so ``make test
coverage`` runs every test once. Verilator counts a line point per statement
block and a branch point per arm of an ``if`` or a conditional operator. A
failing test stops before it writes its data, so tests on the known-issues
list are left out and named in the output. The target fails when a test of
the coverage list is not in the regression list with the same bench and
arguments, when its data, the merge or a report section is missing, when a
figure is below 90%, when a cover point of the plan below is missing from
the data or never hit, and when an exclusion matches no point.

Exclusions live in ``dv/coverage/exclusions.txt``, one rule a line with its
reason. A rule names its place by a line, a line range or a quoted piece of
the statement's text (with ``+N`` for the lines after it), so that it stays
on its statement when the lines above it move. A rule that matches no point
has lost its statement, and the report fails until it is looked at again.
There are five kinds today:

* the ``default`` arm of a case statement that names every member of its
  state enum (eight of them). It catches only encodings that nothing drives.
* the arms of ``slot_of`` in the delay unit, each a ``return``. Verilator
  counts an arm after its statement, so a returning arm never counts,
  although the function runs on every shadow write.
* ``pick_macro`` of both RAM wrappers, a constant function that runs at
  elaboration and never in simulation.
* the test of the APB address bits above the register map, which are none
  at the shipped 16-bit address, so the test is constant.
* the clamp of a tracking step to the largest move. The step limit has four
  bits, and the largest move is 31 or more at every shipped code width, so
  only the proof build's 4-bit codes reach it.

Measured with ``make coverage`` over the 123 default-build runs named in
``dv/coverage/coverage.list``, the RTL has 98.3% of its line points (966 of
983) and 97.4% of its branch points (1,313 of 1,348), with 26 points excluded
by 15 rules, and all 34 cover points are hit. The targets are
met, so ``make coverage`` is part of the CI command. The fence by the
ownership watchdog is no longer a plan point. The slice limit is clamped at
``4,096 - 16 - PORT_STALL`` and a slice releases by its limit plus its
counted stall cycles, or is fenced for the stall first, so the watchdog is a
backstop that no test can reach while that bound holds. Its branch is
excluded with that reason, and the port-stall fence has a point of its own.

The points below were neither reached nor excluded in the run before the
port-stall and setting-rule changes (53 are missed in the run above). None has been shown
to be dead logic, so each stays a hole for a later test:

.. list-table::
   :header-rows: 1

   * - Unit
     - Not reached
   * - compare unit
     - the data-timeout counter at its maximum, an error accumulator saturating
   * - handshake unit
     - a PHY-master acknowledge rising with no request, the ownership watchdog, an acknowledge still high past the release timeout in the settle state, a sequencer fence taken in the cycle it is raised during a release, a release before the grant
   * - register block
     - a shadow readback whose data takes more than one cycle
   * - sequencer
     - a plain command in the body of a table after a sweep step, an MRR whose data never comes, a zero gate hysteresis, command-port backpressure in the Vref row, commit and roll-forward states, and further branches of the slice, sweep, job, delay, table and Vref control (38 sequencer points in all)
   * - tracking unit
     - the write-drift correction saturating


Only the default build is measured. Code that only the minimum or maximum
build elaborates, such as the loops over a third and fourth rank, is outside
the figures, and no second build has been added to the run.

Cover points
------------

The coverage target counts these points as well as lines and branches. Each
is written as a ``cover property`` (``COC_COVER``) in the module named, or in
the top-port assertions for the top ports, so that Verilator's user coverage
counts it. The points of the sequencer slice, the delay unit, the scheduler
queues, the handshake unit's fence causes, the eye's raw-pass extension and
the register page's counters are bound in from ``dv/tb/coc_cover.sv``, so
the RTL is unchanged. The benches
are built with ``--coverage-user`` and the counts are read from the merged
data file, since ``get_coverage()`` returns 0 in Verilator.
``dv/coverage/cover_points.txt`` names the module and cover of each point.

Verilator merges the covers of a generate loop into one point, so every
fence cause has a cover of its own, written out one line per cause over all
subchannels. A new cause needs one line there and one in the point list. The
raw-pass extension is seen at the end of a sweep as a bit interval that
starts fewer than H codes below the top code, which only the raw passes at
the top can give, because a run needs H passes in a row to open.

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
   * - an eye merged across code zero, and an extension by raw passes
     - eye unit
   * - a data timeout
     - compare unit
   * - a code step and an MRR capture ended by the clear
     - compare unit
   * - each fence cause, one point per cause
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
of the RTL and runs its catching test, and ``make mutants-ci`` runs every
row marked for CI. A row joins CI once its test fails on the copy and passes
on the RTL. A row that no test can catch is proved equivalent by
``dv/mutants/equiv.py``, which ``make mutants-ci`` also runs, or waived with
its reason. Three earlier rows left the table because their lines were
rewritten, and three new rows were drawn in their place.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed by its catching test, in CI
     - 25
   * - proved equivalent by ``equiv.py``, in CI
     - 5 (M08, M17, M21, M22, M26)
   * - waived
     - none

The line column holds where the old text stands in the RTL today, and
``run.py`` mutates the copy of the text nearest to it. When the RTL changes,
``python3 dv/mutants/run.py --check`` lists every row whose text moved or is
gone. A row whose text moved gets its new line number, and a row whose line
is gone leaves the table, with ``dv/mutants/draw.sh`` drawing a new row of
the same class in its place. M24 (a datapath row in ``coc_regs_page``) left
the table this way when the pages stopped computing their own quantum, and
M34 (a datapath row in ``coc_seq``, caught by ``gate_off_cycle``) was drawn
in its place.

Each mutant builds only the bench of its catching test, with the flags of
the default benches, coverage included. The bench builds of ``make test``
fill a ccache folder in the build folder, and ``make mutants-ci`` waits for
them. ``run.py`` first builds each bench it uses unmutated, which is then all
cache hits, and the mutants build side by side, ``JOBS`` at a time with two
compile jobs each. These builds keep one C++ file per generated file and name
the sources relative to the root of the copy, so that the generated code of
a mutant differs from the unmutated build only where its line does. Only
those files are compiled again, and the testbench classes and the Verilator
runtime come from the cache. A row whose line changes the generated header
(M15 today) misses the cache in every file.

Three survivors of the top-level tests needed tests of their own. A reset
must leave every PHY code where it was, so a delay valid left high by reset
is caught by ``reset_keeps_codes`` (M06). A job submitted after recovery
from a lost window must sweep every code again, which
``recover_fresh_job`` checks against the model (M27). A window lost while
the sweep hands its finish command to the eye must not leave the shared eye
busy, and ``lost_at_finish`` loses the window at every cycle from 8 to 40
after the last read of a sweep and checks that each recovery window ends
normally (M19). M23 skips the next rank of a job and is killed by
``rd_center`` since the kind order moved into its own module.

Three tracking rows have tests in the tracking unit testbench, with
expected values from its loop model. ``drift_one_subch`` commits write DQS
on subchannel 0 only while drift counts arrive on subchannels 0 and 1, so a
commit matched to the wrong subchannel moves the uncommitted one and leaves
the committed one still (M01). ``drift_read_commit`` commits read DQ and
read DQS after a write drift correction has landed and checks that the same
counts move nothing (M30). ``integ_half_step`` feeds exactly 8,192 net late
counts at kp 1.0, ki 0 and a dead band of 0 in the interval after an
expiry, which is exactly half a step and must round away from zero to one
step, so an accumulator restarted at -1 instead of 0 moves nothing (M28).

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``equiv.py`` proves a row on the mutated module at the proof build (two
subchannels, two nibbles, one rank, 4-bit codes). The original and a
renamed mutated copy share every input, and the proof has two SymbiYosys
checks with the bitwuzla solver.

* From reset, a bounded check shows that the outputs of the two copies
  match in every cycle and that every register matches from a stated number
  of cycles after reset (the settling time) to the end of the run.
* The step check cuts every register into a state input and a next-state
  output. From matching registers, with reset released, the outputs and the
  next registers must match.

Together the two checks are an induction over any input sequence, because
a later reset starts the first check again. Registers without a reset start
equal and must match in every cycle. Where a register differs for good
while it is not read, the row names it with a guard register, and both
checks hold it equal only while the guard is set on the original copy. A
row may also rest on an invariant of its environment. The invariant is then
assumed on the module's inputs in the first check and proved on its own on
the module that drives it.

.. list-table::
   :header-rows: 1

   * - row
     - reasoning the proof checks
     - settling time, guard or assumption
   * - M17
     - the candidate index default is overwritten whenever a subchannel is
       eligible, and every reader of the index is gated by its valid flag
     - index held equal only while ``candidate_valid_q`` is set
   * - M21
     - the reset budget left reaches only the first slice limit, which the
       reset credited deficit of zero already holds at zero
     - 2 cycles
   * - M22
     - the tracking stream's nibble index is read only while a stream runs,
       and a stream starts at nibble zero
     - index held equal only while ``stream_active_q`` is set
   * - M26
     - the reset quantum reaches only the first eligibility flags, which stay
       low while the engine is disabled
     - 2 cycles, engine enable assumed low for 3 cycles after reset
   * - M08 (at ``coc_track``)
     - the one bogus write-drift result after reset is dropped at the next
       stage while tracking is disabled, and the data registers it loads are
       read only under their valid flag
     - 2 cycles, the four data registers held equal only while
       ``want_valid_q`` is set, every tracking enable assumed low for 3 cycles
       after reset

The assumptions hold in the block, because ``coc_regs`` may set the engine
enable only after its initialization sweep, and a tracking enable only by an
APB write, which stretches through that sweep. ``equiv.py
engine_enable_after_reset`` and ``equiv.py track_enable_after_reset`` prove
on ``coc_regs`` that the engine enable and the tracking enable of every page
stay low in the first three cycles after any reset, by a bounded check from
reset that is deep enough to decide it. Without its assumption a row fails,
since a test of the module alone may enable it in the first cycle after
reset.

As a check of the checks, rows that tests kill (M05, M25, M32), M17 without
its guard, M26 without its assumption, and M08 without either fail. The
eight proofs take between 10 s and 2 minutes each on a loaded machine.

Continuous integration
----------------------

``.ci/run`` runs the CI command, ``make -k -j2 lint test elab formal
mutants-ci coverage``, on a clean clone with an empty home folder. It first
looks for every tool that these targets call and fails with the tool's name
when one is missing and no Debian or PyPI package installs it. Make runs two
targets at a time. Lint, elaboration and the proofs are single threaded, so
they fill the cores beside the bench builds, and the regression then runs
beside the mutants. The benches, the regression and the mutants each start
``JOBS`` processes (one per core by default). The run must end within 120
minutes on a two-core machine, and the requirement aims at half an hour.

Nothing is built or run twice. The five default benches are built once,
with coverage, and serve the regression, ``make coverage`` and the mutants.
The regression runs every test of its list once, ``make test`` counts its
results and ``make coverage`` merges the data of the runs on the coverage
list. Before, ``make coverage`` built the five benches a second time, with
the C++ files grouped by build job, and ran its 115 tests again. The mutants
wait for the bench builds and start from their compiler cache (see Mutants).
Each mutant build gets two compile jobs, so the one row that misses the
cache in every file no longer compiles on one core while the other waits.

The CI command was timed on a fresh clone under ``taskset -c 6,7``, with
every other process of our eight-core machine moved to the other six cores,
so that it had two cores of its own. On the tree before the job hand-off,
fairness and delay-port changes it passed in 2,272 s (38 minutes) and used
4,468 s of processor time, so both cores were busy for nearly the whole run.
The table gives the span of each part of that run, sampled every 5 s,
counted from the start of the make command. The same timing on the tree with
those changes and their 29 new tests passed in 2,761 s (46 minutes, 5,494 s
of processor time), and the command on all eight cores, shared with that run
and a layout, in 2,360 s.

.. list-table::
   :header-rows: 1

   * - part
     - from
     - to
   * - lint, three builds each in Verilator and slang
     - 0 s
     - about 5 s
   * - elaboration, four builds
     - 5 s
     - 41 s
   * - ``make formal``, eight proofs one at a time
     - 46 s
     - 443 s
   * - bench builds, thirteen benches (the default top level 0 s to 747 s,
       the tracking unit 598 s to 887 s)
     - 0 s
     - 887 s
   * - regression, 286 tests
     - 892 s
     - 2,147 s
   * - mutant builds and runs, 25 rows (M15 alone 1,067 s)
     - 892 s
     - 2,188 s
   * - coverage merge and report
     - 2,152 s
     - 2,157 s
   * - equivalence proofs, five rows and two invariants
     - 2,193 s
     - 2,259 s

The processor time of each part is below, before and after the changes.
Each part was run alone with two jobs while the machine was shared with
other builds (load average 10 to 20 on eight cores), so the figures carry
that load and compare only roughly. The regression after the change is the
total of the timed run less its other parts. We did not time the whole CI
command before the change on two cores. Its processor time alone is 46
minutes on two busy cores, and it had phases that kept one core idle (the
proofs one at a time after the tests, and the mutant rows that rebuild in
full on one job), so we estimate 50 to 55 minutes there.

.. list-table::
   :header-rows: 1

   * - part
     - before
     - after
   * - Verilator and slang lint, three builds
     - 11 s
     - 11 s
   * - Yosys elaboration, four builds
     - 25 s
     - 25 s
   * - bench builds of ``make test``, thirteen benches
     - 1,047 s
     - 1,396 s (the five default benches with coverage)
   * - regression, 286 tests
     - 883 s
     - about 1,356 s (the 215 default-bench runs with coverage)
   * - ``make formal``, eight proofs
     - 248 s
     - 248 s
   * - ``make mutants-ci``, 25 rows and seven proofs
     - 1,355 s
     - 1,426 s
   * - ``make coverage``
     - 1,944 s (five bench builds and 115 runs)
     - 6 s (merge and report)
   * - total
     - 5,513 s
     - 4,468 s (the timed run)

Coverage doubles the compile time of the top-level bench (541 s against
257 s) and makes a run 1.6 to 1.8 times slower, so the bench builds and the
regression cost about 830 s more than before. That is less than the
1,944 s that ``make coverage`` took on its own. The mutants use the coverage
flags too, because filling their cache with plain builds of the default
benches would cost about 650 s, while coverage adds about 70 s to the
mutant builds. Coverage also moves the full rebuild to another row.
Without it M16, M29 and M31 change the generated header, and with it only
M15 does.

The longest runs of the regression are top-level tests, and the time of
every run (wall clock, beside the mutants) is kept in
``build/logs/results.txt``. The four isolation tests and
``upd_refused_long`` took 74 s to 99 s each in the timed run, 421 s of the
2,490 s that all the runs took together. Each of them runs a
fault-free reference of 400,000 cycles before its faulty run, and at seed 1
the five references pick the same victim and give the same counts. A shared
reference would save about 40% of their time. We leave the test bodies as
they are.

Layout and gate-level test
--------------------------

``make pnr`` takes one build through the OpenROAD flow on ASAP7, from the
same ``syn/config.mk`` and ``syn/coc_top.sdc`` as ``make synth``, with the
floorplan settings and the build parameters added in ``syn/pnr.mk``. The
build is chosen with ``PNR_BUILD`` (a build name of the Makefile) and the
units with ``PNR_UNITS``. Even the minimum build synthesizes to too many
cells to lay out whole on our machines (the figures are given below), so by
default every unit of the minimum build is laid out as its own top with the
unit's own build parameters: the eye unit, the sequencer, the register block
with its RAM macro (the step tables), the tracking unit, the compare unit,
the delay unit, the scheduler, the handshake unit and the reset
synchronizer. Two units run at a time (``PNR_PARALLEL``), each flow on four
threads. The unit named ``top`` lays
out the whole build. The SDC gives every data input and output its own
minimum and maximum delay against the 3.0 ns clock. The one false path is
``rst_ni`` into the first stage of the reset synchronizer, in the whole
build and in the synchronizer's own layout. In every other unit layout the
reset port stands for the synchronized reset, so it keeps its input delays
and is checked for recovery and removal at the flops.

After each flow, ``syn/pnr_check.tcl`` reads the final database with the
extracted parasitics and propagated clocks and writes the unit's summary.
``syn/pnr_report.sh`` then reads the summary of every unit and fails the
target on any of these: a unit with no summary (its flow stage or its
checks failed or did not finish), a missing or unparsed line, a net of two
or more pins with no routed wire, a detailed-router violation in the
router's metrics, and negative worst setup or hold slack at the slow (WC)
or the fast (BC) corner. Recovery and removal checks of the reset are on. A
gate-level test that fails or prints no result also fails the target.

The gate-level test (``dv/gl``) runs the synthesized netlist of the whole
build, and the routed netlist when the whole build is laid out, in Icarus
with the RVT cell models of the platform and our own models of the fakeram
and fakeregfile macros, which register read data in the cycle after a read
and leave it unchanged on a write. Every flop and RAM word starts unknown.
The testbench holds reset for 20 cycles with every input quiet, then reads
the identifier, the build parameters and every register of the global page
and of the first and last subchannel page against the reset values of the
interface specification, writes and reads back one register, reads a
step-table word, a mode-register entry and a shadow slot, and leaves the
engine idle for 2,000 cycles. Register reads must complete with one wait
state, and a write to a register that no setting rule reads with one.

It then runs one read centering job of subchannel 0, rank 0. The top-level
testbench's plant and transaction-level model are classes with queues that
Icarus cannot compile, so the bench carries a small plant and memory
controller of its own. The plant answers each RD of the training mode with
the pattern of the mode registers on every DQ whose read DQ plus read DQS
code lies inside its eye, and with the inverted pattern elsewhere, after 24
cycles. The eyes are 0.3 to 0.6 UI wide, skewed by up to 1 UI, and every
fifth one wraps past code zero. They have no jitter, so the expected center
of each bit is the eye rule of the design specification applied to the
plant's own passing codes (the midpoint of the longest circular run), which
is the prediction the transaction-level model makes in RTL simulation for
such a plant. The memory controller grants each PHY-master request after
five cycles and releases three cycles after it falls. The command port
drops its ready one cycle in seven and the delay port one in five. The
bench enables the page, waits for the cleanup window that follows reset,
submits the job and waits for ``JOB_COUNT`` to move. It then checks the job
flags, the interrupt and the page error, and for every bit the last read DQ
code written at the delay port and the shadow slot (code and committed
flag) against the expected center, which must also lie within one step of
the plant's true center. Throughout the job, a command or delay write valid
outside a granted PHY-master window, a command to another subchannel or
rank, a RD to a closed bank or within the settle time of a read DQ write,
and a PHY-update request are errors. From the second rising edge with reset
low on, where the block takes its reset, every request, valid, interrupt,
status and APB output must be known in every cycle, and requests, valids and the fenced, busy and tracking flags must
stay low while the engine is idle.

To check the bench itself, we ran it on the RTL of the minimum build in
Verilator with ``COC_GL_RTL`` defined, where it passes. ``make pnr`` does
not run that form. The README gives the results of the test on the
synthesized minimum build of the design as it stands (87,086 cells) and the
layout figures of each unit.
