// Slice limits against tracking traffic, and budget windows straddled by slices

package coc_tb_slices_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;
  import coc_tb_tests_pkg::*;

  // Reading of the specification where it leaves a choice open. The slice limit counts
  // the cycles the PHY-master request is high, so a release in cycle rise + limit - 1
  // leaves the request high for exactly limit cycles. Budget charges cover the cycles in
  // which the request or its acknowledge is high. A PHY-update window ends when its
  // request falls, and the batch of a window granted behind an earlier one starts when
  // the earlier batch has made its last write. Budget windows have no stated origin, so
  // every origin is tried and the test needs one that fits every check.
  localparam int unsigned TrackIntervalMin = 256;

  class tb_slice_tests extends tb_tests;
    longint cyc;

    // owner slices
    int unsigned owner;
    bit owner_watch;
    int unsigned owner_limit;
    longint owner_rise;
    bit owner_req_q;
    int unsigned owner_slices;
    int worst_slice_margin;
    string slice_error;
    longint owner_writes[$];
    longint last_step_offset;
    longint slice_last_step[$];
    longint slice_fall[$];
    longint slice_offset[$];

    // PHY-update windows of the others
    bit upd_req_seen[MaxSubch];
    bit upd_granted[MaxSubch];
    longint upd_grant[MaxSubch];
    longint upd_rise[MaxSubch];
    int unsigned upd_writes[MaxSubch];
    longint last_track_write[MaxSubch];
    longint upd_stalls[MaxSubch];
    bit earlier_open[MaxSubch][MaxSubch];
    dly_stall_rule window_rule;
    int unsigned longest_window;
    int unsigned update_windows;
    string window_error;

    // budget record, one byte of charged subchannels per cycle
    bit budget_on;
    byte unsigned charged[$];
    int unsigned rise_subch[$];
    longint rise_cycle[$];
    longint high_cycles[$];
    longint ack_fall_cycle[$];
    longint wait_from[MaxSubch];
    longint waits[$];
    bit job_active[MaxSubch];
    int unsigned rise_index[MaxSubch];
    bit busy_q[MaxSubch];

    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
      cyc = 0;
      owner_watch = 1'b0;
      budget_on = 1'b0;
      window_rule = new();
    endfunction

    function void clear_windows();
      for (int s = 0; s < MaxSubch; s++) begin
        upd_req_seen[s] = 1'b0;
        upd_granted[s] = 1'b0;
        upd_writes[s] = 0;
        upd_rise[s] = -1;
        last_track_write[s] = -1;
        busy_q[s] = 1'b0;
        for (int p = 0; p < MaxSubch; p++) earlier_open[s][p] = 1'b0;
      end
      longest_window = 0;
      update_windows = 0;
      window_error = "";
      slice_error = "";
      worst_slice_margin = 1 << 30;
      owner_slices = 0;
      owner_req_q = 1'b0;
      last_step_offset = -1;
    endfunction

    // Owner slice against its limit, and the cycle its last code step began
    function void watch_owner();
      bit req;
      bit write_here;
      req = vif.phymstr_req[owner];
      write_here = vif.dly_valid && vif.dly_ready && vif.dly_write.subch == owner &&
                   vif.phymstr_ack[owner];
      if (req && !owner_req_q) begin
        owner_rise = cyc;
        owner_writes.delete();
      end
      if (write_here) owner_writes.push_back(cyc - owner_rise);
      if (!req && owner_req_q) begin
        int margin;
        longint starts[$];
        margin = int'(owner_limit) - int'(cyc - owner_rise);
        owner_slices++;
        if (margin < worst_slice_margin) worst_slice_margin = margin;
        if (margin < 0 && slice_error == "")
          slice_error = $sformatf("cycle %0d: owner request high %0d cycles from its rise at %0d, limit %0d",
                                  cyc, cyc - owner_rise, owner_rise, owner_limit);

        // write groups: the last is the write-back, the one before it the last code step
        foreach (owner_writes[i])
          if (i == 0 || owner_writes[i] - owner_writes[i - 1] > 4) starts.push_back(owner_writes[i]);
        if (starts.size() >= 3) begin
          last_step_offset = starts[starts.size() - 2];
          slice_last_step.push_back(owner_rise + starts[starts.size() - 2]);
          slice_offset.push_back(starts[starts.size() - 2]);
        end else begin
          slice_last_step.push_back(-1);
          slice_offset.push_back(last_step_offset);
        end
        slice_fall.push_back(cyc);
      end
      owner_req_q = req;
    endfunction

    // Each update window against the batch drain bound, in grant order, with its own
    // stall cycles counted by the delay-write rule of the port-stall model
    function void watch_updates();
      for (int s = 0; s < num_subch; s++) begin
        bit req;
        bit ack;
        if (s == owner) continue;
        req = vif.phyupd_req[s];
        ack = vif.phyupd_ack[s];
        if (req && !upd_req_seen[s]) begin
          upd_rise[s] = cyc;
          upd_writes[s] = 0;
        end
        if (req && ack && !upd_granted[s]) begin
          upd_granted[s] = 1'b1;
          upd_grant[s] = cyc;
          upd_stalls[s] = 0;
          for (int p = 0; p < num_subch; p++)
            earlier_open[s][p] = p != s && upd_granted[p] && upd_grant[p] <= cyc &&
                                 (upd_grant[p] < cyc || p < s);
        end
        if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == s && req && ack) begin
          upd_writes[s]++;
          last_track_write[s] = cyc;
        end
        if (upd_granted[s] && req && window_rule.counts[s]) upd_stalls[s]++;
        if (!req && upd_req_seen[s] && upd_granted[s]) begin
          longint start;
          longint bound;
          start = upd_grant[s];
          for (int p = 0; p < num_subch; p++)
            if (earlier_open[s][p] && last_track_write[p] >= upd_grant[p] &&
                last_track_write[p] + 1 > start)
              start = last_track_write[p] + 1;
          bound = 2 * longint'(upd_writes[s]) + num_ranks + 5 + upd_stalls[s];
          update_windows++;
          if (cyc - upd_grant[s] > longest_window) longest_window = cyc - upd_grant[s];
          if (cyc - start > bound && window_error == "")
            window_error = $sformatf("cycle %0d: subch %0d update window granted at %0d, batch start %0d, %0d writes, ended after %0d cycles, bound %0d",
                                     cyc, s, upd_grant[s], start, upd_writes[s], cyc - start,
                                     bound);
          if (upd_writes[s] == 0 && window_error == "")
            window_error = $sformatf("cycle %0d: subch %0d update window granted at %0d carried no write",
                                     cyc, s, upd_grant[s]);
          upd_granted[s] = 1'b0;
        end
        upd_req_seen[s] = req;
      end
    endfunction

    // Budget charges, rises, slice lengths and the waits of active jobs
    function void watch_budget();
      byte unsigned mask;
      mask = 0;
      for (int s = 0; s < num_subch; s++) begin
        bit busy_now;
        busy_now = vif.phymstr_req[s] || vif.phymstr_ack[s];
        if (busy_now) mask |= byte'(1 << s);
        if (vif.phymstr_req[s] && !mstr_req_q_slices(s)) begin
          rise_subch.push_back(s);
          rise_cycle.push_back(charged.size());
          high_cycles.push_back(-1);
          ack_fall_cycle.push_back(-1);
          rise_index[s] = rise_cycle.size() - 1;
          waits.push_back(job_active[s] && wait_from[s] >= 0 ?
                          longint'(charged.size()) - wait_from[s] : -1);
          wait_from[s] = -1;
        end
        if (!vif.phymstr_req[s] && mstr_req_q_slices(s) && rise_index[s] < rise_cycle.size())
          high_cycles[rise_index[s]] = longint'(charged.size()) - rise_cycle[rise_index[s]];
        if (!busy_now && busy_q[s]) begin
          if (rise_index[s] < rise_cycle.size())
            ack_fall_cycle[rise_index[s]] = charged.size();
          if (job_active[s]) wait_from[s] = charged.size();
        end
        busy_q[s] = busy_now;
      end
      charged.push_back(mask);
    endfunction

    bit req_q_slices[MaxSubch];

    function bit mstr_req_q_slices(int unsigned s);
      return req_q_slices[s];
    endfunction

    task slice_watch();
      forever begin
        @(posedge vif.clk);
        #1;
        cyc++;
        if (!vif.block_rst_n) begin
          window_rule.clear();
          continue;
        end
        window_rule.sample(vif.phymstr_req, vif.phymstr_ack, vif.phyupd_req, vif.phyupd_ack,
                           vif.dly_valid, vif.dly_ready, vif.dly_write.subch,
                           stall_model.dropping_now());
        if (owner_watch) begin
          watch_owner();
          watch_updates();
        end
        if (budget_on) watch_budget();
        for (int s = 0; s < num_subch; s++) req_q_slices[s] = vif.phymstr_req[s];
        if (slice_error != "") tb_fail(slice_error);
        if (window_error != "") tb_fail(window_error);
      end
    endtask

    // TRACK_CTRL with the given update interval, a step limit of 1 and no dead band
    function logic [31:0] track_ctrl(longint interval);
      return {16'(interval), 8'h00, 4'd1, 4'd0};
    endfunction

    // One page set up for tracking with a proportional gain alone
    task program_tracking_page(int unsigned s, int unsigned slice_max, int unsigned data_timeout,
                               int unsigned kp, int unsigned interval, logic [31:0] ctrl);
      apb.write(page_addr(s, PageSliceMax), slice_max);
      apb.write(page_addr(s, PageDataTimeout), data_timeout);
      apb.write(page_addr(s, PageTrackGain), {16'h0, 8'd0, 8'(kp)});
      apb.write(page_addr(s, PageTrackCtrl), track_ctrl(interval));
      apb.write(page_addr(s, PageCtrl), ctrl);
    endtask

    // Expected read DQS center of one nibble, from the plant's eyes and the eye rule
    function int dqs_center(int unsigned subch, int unsigned rank, int unsigned nibble);
      bit pass[];
      eye_t eye;
      pass = new[num_codes];
      for (int c = 0; c < int'(num_codes); c++) begin
        pass[c] = 1'b1;
        for (int b = 0; b < BitsPerNibble; b++) begin
          int dq;
          int delta;
          dq = nibble * BitsPerNibble + b;
          delta = circ_diff(c + plants[subch].phy_code(rank, nibble, b, DLY_RD_DQ),
                            plants[subch].eye_center[rank][dq] + plants[subch].drift(nibble),
                            num_codes);
          if (delta < -plants[subch].eye_half[rank][dq] || delta > plants[subch].eye_half[rank][dq])
            pass[c] = 1'b0;
        end
      end
      eye = eye_rule(pass, int'(setup.hyst));
      return eye.empty ? -1 : eye.center;
    endfunction

    // R6: every other subchannel's tracking interval expires in the owner's last code step
    task test_r6_last_step();
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      int code_start[MaxSubch][MaxRanks][MaxNibbles];
      int moves_done[MaxSubch];
      int direction[MaxSubch][MaxNibbles];
      int unsigned rounds;
      int unsigned aligned;
      int unsigned slice_max;
      longint start;
      longint write_time;
      longint interval[MaxSubch];
      int unsigned others;
      int unsigned stagger;
      longint first_request;
      longint last_request;
      string issue;

      monitor.cycle_budget = 600000;
      choose_addresses();
      setup.bursts = 4;
      setup.burst_gap = 16;
      tlm.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
      set_backpressure(100, 100);
      owner = pick_victim();
      focus = owner;
      pages = MaxSubch'((1 << num_subch) - 1);
      // long enough that the seven staggered enables, each a page CTRL write that waits for
      // the setting rules, go in before the owner's last code step
      slice_max = 1400;
      start_run(0);
      if (num_subch < 2) tb_fail("the test needs at least two subchannels");

      // others granted after a fixed latency, so that batches line up
      for (int s = 0; s < num_subch; s++) begin
        upd_mc[s].ack_min = 12;
        upd_mc[s].ack_max = 12;
        mstr_mc[s].ack_min = 6;
        mstr_mc[s].ack_max = 6;
        mstr_mc[s].release_min = 3;
        mstr_mc[s].release_max = 3;
      end

      // bring-up: read DQS trained on every rank of every page, owner without drift
      for (int s = 0; s < num_subch; s++) make_dqs_eyes(s);
      plants[owner].drift_period = 0;
      program_tables(DLY_RD_DQS);
      // SLICE_MIN covers the read DQS table at a data timeout of 48 (300 cycles), and the
      // quantum is past the owner's slice maximum, so that its limit is the slice maximum
      apb.write(GlbQuantum, 32'd400);
      apb.write(GlbSliceMin, 32'd304);
      for (int s = 0; s < num_subch; s++)
        program_tracking_page(s, 4096, 48, 64, TrackIntervalMin, 32'h3);
      apb.write(GlbCtrl, 32'h1);
      wait_clean(pages, 60000);
      for (int s = 0; s < num_subch; s++) submit(s, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(pages, 1, 300000);
      $display("bring-up done at cycle %0d", now);

      // others stop tracking, then aim far off so that every interval gives a move per nibble
      for (int s = 0; s < num_subch; s++) begin
        if (s == owner) continue;
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      ticks(64);
      for (int s = 0; s < num_subch; s++) begin
        if (s == owner) continue;
        plants[s].drift_period = 0;
        moves_done[s] = 0;
        for (int n = 0; n < num_nibbles; n++) begin
          direction[s][n] = plants[s].rng.percent(50) ? 1 : -1;
          plants[s].pd_target[n] = plants[s].phy_code(0, n, 0, DLY_RD_DQS) + direction[s][n] * 40;
          for (int r = 0; r < num_ranks; r++)
            code_start[s][r][n] = plants[s].phy_code(r, n, 0, DLY_RD_DQS);
        end
      end

      // staggered intervals, so that intervals restarted one APB write apart expire together
      // the enables below are page CTRL writes, which wait for the setting rules, so one of
      // them (the owner's, unchanged) sets the stagger
      apb.write(page_addr(owner, PageTrackCtrl), track_ctrl(TrackIntervalMin));
      start = cyc;
      apb.write(page_addr(owner, PageCtrl), 32'h3);
      write_time = cyc - start;
      others = 0;
      for (int s = 0; s < num_subch; s++) if (s != owner) others++;
      stagger = 0;
      for (int s = 0; s < num_subch; s++) begin
        if (s == owner) continue;
        interval[s] = TrackIntervalMin + write_time * (others - 1 - stagger);
        apb.write(page_addr(s, PageTrackCtrl), track_ctrl(interval[s]));
        stagger++;
      end
      $display("APB write takes %0d cycles, intervals from %0d down to %0d", write_time,
               TrackIntervalMin + write_time * (others - 1), TrackIntervalMin);

      // the owner retrains in short slices
      apb.write(page_addr(owner, PageSliceMax), slice_max);
      owner_limit = slice_max;
      clear_windows();
      owner_watch = 1'b1;
      submit(owner, MaxRanks'((1 << num_ranks) - 1));

      rounds = 0;
      aligned = 0;
      start = now;
      while (rounds < 24) begin
        int unsigned slice_index;
        longint enable_at;
        longint enable_cycle[MaxSubch];
        bit done[MaxSubch];
        bit all_done;
        bit all_aligned;
        longint round_start;

        // wait for the next owner rise with a calibrated last step
        while (!(vif.phymstr_req[owner] && owner_req_q && last_step_offset > 0)) begin
          tick();
          if (now - start > 400000) tb_fail("owner job stalled");
          if (owner_slices > 0 && !vif.phymstr_req[owner] && cyc - slice_fall[$] > 3000) break;
        end
        if (!vif.phymstr_req[owner]) break;
        slice_index = owner_slices;
        // slices come in a pattern of two lengths, so the one two back predicts this one
        enable_at = owner_rise + ((owner_slices >= 2) ? slice_offset[owner_slices - 2] :
                                  last_step_offset) + urange(0, 8) - TrackIntervalMin -
                    write_time * (others - 1);
        if (cyc >= enable_at) begin
          while (vif.phymstr_req[owner]) tick();
          continue;
        end
        while (cyc < enable_at) tick();

        // every other interval restarts here and expires in the last step
        round_start = cyc;
        for (int s = 0; s < num_subch; s++) begin
          done[s] = (s == owner);
          enable_cycle[s] = -1;
          if (s == owner) continue;
          apb.write(page_addr(s, PageCtrl), 32'h3);
          enable_cycle[s] = cyc;
          upd_rise[s] = -1;
        end

        // each stops again once its move has landed on every nibble and rank
        do begin
          tick();
          all_done = 1'b1;
          for (int s = 0; s < num_subch; s++) begin
            bit moved;
            if (done[s]) continue;
            moved = 1'b1;
            for (int n = 0; n < num_nibbles; n++)
              for (int r = 0; r < num_ranks; r++)
                if (plants[s].phy_code(r, n, 0, DLY_RD_DQS) !=
                    (code_start[s][r][n] + direction[s][n] * (moves_done[s] + 1) +
                     int'(num_codes)) % int'(num_codes))
                  moved = 1'b0;
            if ((moved && !vif.phyupd_req[s]) || cyc - round_start > 1200) begin
              apb.write(page_addr(s, PageCtrl), 32'h1);
              done[s] = 1'b1;
              if (moved) moves_done[s]++;
            end
            all_done &= done[s];
          end
        end while (!all_done);

        // did every request rise inside the owner's last step
        while (owner_slices == slice_index) tick();
        // the requests follow one expiry in the order of the serial PI datapath
        first_request = -1;
        last_request = -1;
        for (int s = 0; s < num_subch; s++) begin
          if (s == owner) continue;
          if (first_request < 0 || upd_rise[s] < first_request) first_request = upd_rise[s];
          if (upd_rise[s] > last_request) last_request = upd_rise[s];
        end
        all_aligned = first_request >= 0 && slice_last_step[slice_index] >= 0 &&
                      first_request >= slice_last_step[slice_index] &&
                      first_request <= slice_fall[slice_index] &&
                      last_request - first_request <= longint'(num_nibbles + 2) * (others - 1);
        if (all_aligned) aligned++;
        $display("round %0d: owner slice %0d last step at +%0d, fall at +%0d, update requests at %s",
                 rounds, slice_index, slice_last_step[slice_index] - round_start,
                 slice_fall[slice_index] - round_start, request_offsets(round_start));
        rounds++;
      end
      $display("%0d rounds, %0d with every other update request rising in the owner's last code step",
               rounds, aligned);

      // the owner's job ends, its centers are right
      wait_jobs(MaxSubch'(1 << owner), 2, 400000);
      owner_watch = 1'b0;
      ticks(200);
      issue = "";
      for (int r = 0; r < num_ranks; r++) begin
        for (int n = 0; n < num_nibbles; n++) begin
          int expected;
          expected = dqs_center(owner, r, n);
          apb.read(shadow_addr(owner, r, n, 8), data);
          if (expected < 0 || plants[owner].phy_code(r, n, 0, DLY_RD_DQS) != expected ||
              data[7:0] != 8'(expected) || !data[8])
            if (issue == "")
              issue = $sformatf("owner rank %0d nibble %0d: read DQS PHY %0d shadow 0x%03h, expected %0d",
                                r, n, plants[owner].phy_code(r, n, 0, DLY_RD_DQS), data[8:0],
                                expected);
        end
      end

      // every move landed once per round, on every rank, in the PHY and the shadow
      for (int s = 0; s < num_subch; s++) begin
        if (s == owner) continue;
        if (moves_done[s] != int'(rounds) && issue == "")
          issue = $sformatf("subch %0d: moves landed in %0d of %0d rounds", s, moves_done[s],
                            rounds);
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++) begin
            apb.read(shadow_addr(s, r, n, 8), data);
            if (int'(data[7:0]) != plants[s].phy_code(r, n, 0, DLY_RD_DQS) && issue == "")
              issue = $sformatf("subch %0d rank %0d nibble %0d: shadow read DQS %0d, PHY %0d", s,
                                r, n, data[7:0], plants[s].phy_code(r, n, 0, DLY_RD_DQS));
          end
        read_field(s, PageRefusalCount, data);
        if (data[15:0] != 0 && issue == "")
          issue = $sformatf("subch %0d: %0d update refusals", s, data[15:0]);
      end

      $display("owner subch %0d: %0d slices, limit %0d, worst slice margin %0d cycles",
               owner, owner_slices, owner_limit, worst_slice_margin);
      $display("%0d update windows, longest %0d cycles from grant to request fall, single-batch bound %0d",
               update_windows, longest_window, 2 * num_nibbles * num_ranks + num_ranks + 5);
      if (issue != "") tb_fail(issue);
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
      if (rounds < 8) tb_fail($sformatf("only %0d rounds before the owner's job ended", rounds));
      if (aligned * 2 < rounds)
        tb_fail($sformatf("expiries met the owner's last code step in %0d of %0d rounds",
                          aligned, rounds));
    endtask

    function string request_offsets(longint origin);
      string text;
      text = "";
      for (int s = 0; s < num_subch; s++)
        if (s != owner) text = {text, $sformatf(" +%0d", upd_rise[s] - origin)};
      return text;
    endfunction

    // R7: slices straddling budget-window boundaries under a binding budget
    task test_budget_straddle();
      logic [MaxSubch-1:0] pages;
      logic [31:0] data;
      int unsigned users;
      longint window;
      longint budget;
      longint slice_max;
      longint ack_timeout;
      longint release_timeout;
      longint release_allow;
      longint reserve;
      longint slice_min;
      longint response_window;
      longint grant_bound;
      longint record_end;
      longint prefix[][MaxSubch];
      int fitting[$];
      int chosen;
      longint worst_occupancy;
      int worst_window_subch;
      int straddles;
      int budget_limited;
      longint longest_wait;

      monitor.cycle_budget = 500000;
      choose_addresses();
      set_backpressure(100, 100);
      focus = 0;
      users = (num_subch < 4) ? num_subch : 4;
      pages = MaxSubch'((1 << users) - 1);
      window = 3700;
      budget = 1300;
      slice_max = 1500;
      ack_timeout = 400;
      release_timeout = 200;
      release_allow = 64;
      // covers the read-centering table at a data timeout of 128 (440 cycles)
      slice_min = 448;
      response_window = 8;
      // the budget kept back at a grant: the longer of the allowance and the release
      // timeout, and the overrun margin at the reset port-stall limit of 16
      reserve = ((release_timeout > release_allow) ? release_timeout : release_allow) + 16 + 16;
      grant_bound = longint'(num_subch - 1) *
                    (slice_max + ack_timeout + release_timeout + response_window + 64);
      start_run(0);
      grant_check_start();
      for (int s = 0; s < num_subch; s++) begin
        mstr_mc[s].ack_min = 250;
        mstr_mc[s].ack_max = 350;
      end
      for (int s = 0; s < users; s++) make_plain_eyes(s);
      program_tables(DLY_RD_DQ);
      apb.write(GlbBudgetWindow, 32'(window));
      apb.write(GlbSliceMin, 32'(slice_min));
      apb.write(GlbReleaseAllow, 32'(release_allow));
      apb.write(GlbQuantum, 32'd400);
      for (int s = 0; s < users; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'(slice_max));
        apb.write(page_addr(s, PageBudget), 32'(budget));
        apb.write(page_addr(s, PageMstrTimeout), {4'h0, 12'(release_timeout), 4'h0,
                                                  12'(ack_timeout)});
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageIrqEnable), 32'h2);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      apb.write(GlbCtrl, 32'h1);
      wait_clean(pages, 80000);
      grant_check.active = 1'b1;

      // continuous retraining, each job resubmitted as it ends
      for (int s = 0; s < MaxSubch; s++) begin
        job_active[s] = 1'b0;
        wait_from[s] = -1;
        rise_index[s] = 0;
        busy_q[s] = vif.phymstr_req[s] || vif.phymstr_ack[s];
        req_q_slices[s] = vif.phymstr_req[s];
      end
      budget_on = 1'b1;
      for (int s = 0; s < users; s++) begin
        submit(s, MaxRanks'(1));
        job_active[s] = 1'b1;
        if (wait_from[s] < 0 && !busy_q[s]) wait_from[s] = charged.size();
      end
      while (charged.size() < 150000) begin
        apb.read(GlbIrqSummary, data);
        for (int s = 0; s < users; s++) begin
          if (data[s]) begin
            job_active[s] = 1'b0;
            apb.write(page_addr(s, PageIrqStatus), 32'h2);
            submit(s, MaxRanks'(1));
            job_active[s] = 1'b1;
            if (!busy_q[s]) wait_from[s] = charged.size();
          end
        end
        if (vif.fenced != '0) tb_fail($sformatf("fenced %b", vif.fenced));
        ticks(32);
      end
      budget_on = 1'b0;
      record_end = charged.size();
      grant_check.report("budget");

      // charges per subchannel as prefix sums
      prefix = new[record_end + 1];
      for (int s = 0; s < MaxSubch; s++) prefix[0][s] = 0;
      for (longint t = 0; t < record_end; t++)
        for (int s = 0; s < MaxSubch; s++)
          prefix[t + 1][s] = prefix[t][s] + ((charged[t] >> s) & 1);

      // origins of the budget windows that fit every check
      for (int phase = 0; phase < int'(window); phase++)
        if (budget_issue(phase, prefix, record_end, window, budget, slice_max, reserve,
                         ack_timeout + slice_min + reserve) == "")
          fitting.push_back(phase);
      chosen = (fitting.size() != 0) ? fitting[0] : 0;

      // figures at the chosen origin
      worst_occupancy = 0;
      worst_window_subch = 0;
      for (longint first = chosen - window; first < record_end; first += window)
        for (int s = 0; s < users; s++)
          if (charged_in(prefix, record_end, first, window, s) > worst_occupancy) begin
            worst_occupancy = charged_in(prefix, record_end, first, window, s);
            worst_window_subch = s;
          end
      straddles = 0;
      budget_limited = 0;
      longest_wait = 0;
      foreach (rise_cycle[i]) begin
        longint rise;
        longint finish;
        longint window_start;
        longint left;
        rise = rise_cycle[i];
        finish = ack_fall_cycle[i];
        window_start = window_first(rise - 1, chosen, window);
        left = budget_left_at(prefix, i, chosen, window, budget);
        if (finish > 0 && window_first(finish - 1, chosen, window) != window_first(rise, chosen, window))
          straddles++;
        if (left - reserve < slice_max) budget_limited++;
        if (waits[i] >= 0) begin
          longint waited;
          waited = rise - ((rise - waits[i] > window_start) ? rise - waits[i] : window_start);
          if (waited > longest_wait) longest_wait = waited;
        end
      end

      $display("%0d slices of %0d subchannels over %0d cycles, budget %0d per %0d-cycle window",
               rise_cycle.size(), users, record_end, budget, window);
      $display("%0d window origins fit every check, first %0d", fitting.size(), chosen);
      $display("worst window occupancy %0d of %0d (subch %0d), %0d slices straddled a boundary, %0d limited by the budget",
               worst_occupancy, budget, worst_window_subch, straddles, budget_limited);
      $display("longest wait with budget left %0d cycles, bound %0d", longest_wait, grant_bound);
      if (fitting.size() == 0)
        tb_fail({"no budget window origin fits: ",
                 budget_issue(0, prefix, record_end, window, budget, slice_max, reserve,
                              ack_timeout + slice_min + reserve)});
      if (straddles < 5) tb_fail($sformatf("only %0d slices straddled a window boundary", straddles));
      if (budget_limited < 5) tb_fail($sformatf("only %0d slices limited by the budget", budget_limited));
      if (longest_wait > grant_bound)
        tb_fail($sformatf("a subchannel with budget left waited %0d cycles, bound %0d",
                          longest_wait, grant_bound));
    endtask

    // Cycles of subchannel s charged in the budget window that starts at `first`, within
    // the record
    function longint charged_in(ref longint prefix[][MaxSubch], input longint record_end,
                                input longint first, input longint window, input int s);
      longint lo;
      longint hi;
      lo = (first < 0) ? 0 : first;
      hi = (first + window > record_end) ? record_end : first + window;
      return prefix[hi][s] - prefix[lo][s];
    endfunction

    // Budget left in the cycle before the request rise of slice i
    function longint budget_left_at(ref longint prefix[][MaxSubch], input int i,
                                    input longint phase, input longint window,
                                    input longint budget);
      longint rise;
      longint window_start;
      rise = rise_cycle[i];
      window_start = window_first(rise - 1, phase, window);
      return budget - (prefix[rise - 1][rise_subch[i]] -
                       prefix[(window_start < 0) ? 0 : window_start][rise_subch[i]]);
    endfunction

    function longint window_first(longint t, longint phase, longint window);
      longint k;
      k = (t - phase >= 0) ? (t - phase) / window : -((phase - t + window - 1) / window);
      return phase + k * window;
    endfunction

    // First broken rule for one origin of the budget windows, empty when all hold
    function string budget_issue(int phase, ref longint prefix[][MaxSubch],
                                 input longint record_end, input longint window,
                                 input longint budget, input longint slice_max,
                                 input longint reserve, input longint needed);
      for (longint first = phase - window; first < record_end; first += window)
        for (int s = 0; s < num_subch; s++)
          if (charged_in(prefix, record_end, first, window, s) > budget)
            return $sformatf("origin %0d: subch %0d charged %0d cycles in the window from %0d, budget %0d",
                             phase, s, charged_in(prefix, record_end, first, window, s), first,
                             budget);
      foreach (rise_cycle[i]) begin
        longint left;
        longint limit;
        if (rise_cycle[i] < 1) continue;
        left = budget_left_at(prefix, i, phase, window, budget);
        if (left < needed)
          return $sformatf("origin %0d: subch %0d request rose at %0d with %0d budget left, eligibility needs %0d",
                           phase, rise_subch[i], rise_cycle[i], left, needed);
        limit = (left - reserve < slice_max) ? left - reserve : slice_max;
        if (high_cycles[i] > limit)
          return $sformatf("origin %0d: subch %0d request rose at %0d and stayed high %0d cycles, limit %0d",
                           phase, rise_subch[i], rise_cycle[i], high_cycles[i], limit);
      end
      return "";
    endfunction

    task run(string name);
      case (name)
        "r6_last_step", "budget_straddle": begin
          start_observers();
          fork
            slice_watch();
          join_none
          if (name == "r6_last_step") test_r6_last_step();
          else test_budget_straddle();
          check_observers();
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
