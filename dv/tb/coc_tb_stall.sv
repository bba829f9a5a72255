// Port stalls held on the delay writes of one subchannel

package coc_tb_stall_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;
  import coc_tb_tests_pkg::*;
  import coc_tb_slices_pkg::*;
  import coc_tb_train_pkg::*;
  import coc_tb_track_pkg::*;
  import coc_tb_share_pkg::*;
  import coc_tb_regs_pkg::*;
  import coc_tb_mut_pkg::*;

  // The engine owner, the page whose writes the PHY holds, the page granted behind it
  // and one more tracking page
  localparam int unsigned OwnerPage = 0;
  localparam int unsigned HeldPage = 3;
  localparam int unsigned BehindPage = 5;
  localparam int unsigned BystanderPage = 6;

  // PORT_STALL of the isolation runs, long enough for a batch of another page to be
  // granted behind a held write before its fence
  localparam int unsigned IsoPortStall = 120;
  localparam int unsigned IsoMeasure = 14000;
  localparam int unsigned IsoTrigger = 60000;

  // Tracking aims this many codes away, so that every interval moves each nibble by the
  // step limit of 1
  localparam int unsigned TrackAim = 50;

  // A shadow readback completes with at most 19 wait states, so within 20 cycles of setup
  localparam int unsigned ReadbackLimit = 20;

  typedef enum int {
    ISO_HELD_TRACKING,
    ISO_HELD_OWNER
  } iso_case_e;

  // What one run leaves besides the tracking record
  typedef struct {
    longint trigger;
    int unsigned owner_jobs;
    int unsigned owner_code[MaxRanks][MaxNibbles];
  } iso_result_t;

  class tb_stall_tests extends tb_mut_tests;
    logic [MaxSubch-1:0] tracked;
    logic [MaxSubch-1:0] batch_skip;
    int direction[MaxSubch][MaxNibbles];
    int landed[MaxSubch][MaxRanks][MaxNibbles];
    int unsigned batches_whole[MaxSubch];
    string batch_error;

    // owner slices against the release bound
    bit release_on;
    bit owner_req_q;
    longint owner_rise_at;
    int unsigned owner_slices_seen;
    longint worst_release_margin;
    string release_error;
    bit hold_seen_in_slice;
    longint held_slice_length;
    longint held_slice_limit;
    longint held_slice_count;
    longint held_slice_bound;

    // update windows against the batch bound
    bit upd_granted_q[MaxSubch];
    bit upd_req_seen_q[MaxSubch];
    longint upd_grant_at[MaxSubch];
    int unsigned upd_writes_seen[MaxSubch];
    longint upd_left[MaxSubch];
    bit upd_earlier[MaxSubch][MaxSubch];
    int unsigned windows_checked;
    longint worst_window_margin;
    longint longest_window_seen;
    string window_error_seen;

    // shadow readbacks on APB, from setup to completion
    bit readback_poll;
    longint readback_from[$];
    longint readback_to[$];
    int unsigned readbacks_seen;
    longint longest_readback;

    // writes during a hold
    bit hold_watch;
    longint owner_last_write;
    logic [MaxSubch-1:0] fenced_q;
    bit granted_in_hold[MaxSubch];
    int unsigned whole_before[MaxSubch];

    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
      release_on = 1'b0;
      hold_watch = 1'b0;
      clear_stall_watch();
    endfunction

    function void clear_stall_watch();
      batch_error = "";
      release_error = "";
      window_error_seen = "";
      owner_req_q = 1'b0;
      owner_rise_at = -1;
      owner_slices_seen = 0;
      owner_last_write = -1;
      fenced_q = '0;
      worst_release_margin = 1 << 30;
      worst_window_margin = 1 << 30;
      longest_window_seen = 0;
      windows_checked = 0;
      readback_from.delete();
      readback_to.delete();
      readbacks_seen = 0;
      longest_readback = 0;
      readback_poll = 1'b0;
      hold_seen_in_slice = 1'b0;
      held_slice_length = -1;
      tracked = '0;
      batch_skip = '0;
      for (int s = 0; s < MaxSubch; s++) begin
        batches_whole[s] = 0;
        upd_granted_q[s] = 1'b0;
        upd_req_seen_q[s] = 1'b0;
        upd_writes_seen[s] = 0;
        upd_left[s] = -1;
        granted_in_hold[s] = 1'b0;
        for (int p = 0; p < MaxSubch; p++) upd_earlier[s][p] = 1'b0;
      end
    endfunction

    // Bounds of Port stalls and Tracking. A slice releases by its limit plus its own
    // counted stall cycles. A batch ends within 2*W + NumRanks + 5 cycles of its start,
    // plus the counted stall cycles of its own window (PORT_STALL + 4 when it is fenced)
    // and two for each shadow readback that may take a tracking turn.
    function longint slice_bound(longint limit, longint own_stalls);
      return limit + own_stalls;
    endfunction

    function longint batch_bound(longint writes, longint own_stalls, bit fenced,
                                 int unsigned readbacks);
      longint stalls;
      stalls = fenced ? longint'(stall_model.port_stall) + 4 : own_stalls;
      return 2 * writes + longint'(num_ranks) + 5 + stalls + 2 * longint'(readbacks);
    endfunction

    // Shadow readbacks whose access overlaps the cycles from `first` to `last`
    function int unsigned readbacks_between(longint first, longint last);
      int unsigned count;
      count = 0;
      foreach (readback_from[i])
        if (readback_from[i] <= last && (readback_to[i] < 0 || readback_to[i] >= first)) count++;
      return count;
    endfunction

    function void watch_readbacks();
      if (apb.vif.psel && !apb.vif.penable && !apb.vif.pwrite && apb.vif.paddr[15]) begin
        readback_from.push_back(now);
        readback_to.push_back(-1);
        readbacks_seen++;
        if (readback_from.size() > 256) begin
          void'(readback_from.pop_front());
          void'(readback_to.pop_front());
        end
      end
      if (apb.vif.psel && apb.vif.penable && apb.vif.pready && readback_to.size() != 0 &&
          readback_to[readback_to.size() - 1] < 0) begin
        readback_to[readback_to.size() - 1] = now;
        if (now - readback_from[readback_from.size() - 1] > longest_readback)
          longest_readback = now - readback_from[readback_from.size() - 1];
      end
      if (stall_model.trace && readback_to.size() != 0 && readback_to[readback_to.size() - 1] < 0 &&
          now - readback_from[readback_from.size() - 1] > 12)
        $display("readback from %0d still waiting at %0d", readback_from[readback_from.size() - 1],
                 now);
    endfunction

    // A tracking write of a page lands the move the model expects: the step limit of 1
    // toward the page's phase-detector target, on the code the PHY holds
    function void check_tracking_write();
      int unsigned s;
      int expected;
      s = vif.dly_write.subch;
      if (!tracked[s]) return;
      if (vif.dly_write.field != DLY_RD_DQS) begin
        if (batch_error == "")
          batch_error = $sformatf("cycle %0d: subch %0d tracking write of %s", now, s,
                                  vif.dly_write.field.name());
        return;
      end
      expected = (plants[s].phy_code(vif.dly_write.rank, vif.dly_write.nibble, 0, DLY_RD_DQS) +
                  direction[s][vif.dly_write.nibble] + int'(num_codes)) % int'(num_codes);
      if (int'(vif.dly_write.code) != expected && batch_error == "")
        batch_error = $sformatf("cycle %0d: subch %0d rank %0d nibble %0d read DQS written %0d, model %0d",
                                now, s, vif.dly_write.rank, vif.dly_write.nibble,
                                vif.dly_write.code, expected);
      landed[s][vif.dly_write.rank][vif.dly_write.nibble]++;
    endfunction

    // At the end of a window every nibble has the same moves on every rank
    function void check_batch_whole(int unsigned s);
      if (!tracked[s] || batch_skip[s]) return;
      for (int n = 0; n < num_nibbles; n++)
        for (int r = 1; r < num_ranks; r++)
          if (landed[s][r][n] != landed[s][0][n] && batch_error == "")
            batch_error = $sformatf("cycle %0d: subch %0d window closed with nibble %0d moved %0d times on rank 0 and %0d on rank %0d",
                                    now, s, n, landed[s][0][n], landed[s][r][n], r);
      batches_whole[s]++;
    endfunction

    function void watch_release();
      bit req;
      req = vif.phymstr_req[OwnerPage];
      if (req && !owner_req_q) begin
        owner_rise_at = now;
        hold_seen_in_slice = 1'b0;
      end
      if (req && dly_phy.hold_on) hold_seen_in_slice = 1'b1;
      if (!req && owner_req_q && owner_rise_at >= 0 && grant_check != null) begin
        longint length;
        longint limit;
        longint own;
        longint bound;
        // the port-stall model runs on the same cycle numbers as this watch
        if (stall_model.window_start[OwnerPage] != owner_rise_at && release_error == "")
          release_error = $sformatf("cycle %0d: port-stall model opened the owner's slice at %0d, the request rose at %0d",
                                    now, stall_model.window_start[OwnerPage], owner_rise_at);
        length = now - owner_rise_at;
        limit = grant_check.limit_high[OwnerPage];
        own = stall_model.count[OwnerPage];
        bound = slice_bound(limit, own);
        owner_slices_seen++;
        if (bound - length < worst_release_margin) worst_release_margin = bound - length;
        if (hold_seen_in_slice) begin
          held_slice_length = length;
          held_slice_limit = limit;
          held_slice_count = own;
          held_slice_bound = bound;
        end
        if (length > bound && !vif.fenced[OwnerPage] && release_error == "")
          release_error = $sformatf("cycle %0d: owner request high %0d cycles from its rise at %0d, limit %0d with %0d own stall cycles gives %0d",
                                    now, length, owner_rise_at, limit, own, bound);
      end
      owner_req_q = req;
    endfunction

    // Each update window from its grant. Its batch starts at the later of its grant and
    // the cycle after the last write of the batch granted before it left the port, and
    // ends when its own last write leaves. A write of a fenced batch leaves by three cycles
    // after the fence, which follows a port-stall count past the limit by one cycle, and
    // for a fence of another cause we take the cycle the fence flag is seen. The request
    // falls within 4 cycles of the batch end.
    function void watch_windows();
      for (int s = 0; s < num_subch; s++) begin
        bit req;
        bit ack;
        req = vif.phyupd_req[s];
        ack = vif.phyupd_ack[s];
        if (req && ack && !upd_granted_q[s]) begin
          upd_granted_q[s] = 1'b1;
          upd_grant_at[s] = now;
          upd_writes_seen[s] = 0;
          upd_left[s] = -1;
          if (hold_watch) granted_in_hold[s] = 1'b1;
          for (int p = 0; p < num_subch; p++)
            upd_earlier[s][p] = p != s && upd_granted_q[p] &&
                                (upd_grant_at[p] < now || p < s);
        end
        if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == s && req && ack) begin
          upd_writes_seen[s]++;
          upd_left[s] = now;
        end
        if (upd_granted_q[s] && vif.fenced[s] && !fenced_q[s]) begin
          longint fence_at;
          fence_at = (stall_model.passed_at[s] >= upd_grant_at[s]) ? stall_model.passed_at[s] + 1 :
                                                                      now;
          if (fence_at + 3 > upd_left[s]) upd_left[s] = fence_at + 3;
        end
        if (!req && upd_req_seen_q[s] && upd_granted_q[s] && upd_left[s] >= 0) begin
          longint start;
          longint bound;
          int unsigned readbacks;
          start = upd_grant_at[s];
          for (int p = 0; p < num_subch; p++)
            if (upd_earlier[s][p] && upd_left[p] >= upd_grant_at[p] && upd_left[p] + 1 > start)
              start = upd_left[p] + 1;
          // a readback takes a tracking turn at most once in any 16 cycles
          readbacks = readbacks_between(start, upd_left[s]);
          if (longint'(readbacks) > (upd_left[s] - start + 15) / 16)
            readbacks = int'((upd_left[s] - start + 15) / 16);
          bound = batch_bound(upd_writes_seen[s], stall_model.count[s], vif.fenced[s], readbacks);
          windows_checked++;
          if (stall_model.trace)
            $display("window: subch %0d granted %0d start %0d writes %0d end %0d closed %0d own stalls %0d bound %0d",
                     s, upd_grant_at[s], start, upd_writes_seen[s], upd_left[s], now,
                     stall_model.count[s], bound);
          if (now - upd_grant_at[s] > longest_window_seen)
            longest_window_seen = now - upd_grant_at[s];
          if (bound - (upd_left[s] - start) < worst_window_margin)
            worst_window_margin = bound - (upd_left[s] - start);
          if (upd_left[s] - start > bound && window_error_seen == "")
            window_error_seen = $sformatf("cycle %0d: subch %0d update window granted at %0d, batch start %0d, %0d writes, %0d own stall cycles, batch ended after %0d cycles, bound %0d",
                                          now, s, upd_grant_at[s], start, upd_writes_seen[s],
                                          stall_model.count[s], upd_left[s] - start, bound);
          if (!vif.fenced[s] && now - upd_left[s] > 4 && window_error_seen == "")
            window_error_seen = $sformatf("cycle %0d: subch %0d update request fell %0d cycles after the last write of its batch",
                                          now, s, now - upd_left[s]);
          upd_granted_q[s] = 1'b0;
          check_batch_whole(s);
        end
        if (!req) upd_granted_q[s] = 1'b0;
        upd_req_seen_q[s] = req;
      end
    endfunction

    // A target the loop has nearly reached moves on, so that the moves keep coming in the
    // same direction
    function void keep_aim();
      for (int s = 0; s < num_subch; s++)
        if (tracked[s])
          for (int n = 0; n < num_nibbles; n++)
            if (direction[s][n] * plants[s].dqs_error(n) < 16)
              plants[s].pd_target[n] += direction[s][n] * 32;
    endfunction

    task port_watch();
      forever begin
        @(posedge vif.clk);
        #1;
        if (!vif.block_rst_n) begin
          owner_req_q = 1'b0;
          owner_rise_at = -1;
          upd_granted_q = '{default: 1'b0};
          upd_req_seen_q = '{default: 1'b0};
          continue;
        end
        if (vif.dly_valid && vif.dly_ready && vif.phyupd_req[vif.dly_write.subch] &&
            vif.phyupd_ack[vif.dly_write.subch])
          check_tracking_write();
        if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == OwnerPage &&
            vif.phymstr_req[OwnerPage])
          owner_last_write = now;
        watch_readbacks();
        watch_windows();
        keep_aim();
        if (release_on) watch_release();
        for (int s = 0; s < num_subch; s++)
          if (vif.fenced[s] && !fenced_q[s])
            $display("FENCE subch=%0d cycle=%0d model_count=%0d model_limit=%0d window_start=%0d hold_on=%0d held=%0d",
                     s, now, stall_model.count[s], stall_model.limit[s],
                     stall_model.window_start[s], dly_phy.hold_on, dly_phy.held);
        fenced_q = vif.fenced;
        if (batch_error != "") tb_fail(batch_error);
        if (release_error != "") tb_fail(release_error);
        if (window_error_seen != "") tb_fail(window_error_seen);
      end
    endtask

    // A fresh run with every page of `pages` trained on read DQS, the port-stall model
    // predicting fences at `port_stall`, and the grant model running
    task stall_start(logic [MaxSubch-1:0] pages, int unsigned port_stall,
                     int unsigned budget_window = ResetBudgetWindow);
      choose_addresses();
      set_backpressure(100, 100);
      focus = OwnerPage;
      start_run(0);
      tick();
      stall_model.label = now;
      stall_model.port_stall = port_stall;
      stall_model.fences = fences;
      stall_model.predict_on = 1'b1;
      stall_model.clear_figures();
      dly_phy.clear();
      dly_phy.record_on = 1'b0;
      clear_stall_watch();
      // one grant model a test, started again at each run's reset
      if (grant_check == null) begin
        grant_check_start();
      end else begin
        grant_check.active = 1'b0;
        grant_check.on_reset(run_origin);
      end
      apb.write(GlbPortStall, port_stall);
      apb.write(GlbBudgetWindow, budget_window);
      // the grant model takes job ends from the job-done interrupt
      for (int s = 0; s < num_subch; s++) apb.write(page_addr(s, PageIrqEnable), 32'h2);

      // the grant model starts once the cleanup window after reset of every page has
      // closed, before the bring-up submits its jobs
      fork
        begin
          bit all_clean;
          do begin
            tick();
            all_clean = 1'b1;
            for (int s = 0; s < num_subch; s++)
              if (pages[s] && (monitor.first_window[s] != 2 || vif.phymstr_req[s]))
                all_clean = 1'b0;
          end while (!all_clean);
          grant_check.active = 1'b1;
        end
      join_none
      track_bring_up(pages);
      if (!grant_check.active) tb_fail("grant model not started by the end of the bring-up");
      for (int s = 0; s < num_subch; s++) apb.write(page_addr(s, PageIrqStatus), 32'h2);
      for (int s = 0; s < num_subch; s++) apb.write(page_addr(s, PageRecoverTime), 32'd64);
    endtask

    // Tracking on with every nibble aimed far off, intervals staggered so that the
    // windows of the pages slide past each other
    task aim_and_track(logic [MaxSubch-1:0] pages);
      int unsigned index;
      index = 0;
      for (int s = 0; s < num_subch; s++) begin
        if (!pages[s]) continue;
        plants[s].drift_period = 0;
        for (int n = 0; n < num_nibbles; n++) begin
          direction[s][n] = plants[s].rng.percent(50) ? 1 : -1;
          plants[s].pd_target[n] = plants[s].phy_code(0, n, 0, DLY_RD_DQS) +
                                   direction[s][n] * int'(TrackAim);
          for (int r = 0; r < num_ranks; r++) landed[s][r][n] = 0;
        end
        set_loop(s, 64, 0, 0, 1, TrackIntervalMin + 16 * index);
        index++;
      end
      step_limit = 1;
      tracked = pages;
      tracking_on(pages, 1'b0);
    endtask

    // The owner's next slice that is live, past its first 64 cycles and with room left
    // for a hold of `room` cycles
    function bit owner_has_room(longint room);
      return vif.phymstr_req[OwnerPage] && vif.phymstr_ack[OwnerPage] && owner_rise_at >= 0 &&
             now - owner_rise_at >= 64 &&
             now - owner_rise_at + room < grant_check.limit_high[OwnerPage];
    endfunction

    function bit offered(int unsigned s);
      return vif.dly_valid && vif.dly_write.subch == s;
    endfunction

    // Page registers after a port-stall fence. A slice names its kind and rank, an update
    // window gives a handshake record.
    task check_stall_fence(int unsigned s, bit in_slice);
      logic [31:0] data;
      logic [17:0] info;
      read_field(s, PageStatus, data);
      if (!data[StFenced]) tb_fail($sformatf("subch %0d status 0x%08h without the fence", s, data));
      read_field(s, PageError, data);
      if (data[17:0] != 18'(1 << ERR_PORT_STALL))
        tb_fail($sformatf("subch %0d ERROR 0x%05h, expected the port-stall cause alone", s,
                          data[17:0]));
      info = '0;
      info[3:0] = 4'(ERR_PORT_STALL);
      if (in_slice) info[6:4] = 3'(KIND_RD_CENTER);
      read_field(s, PageErrorInfo, data);
      if (data[17:0] != info)
        tb_fail($sformatf("subch %0d ERROR_INFO 0x%05h, expected 0x%05h", s, data[17:0], info));
      read_field(s, PageIrqStatus, data);
      if (!data[0]) tb_fail($sformatf("subch %0d IRQ_STATUS 0x%08h without the fence", s, data));
      read_field(s, PageFenceCount, data);
      if (data[15:0] != 1) tb_fail($sformatf("subch %0d FENCE_COUNT %0d", s, data[15:0]));
    endtask

    // One run of an isolation case. Both runs are alike up to the trigger, and the faulty
    // one then holds the writes of one page until its fence.
    task iso_run(iso_case_e which, bit faulty, run_record rec, output iso_result_t result);
      logic [MaxSubch-1:0] pages;
      logic [MaxSubch-1:0] tracking_pages;
      int unsigned held;
      int unsigned granted_others;
      longint start;
      longint held_from;
      logic [31:0] data;

      pages = MaxSubch'((1 << OwnerPage) | (1 << HeldPage) | (1 << BehindPage) |
                        (1 << BystanderPage));
      tracking_pages = pages & ~(MaxSubch'(1) << OwnerPage);
      held = (which == ISO_HELD_OWNER) ? OwnerPage : HeldPage;
      stall_start(pages, IsoPortStall);
      aim_and_track(tracking_pages);
      release_on = 1'b1;
      submit(OwnerPage, MaxRanks'(1));
      rec.start_cycle = now;
      read_counts(rec, 1'b0);
      record = rec;

      // the owner in a slice with room for the hold and its fence, a write of the held
      // page on offer, and a batch of another page requested but not yet granted
      start = now;
      forever begin
        bit waiting;
        waiting = 1'b0;
        for (int s = 0; s < num_subch; s++)
          if (tracking_pages[s] && s != held && vif.phyupd_req[s] && !vif.phyupd_ack[s])
            waiting = 1'b1;
        // Held page a tracking page: a sequencer write of the owner transfers in this
        // cycle inside the held page's batch, so the next write of its code step follows
        // behind the held write. Held page the owner: its write is on offer while another
        // batch waits for its grant.
        if (which == ISO_HELD_OWNER && owner_has_room(2 * IsoPortStall + 64) &&
            offered(OwnerPage) && waiting)
          break;
        if (which == ISO_HELD_TRACKING && owner_has_room(2 * IsoPortStall + 64) &&
            owner_last_write == now && vif.phyupd_req[held] && vif.phyupd_ack[held] &&
            upd_writes_seen[held] > 0 && upd_writes_seen[held] < 2 * num_nibbles * num_ranks - 4)
          break;
        tick();
        if (now - start > IsoTrigger) tb_fail("the owner, the held page and a waiting batch never met");
      end
      result.trigger = now - rec.start_cycle;
      $display("%s run: trigger %0d cycles into the measurement, owner slice %0d cycles old, limit %0d, last owner write %0d cycles before",
               faulty ? "faulty" : "clean", result.trigger, now - owner_rise_at,
               grant_check.limit_high[OwnerPage], now - owner_last_write);

      if (faulty) begin
        batch_skip[held] = 1'b1;
        if (which == ISO_HELD_OWNER) grant_check.dirty[OwnerPage] = 1'b1;
        foreach (granted_in_hold[s]) granted_in_hold[s] = 1'b0;
        foreach (whole_before[s]) whole_before[s] = batches_whole[s];
        hold_watch = 1'b1;
        dly_phy.taken.delete();
        dly_phy.record_on = 1'b1;
        dly_phy.hold(held, 0);
        held_from = now;
        while (!vif.fenced[held]) begin
          tick();
          if (now - held_from > 4 * IsoPortStall + 200)
            tb_fail($sformatf("subch %0d not fenced %0d cycles into the hold", held,
                              now - held_from));
        end
        ticks(2);
        dly_phy.end_hold();
        dly_phy.record_on = 1'b0;
        hold_watch = 1'b0;
        $display("HOLD subch=%0d held_cycles=%0d fence_at=%0d model_passed=%0d writes_in_hold=%s granted_in_hold=%s",
                 held, dly_phy.held, now - held_from, stall_model.passes[held], taken_text(),
                 grant_text());
        check_stall_fence(held, which == ISO_HELD_OWNER);
        granted_others = 0;
        for (int s = 0; s < num_subch; s++)
          if (tracking_pages[s] && s != held && granted_in_hold[s]) granted_others++;
        if (granted_others == 0)
          tb_fail("no batch of another page was granted while the write was held");

        // each batch granted while the write was held lands whole after it
        start = now;
        for (int s = 0; s < num_subch; s++)
          while (tracking_pages[s] && s != held && granted_in_hold[s] &&
                 batches_whole[s] == whole_before[s]) begin
            tick();
            if (now - start > 4000)
              tb_fail($sformatf("subch %0d window granted in the hold never closed", s));
          end
      end

      while (now - rec.start_cycle < IsoMeasure) tick();
      record = null;
      read_counts(rec, 1'b1);

      // the owner's job ends in both runs with the same centers, unless it was fenced
      if (which != ISO_HELD_OWNER || !faulty) begin
        wait_jobs(MaxSubch'(1 << OwnerPage), 2, 400000);
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++) begin
            apb.read(shadow_addr(OwnerPage, r, n, SlotRdDqs), data);
            result.owner_code[r][n] = data[8:0];
          end
      end
      read_field(OwnerPage, PageJobCount, data);
      result.owner_jobs = data[15:0];
      release_on = 1'b0;
    endtask

    // Writes the PHY took during the hold, per subchannel
    function string taken_text();
      int unsigned counts[MaxSubch];
      string text;
      foreach (counts[s]) counts[s] = 0;
      foreach (dly_phy.taken[i]) counts[dly_phy.taken[i].write.subch]++;
      text = "";
      for (int s = 0; s < num_subch; s++)
        text = {text, $sformatf("%s%0d", (s == 0) ? "" : ",", counts[s])};
      return text;
    endfunction

    function string grant_text();
      string text;
      text = "";
      for (int s = 0; s < num_subch; s++) text = {text, granted_in_hold[s] ? "1" : "0"};
      return text;
    endfunction

    // Cases a and b: one page's writes held past PORT_STALL beside the owner's slice and
    // other pages' batches. Only that page is fenced, and the others against a clean run.
    task test_iso_stall(iso_case_e which);
      run_record clean;
      run_record faulty;
      iso_result_t clean_result;
      iso_result_t faulty_result;
      int unsigned held;
      string verdict_text;
      monitor.cycle_budget = 2 * (BringUpCycles + IsoTrigger + IsoMeasure + 400000);
      held = (which == ISO_HELD_OWNER) ? OwnerPage : HeldPage;
      if (num_subch <= BystanderPage || num_ranks < 2)
        tb_fail("the case needs the default build");

      clean = new();
      iso_run(which, 1'b0, clean, clean_result);
      faulty = new();
      iso_run(which, 1'b1, faulty, faulty_result);

      $display("subch  clean tracking writes  faulty  clean UPDATE_COUNT  faulty  batches whole  loss");
      for (int s = 0; s < num_subch; s++)
        if (tracked[s])
          $display("%5d  %21d  %6d  %18d  %6d  %13d  %0.2f%%", s, clean.tracking_writes[s],
                   faulty.tracking_writes[s], clean.update_count[s], faulty.update_count[s],
                   batches_whole[s], (clean.tracking_writes[s] == 0) ? 0.0 :
                   100.0 * (real'(clean.tracking_writes[s]) - real'(faulty.tracking_writes[s])) /
                   real'(clean.tracking_writes[s]));
      if (clean_result.trigger != faulty_result.trigger)
        tb_fail($sformatf("the runs met the trigger at %0d and %0d cycles", clean_result.trigger,
                          faulty_result.trigger));

      // every other page against the clean run
      for (int s = 0; s < num_subch; s++) begin
        if (s == held) continue;
        if (vif.fenced[s]) tb_fail($sformatf("subch %0d fenced", s));
        if (stall_model.passes[s] != 0)
          tb_fail($sformatf("subch %0d counted past the limit by the model", s));
        if (tracked[s]) begin
          verdict_text = faulty.compare(clean, s, num_ranks, num_nibbles);
          if (verdict_text != "") tb_fail(verdict_text);
          if (batches_whole[s] == 0) tb_fail($sformatf("subch %0d closed no window", s));
        end
      end
      if (which == ISO_HELD_TRACKING) begin
        if (faulty_result.owner_jobs != clean_result.owner_jobs)
          tb_fail($sformatf("owner finished %0d jobs, %0d in the clean run",
                            faulty_result.owner_jobs, clean_result.owner_jobs));
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++)
            if (faulty_result.owner_code[r][n] != clean_result.owner_code[r][n])
              tb_fail($sformatf("owner rank %0d nibble %0d read DQS 0x%03h, clean run 0x%03h", r,
                                n, faulty_result.owner_code[r][n],
                                clean_result.owner_code[r][n]));
        if (held_slice_length < 0) tb_fail("no owner slice ended across the hold");
        $display("OWNER_RELEASE request_high=%0d limit=%0d own_stall_cycles=%0d bound=%0d worst_margin=%0d slices=%0d",
                 held_slice_length, held_slice_limit, held_slice_count, held_slice_bound,
                 worst_release_margin, owner_slices_seen);
      end
      $display("WINDOWS checked=%0d longest=%0d worst_margin=%0d", windows_checked,
               longest_window_seen, worst_window_margin);
      grant_check.report("iso");
      check_observers();
    endtask


    // Open windows that have counted a stall cycle
    function int unsigned counted_windows();
      int unsigned open;
      open = 0;
      for (int s = 0; s < num_subch; s++)
        if (stall_model.window_start[s] >= 0 && stall_model.count[s] != 0) open++;
      return open;
    endfunction

    // A hold on the next write of `page` in its own window, kept until the port-stall
    // model has counted `target` cycles of that window
    task stall_to(int unsigned page, int unsigned target, longint limit, output longint held);
      longint start;
      // a window that has counted nothing yet, since counts of two holds in one window add
      start = now;
      forever begin
        if (stall_model.count[page] == 0 && offered(page) &&
            ((page == OwnerPage && owner_has_room(longint'(target) + 64)) ||
             (page != OwnerPage && vif.phyupd_req[page] && vif.phyupd_ack[page])))
          break;
        tick();
        if (now - start > limit) tb_fail($sformatf("no write of subch %0d on offer in %0d cycles",
                                                   page, limit));
      end
      dly_phy.hold_to_count(page, target);
      start = now;
      while (dly_phy.hold_on) begin
        tick();
        if (now - start > 8 * longint'(target) + 400)
          tb_fail($sformatf("hold of subch %0d still on %0d cycles later, model count %0d", page,
                            now - start, stall_model.count[page]));
      end
      held = dly_phy.held;
    endtask

    // Case c: stalls of exactly PORT_STALL counted cycles, back to back, on the owner's
    // slices and on the update windows of three pages, with the owner's slices limited
    // by its budget
    task test_stall_under(bit readbacks);
      share_settings_t cfg;
      logic [MaxSubch-1:0] pages;
      logic [MaxSubch-1:0] tracking_pages;
      int unsigned order[4];
      int unsigned stalls[MaxSubch];
      longint budget;
      longint reserve;
      longint held;
      int unsigned rounds;
      int unsigned port_holds;
      monitor.cycle_budget = BringUpCycles + 600000;
      if (num_subch <= BystanderPage || num_ranks < 2) tb_fail("the case needs the default build");
      pages = MaxSubch'((1 << OwnerPage) | (1 << HeldPage) | (1 << BehindPage) |
                        (1 << BystanderPage));
      tracking_pages = pages & ~(MaxSubch'(1) << OwnerPage);
      stall_start(pages, IsoPortStall, CutWindow);
      read_settings(cfg);
      reserve = longint'((cfg.release_timeout[OwnerPage] > cfg.release_allow) ?
                         cfg.release_timeout[OwnerPage] : cfg.release_allow) + overrun_of(cfg);
      budget = reserve + cfg.ack_timeout[OwnerPage] + cfg.slice_min + 300;
      apb.write(page_addr(OwnerPage, PageBudget), 32'(budget));
      aim_and_track(tracking_pages);
      release_on = 1'b1;
      cut_watch_begin(OwnerPage);
      submit(OwnerPage, MaxRanks'((1 << num_ranks) - 1));

      // with `readbacks` set, firmware reads the shadow back all through the holds
      readback_poll = readbacks;
      fork
        while (readback_poll) begin
          logic [31:0] word;
          apb.read(shadow_addr(urange(0, num_subch - 1), urange(0, num_ranks - 1),
                               urange(0, num_nibbles - 1), SlotRdDqs), word);
        end
      join_none

      order = '{OwnerPage, HeldPage, BehindPage, BystanderPage};
      foreach (stalls[s]) stalls[s] = 0;
      port_holds = 0;
      rounds = 16;
      for (int i = 0; i < rounds; i++) begin
        int unsigned page;
        page = order[i % 4];
        // The hold ends one count short, because the cycle after a refusal still counts
        // when the other stream's write takes that turn
        stall_to(page, IsoPortStall - 1, 40000, held);
        ticks(2);
        if (stall_model.count[page] + 1 < IsoPortStall || stall_model.count[page] > IsoPortStall)
          tb_fail($sformatf("subch %0d: hold ended at model count %0d, aimed at %0d or one less",
                            page, stall_model.count[page], IsoPortStall));
        stalls[page]++;
        $display("stall %0d: subch %0d held %0d cycles for %0d counted", i, page, held,
                 stall_model.count[page]);
      end
      // then the whole port, held while the owner's slice and a batch both have writes at
      // it. Every window counts at most the held cycles and the one after, so a hold of
      // one less than the limit fences nothing.
      for (int i = 0; i < 4; i++) begin
        longint start;
        bit batch_open;
        start = now;
        do begin
          tick();
          batch_open = 1'b0;
          for (int s = 0; s < num_subch; s++)
            if (tracking_pages[s] && vif.phyupd_req[s] && vif.phyupd_ack[s]) batch_open = 1'b1;
          if (now - start > 40000) tb_fail("the owner's slice and a batch never met at the port");
        end while (!(owner_has_room(IsoPortStall + 64) && batch_open && vif.dly_valid &&
                     counted_windows() == 0));
        dly_phy.hold_port(IsoPortStall - 1);
        while (dly_phy.hold_on) begin
          tick();
          if (now - start > 80000) tb_fail("whole-port hold never ended");
        end
        port_holds++;
        $display("port hold %0d: %0d cycles with a write held", i, dly_phy.held);
      end
      ticks(2000);
      cut_watch_on = 1'b0;
      readback_poll = 1'b0;
      ticks(64);

      $display("UNDER port_stall=%0d stalls=%0d port_holds=%0d worst_counts=%0d,%0d,%0d,%0d passes=%0d fenced=%b",
               IsoPortStall, rounds, port_holds, stall_model.worst_count[OwnerPage],
               stall_model.worst_count[HeldPage], stall_model.worst_count[BehindPage],
               stall_model.worst_count[BystanderPage],
               stall_model.passes[OwnerPage] + stall_model.passes[HeldPage] +
               stall_model.passes[BehindPage] + stall_model.passes[BystanderPage], vif.fenced);
      $display("OWNER_RELEASE slices=%0d worst_margin=%0d", owner_slices_seen, worst_release_margin);
      $display("WINDOWS checked=%0d longest=%0d worst_margin=%0d readbacks=%0d longest_readback=%0d",
               windows_checked, longest_window_seen, worst_window_margin, readbacks_seen,
               longest_readback);
      $display("BUDGET owner budget=%0d window=%0d worst_window_use=%0d longest_request=%0d",
               budget, CutWindow, cut_budget_worst(), cut_longest);
      grant_check.report("under");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
      for (int s = 0; s < num_subch; s++)
        if (pages[s]) begin
          check_untouched(s, (s == OwnerPage) ? 1 + (vif.busy[s] ? 0 : 1) : 1);
          if (stalls[s] != 0 && (stall_model.worst_count[s] + 1 < IsoPortStall ||
                                 stall_model.worst_count[s] > IsoPortStall))
            tb_fail($sformatf("subch %0d worst window count %0d", s, stall_model.worst_count[s]));
          if (tracking_pages[s] && batches_whole[s] < 4)
            tb_fail($sformatf("subch %0d closed %0d update windows", s, batches_whole[s]));
        end
      if (owner_slices_seen < 4) tb_fail($sformatf("%0d owner slices", owner_slices_seen));
      if (cut_budget_worst() > budget)
        tb_fail($sformatf("owner used %0d cycles of a budget window, budget %0d",
                          cut_budget_worst(), budget));
      if (readbacks && readbacks_seen == 0) tb_fail("no shadow readback seen");
      if (longest_readback > ReadbackLimit)
        tb_fail($sformatf("a shadow readback took %0d cycles from setup, limit %0d",
                          longest_readback, ReadbackLimit));
    endtask

    // Case d: a stall meeting another cause. With `reset` clear, the held page's update
    // acknowledge first falls while its write waits under the limit, and after recovery
    // its write is held past the limit while the acknowledge sticks high. With `reset` set,
    // a reset lands in the middle of a stall.
    task test_stall_meets(bit reset);
      logic [MaxSubch-1:0] pages;
      logic [MaxSubch-1:0] tracking_pages;
      logic [31:0] data;
      longint start;
      longint held;
      int unsigned taken_before;
      monitor.cycle_budget = 2 * BringUpCycles + 600000;
      if (num_subch <= BystanderPage || num_ranks < 2) tb_fail("the case needs the default build");
      pages = MaxSubch'((1 << OwnerPage) | (1 << HeldPage) | (1 << BehindPage) |
                        (1 << BystanderPage));
      tracking_pages = pages & ~(MaxSubch'(1) << OwnerPage);
      focus = HeldPage;
      stall_start(pages, IsoPortStall);
      aim_and_track(tracking_pages);
      release_on = 1'b1;
      submit(OwnerPage, MaxRanks'((1 << num_ranks) - 1));
      ticks(2000);

      // the held write waits half the limit
      start = now;
      while (!(vif.phyupd_req[HeldPage] && vif.phyupd_ack[HeldPage] && offered(HeldPage))) begin
        tick();
        if (now - start > 20000) tb_fail("no write of the held page on offer");
      end
      dly_phy.hold(HeldPage, 0);
      while (stall_model.count[HeldPage] < IsoPortStall / 2) begin
        tick();
        if (now - start > 20000) tb_fail("held write not counted");
      end
      taken_before = dly_phy.taken_count[HeldPage];
      batch_skip[HeldPage] = 1'b1;

      if (!reset) begin
        // acknowledge falls under the waiting write: fenced for the drop alone
        fences.predict(HeldPage, ERR_UPD_ACK_DROP, REF_UPD_ACK_DROP, 0);
        upd_mc[HeldPage].drop_now = 1'b1;
        start = now;
        while (!vif.fenced[HeldPage]) begin
          tick();
          if (now - start > FenceBound) tb_fail("no fence after the update acknowledge fell");
        end
        ticks(IsoPortStall + 16);
        dly_phy.end_hold();
        if (dly_phy.taken_count[HeldPage] != taken_before)
          tb_fail("the held write transferred after its acknowledge fell");
        read_field(HeldPage, PageError, data);
        if (data[17:0] != 18'(1 << ERR_UPD_ACK_DROP))
          tb_fail($sformatf("ERROR 0x%05h after the drop, expected its cause alone", data[17:0]));
        read_field(HeldPage, PageFenceCount, data);
        if (data[15:0] != 1) tb_fail($sformatf("FENCE_COUNT %0d after the drop", data[15:0]));
        $display("MEETS drop: held %0d cycles, model count %0d at the drop, fence %0d cycles after it",
                 dly_phy.held, IsoPortStall / 2, fences.latency(HeldPage));
        recover_tracking(HeldPage);

        // then past the limit with the acknowledge stuck high after the request falls
        start = now;
        while (!(vif.phyupd_req[HeldPage] && vif.phyupd_ack[HeldPage] && offered(HeldPage))) begin
          tick();
          if (now - start > 20000) tb_fail("no write of the held page on offer after recovery");
        end
        upd_mc[HeldPage].mode = MC_STICK_HIGH;
        batch_skip[HeldPage] = 1'b1;
        dly_phy.hold(HeldPage, 0);
        while (!vif.fenced[HeldPage]) begin
          tick();
          if (now - start > 4 * IsoPortStall + 200) tb_fail("no port-stall fence");
        end
        dly_phy.end_hold();
        ticks(2500);
        if (!vif.phyupd_ack[HeldPage]) tb_fail("controller model let the acknowledge fall");
        read_field(HeldPage, PageError, data);
        if (data[17:0] != 18'((1 << ERR_PORT_STALL) | (1 << ERR_UPD_ACK_DROP)))
          tb_fail($sformatf("ERROR 0x%05h with the acknowledge stuck, expected the port stall and the earlier drop",
                            data[17:0]));
        read_field(HeldPage, PageFenceCount, data);
        if (data[15:0] != 2) tb_fail($sformatf("FENCE_COUNT %0d, expected 2", data[15:0]));

        // the recovery waits for the acknowledge
        apb.write(page_addr(HeldPage, PageIrqStatus), 32'h7);
        apb.write(page_addr(HeldPage, PageError), 32'h3_FFFF);
        apb.write(page_addr(HeldPage, PageCtrl), 32'h103);
        ticks(2000);
        if (!vif.fenced[HeldPage]) tb_fail("fence cleared while the acknowledge was still high");
        $display("MEETS stuck: fence held %0d cycles with the acknowledge high, model passes %0d",
                 2000, stall_model.passes[HeldPage]);
        recover_tracking(HeldPage);
      end else begin
        // A reset in the middle of the stall: nothing is fenced and the count starts again.
        // The grant model has no cleanup windows after a reset, so it and the release
        // check stop here.
        grant_check.active = 1'b0;
        release_on = 1'b0;
        pulse_reset(urange(4, 12));
        ticks(3);
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b after a reset in a stall", vif.fenced));
        if (dly_phy.taken_count[HeldPage] != taken_before)
          tb_fail("the held write transferred across the reset");
        dly_phy.end_hold();
        stall_model.port_stall = ResetPortStall;
        check_after_reset("after a reset in a stall");
        apb.write(GlbPortStall, IsoPortStall);
        stall_model.port_stall = IsoPortStall;
        tracked = '0;
        restart_after_reset(pages, DLY_RD_DQS, 1'b0);
        for (int s = 0; s < num_subch; s++) if (s != OwnerPage && pages[s]) apb.write(page_addr(s, PageCtrl), 32'h1);

        // the held page retrains with its writes held for the whole limit
        submit(HeldPage, MaxRanks'((1 << num_ranks) - 1));
        start = now;
        while (!(vif.phymstr_req[HeldPage] && vif.phymstr_ack[HeldPage] && offered(HeldPage))) begin
          tick();
          if (now - start > 40000) tb_fail("no write of the held page's retrain on offer");
        end
        dly_phy.hold_to_count(HeldPage, IsoPortStall - 1);
        while (dly_phy.hold_on) begin
          tick();
          if (now - start > 40000) tb_fail("retrain hold never reached its count");
        end
        $display("MEETS reset: held %0d cycles after the reset for %0d counted, fenced %b",
                 dly_phy.held, stall_model.count[HeldPage], vif.fenced);
        wait_jobs(MaxSubch'(1 << HeldPage), 1, 200000);
        batch_skip[HeldPage] = 1'b0;
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++) landed[HeldPage][r][n] = 0;
        tracked[HeldPage] = 1'b1;
        set_loop(HeldPage, 64, 0, 0, 1, TrackIntervalMin);
        tracking_on(MaxSubch'(1 << HeldPage), 1'b0);
        start = now;
        while (batches_whole[HeldPage] < 4) begin
          tick();
          if (now - start > 40000) tb_fail("no tracking of the held page after its retrain");
        end
      end

      ticks(4000);
      for (int s = 0; s < num_subch; s++)
        if (pages[s] && s != HeldPage && vif.fenced[s]) tb_fail($sformatf("subch %0d fenced", s));
      for (int s = 0; s < num_subch; s++)
        if (pages[s] && s != HeldPage) begin
          read_field(s, PageFenceCount, data);
          if (data[15:0] != 0) tb_fail($sformatf("subch %0d FENCE_COUNT %0d", s, data[15:0]));
        end
      $display("WINDOWS checked=%0d longest=%0d worst_margin=%0d batches whole %0d,%0d,%0d",
               windows_checked, longest_window_seen, worst_window_margin,
               batches_whole[HeldPage], batches_whole[BehindPage], batches_whole[BystanderPage]);
    endtask

    // Recovery of a tracking page: the controller behaves, the fence clears, and the rest
    // of any move cut by the fence lands on its other ranks in the next windows
    task recover_tracking(int unsigned page);
      longint start;
      int unsigned windows;
      upd_mc[page].mode = MC_GOOD;
      mstr_mc[page].mode = MC_GOOD;
      recover(page, 32'h103);
      start = now;
      while (vif.phyupd_req[page] || !vif.tracking[page]) begin
        tick();
        if (now - start > 20000) tb_fail($sformatf("subch %0d not tracking after recovery", page));
      end
      batch_skip[page] = 1'b0;
      windows = batches_whole[page];
      start = now;
      while (batches_whole[page] < windows + 2) begin
        tick();
        if (now - start > 40000) tb_fail($sformatf("subch %0d closed no window after recovery", page));
      end
    endtask

    // The PHY takes a delay write only in every other cycle, the rate that the costs pay
    // for. One page at QUANTUM 1,016 runs read and write centering on every rank with
    // nothing counted and nothing fenced. Then a write of a fresh job held past
    // PORT_STALL still fences the page, and the port-stall model predicts that fence.
    bit half_rate_on;
    int unsigned gap_refusals;
    int unsigned slice_gap_refusals;
    int unsigned worst_gap_refusals;

    // Writes of the page refused in their first cycle on offer after a cycle with no
    // write on offer, in all and at most in one slice
    task gap_watch();
      bit offered_q;
      bit req_q;
      offered_q = 1'b0;
      req_q = 1'b0;
      while (half_rate_on) begin
        @(posedge vif.clk);
        #3;
        if (vif.phymstr_req[OwnerPage] && !req_q) slice_gap_refusals = 0;
        if (vif.dly_valid && vif.dly_write.subch == OwnerPage && !vif.dly_ready && !offered_q) begin
          gap_refusals++;
          slice_gap_refusals++;
          if (slice_gap_refusals > worst_gap_refusals) worst_gap_refusals = slice_gap_refusals;
        end
        offered_q = vif.dly_valid;
        req_q = vif.phymstr_req[OwnerPage];
      end
    endtask

    task test_costed_rate();
      share_settings_t cfg;
      logic [MaxSubch-1:0] page;
      logic [31:0] data;
      longint start;
      monitor.cycle_budget = 900000;
      page = MaxSubch'(1) << OwnerPage;
      example_setup(EYES_ALL, 1'b0, focus);
      // The read latency sets the phase of each code step's first write against
      // dly_ready_i, so it is drawn from the seed, and the run must show the case.
      plants[OwnerPage].read_latency = urange(10, 16);
      $display("COSTED_RATE read latency %0d", plants[OwnerPage].read_latency);
      stall_model.label = now;
      stall_model.port_stall = ResetPortStall;
      stall_model.fences = fences;
      stall_model.predict_on = 1'b1;
      stall_model.clear_figures();
      apb.write(GlbQuantum, 32'd1016);
      enable_pages(page);
      read_settings(cfg);
      check_rules(cfg, "QUANTUM 1016 outside the rules");

      // dly_ready_i high in every other cycle from here on
      half_rate_on = 1'b1;
      gap_refusals = 0;
      slice_gap_refusals = 0;
      worst_gap_refusals = 0;
      fork
        while (half_rate_on) begin
          @(posedge vif.clk);
          #2;
          if (half_rate_on) dly_ready_force = (dly_ready_force == 1) ? 2 : 1;
        end
        gap_watch();
      join_none
      engine_on("engine enable at QUANTUM 1016");
      wait_clean(page, 100000);
      grant_check.active = 1'b1;
      submit_kinds(OwnerPage, NumKinds'((1 << KIND_RD_CENTER) | (1 << KIND_WR_CENTER)),
                   MaxRanks'((1 << num_ranks) - 1));
      start = now;
      do begin
        ticks(256);
        read_field(OwnerPage, PageJobCount, data);
        if (vif.fenced[OwnerPage])
          tb_fail($sformatf("page fenced at cycle %0d with the delay port at the costed rate, model count %0d",
                            now, stall_model.count[OwnerPage]));
        if (now - start > 600000) tb_fail("job not done at the costed rate");
      end while (data[15:0] == 0);
      half_rate_on = 1'b0;
      ticks(2);
      dly_ready_force = 0;
      $display("COSTED_RATE job done %0d cycles after the submit, model windows %0d, worst count %0d, passes %0d, writes refused after a gap %0d, at most %0d in a slice",
               now - start, stall_model.windows[OwnerPage], stall_model.worst_count[OwnerPage],
               stall_model.passes[OwnerPage], gap_refusals, worst_gap_refusals);
      if (stall_model.worst_count[OwnerPage] != 0)
        tb_fail($sformatf("model counted %0d stall cycles in a window at the costed rate",
                          stall_model.worst_count[OwnerPage]));
      // the case needs more such refusals in one slice than PORT_STALL
      if (worst_gap_refusals <= ResetPortStall)
        tb_fail($sformatf("at most %0d writes refused after a gap in one slice, the case needs more than %0d",
                          worst_gap_refusals, ResetPortStall));
      read_field(OwnerPage, PageError, data);
      if (data[17:0] != 0) tb_fail($sformatf("ERROR 0x%05h after the job", data[17:0]));
      read_field(OwnerPage, PageStatus, data);
      if (data[StFenced] || data[StDirty] || !data[StTrained])
        tb_fail($sformatf("STATUS 0x%08h after the job", data));
      apb.write(page_addr(OwnerPage, PageIrqStatus), 32'h2);

      // a write held past the limit from a transfer of the page's write
      submit(OwnerPage, MaxRanks'(1));
      start = now;
      while (!(vif.phymstr_req[OwnerPage] && vif.phymstr_ack[OwnerPage] && vif.dly_valid &&
               vif.dly_ready && vif.dly_write.subch == OwnerPage)) begin
        tick();
        if (now - start > 100000) tb_fail("no delay write of the fresh job");
      end
      dly_phy.hold(OwnerPage, 0);
      while (!vif.fenced[OwnerPage]) begin
        tick();
        if (now - start > 100000 || dly_phy.held > 4 * ResetPortStall + 64)
          tb_fail($sformatf("page not fenced after %0d held cycles", dly_phy.held));
      end
      ticks(2);
      dly_phy.end_hold();
      $display("COSTED_RATE held write fenced after %0d held cycles, model passes %0d", dly_phy.held,
               stall_model.passes[OwnerPage]);
      if (stall_model.passes[OwnerPage] != 1)
        tb_fail($sformatf("model passed the limit %0d times", stall_model.passes[OwnerPage]));
      check_stall_fence(OwnerPage, 1'b1);
      grant_check.report("costed rate");
    endtask

    // A sequencer write refused once in its turn while the owner's slice and a tracking
    // batch alternate at the port counts two stall cycles, the refused one and the
    // tracking write's cycle after it. Such refusals go on until the port-stall model's
    // count passes PORT_STALL in one slice, and the owner is fenced then and not before.
    bit resubmit_on;

    task test_refused_in_turn();
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      longint start;
      int unsigned refusals;
      int unsigned in_turn;
      int unsigned other_patterns;
      monitor.cycle_budget = BringUpCycles + 500000;
      if (num_subch <= HeldPage) tb_fail("the case needs the default build");
      pages = MaxSubch'((1 << OwnerPage) | (1 << HeldPage));
      stall_start(pages, ResetPortStall);
      apb.write(GlbQuantum, 32'd1016);
      apb.check(GlbQuantum, 32'h0000_0FFF, 32'd1016, "QUANTUM for long owner slices");
      sweep_read_dq();
      aim_and_track(MaxSubch'(1) << HeldPage);
      release_on = 1'b1;
      submit(OwnerPage, MaxRanks'(1));
      submit(OwnerPage, MaxRanks'(1));
      resubmit_on = 1'b1;
      fork
        while (resubmit_on) begin
          apb.read(GlbIrqSummary, data);
          if (data[OwnerPage] && resubmit_on) begin
            apb.write(page_addr(OwnerPage, PageIrqStatus), 32'h2);
            submit(OwnerPage, MaxRanks'(1));
          end
          ticks(64);
        end
      join_none

      refusals = 0;
      in_turn = 0;
      other_patterns = 0;
      start = now;
      while (!vif.fenced[OwnerPage]) begin
        longint count_before;
        longint window;
        int step;
        bit tracking_before;
        bit tracking_after;
        bit transfer_after;
        bit offer_before;
        int unsigned subch_before;

        // the owner's write at the port in a live slice while a batch is open
        while (!(owner_has_room(64) && vif.phyupd_req[HeldPage] && vif.phyupd_ack[HeldPage] &&
                 offered(OwnerPage)) && !vif.fenced[OwnerPage]) begin
          tick();
          if (now - start > 400000) tb_fail("the owner's slice and a batch never met at the port");
        end
        if (vif.fenced[OwnerPage]) break;
        count_before = stall_model.count[OwnerPage];
        window = stall_model.window_start[OwnerPage];
        dly_phy.refuse_in_turn(OwnerPage);

        // the refused cycle and the two after it, as seen at the pins
        step = -1;
        offer_before = vif.dly_valid;
        subch_before = vif.dly_write.subch;
        tracking_before = 1'b0;
        tracking_after = 1'b0;
        transfer_after = 1'b0;
        for (int i = 0; i < 400 && step < 3; i++) begin
          tick();
          if (step >= 0) step++;
          if (step < 0 && vif.dly_valid && vif.dly_write.subch == OwnerPage && !vif.dly_ready) begin
            step = 0;
            tracking_before = offer_before && subch_before == HeldPage;
          end else if (step == 1) begin
            tracking_after = vif.dly_valid && vif.dly_write.subch == HeldPage;
          end else if (step == 2) begin
            transfer_after = vif.dly_valid && vif.dly_write.subch == OwnerPage && vif.dly_ready;
          end
          offer_before = vif.dly_valid;
          subch_before = vif.dly_write.subch;
          if (!vif.phymstr_req[OwnerPage]) break;
        end
        dly_phy.end_hold();
        if (step < 3 || stall_model.window_start[OwnerPage] != window) continue;
        refusals++;
        if (tracking_before && tracking_after && transfer_after) begin
          in_turn++;
          if (stall_model.count[OwnerPage] - count_before != 2)
            tb_fail($sformatf("cycle %0d: a refusal in turn counted %0d by the model, the rule says 2",
                              now, stall_model.count[OwnerPage] - count_before));
        end else begin
          other_patterns++;
        end
        ticks(2);
      end
      resubmit_on = 1'b0;
      ticks(200);
      $display("REFUSED_IN_TURN refusals=%0d in_turn=%0d other=%0d model_count=%0d passes=%0d fence_latency=%0d",
               refusals, in_turn, other_patterns, stall_model.count[OwnerPage],
               stall_model.passes[OwnerPage], fences.latency(OwnerPage));
      if (in_turn == 0) tb_fail("no refusal in turn between two tracking writes");
      if (stall_model.passes[OwnerPage] != 1)
        tb_fail($sformatf("model passed the limit %0d times", stall_model.passes[OwnerPage]));
      check_stall_fence(OwnerPage, 1'b1);
      for (int s = 0; s < num_subch; s++)
        if (s != OwnerPage && vif.fenced[s]) tb_fail($sformatf("subch %0d fenced", s));
      grant_check.report("refused in turn");
    endtask

    task run(string name);
      case (name)
        "stall_held_tracking", "stall_held_owner", "stall_under_back_to_back",
        "stall_under_readback", "stall_meets_ack", "stall_meets_reset", "stall_costed_rate",
        "stall_refused_in_turn": begin
          start_observers();
          fork
            port_watch();
            cut_watch();
          join_none
          case (name)
            "stall_held_tracking": test_iso_stall(ISO_HELD_TRACKING);
            "stall_held_owner": test_iso_stall(ISO_HELD_OWNER);
            "stall_under_back_to_back": test_stall_under(1'b0);
            "stall_under_readback": test_stall_under(1'b1);
            "stall_meets_ack": test_stall_meets(1'b0);
            "stall_costed_rate": test_costed_rate();
            "stall_refused_in_turn": test_refused_in_turn();
            default: test_stall_meets(1'b1);
          endcase
          check_observers();
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
