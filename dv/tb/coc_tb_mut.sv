// Cases that catch the mutants of the table, and resets with a window open

package coc_tb_mut_pkg;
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

  class tb_mut_tests extends tb_regs_tests;
    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
    endfunction

    // The PHY keeps its codes through a reset, so the cleanup windows after it
    // must leave every code of every subchannel as it was
    task test_reset_keeps_codes();
      logic [7:0] held[MaxSubch][MaxRanks][MaxNibbles][BitsPerNibble][NumFields];
      logic [MaxSubch-1:0] all_pages;
      monitor.cycle_budget = 200000;
      choose_addresses();
      set_backpressure(90, 90);
      all_pages = MaxSubch'((1 << num_subch) - 1);
      start_run(0);

      // codes left in the PHY from before the reset
      for (int s = 0; s < num_subch; s++)
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++)
            for (int b = 0; b < BitsPerNibble; b++)
              for (int f = 0; f < NumFields; f++) begin
                held[s][r][n][b][f] = 8'(urange(1, num_codes - 1));
                plants[s].code[r][n][b][f] = held[s][r][n][b][f];
                plants[s].code_written[r][n][b][f] = 1'b1;
              end

      program_tables(DLY_RD_DQ);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd1024);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      enable_engine();
      wait_first_windows(all_pages, 60000);
      ticks(100);

      for (int s = 0; s < num_subch; s++) begin
        if (cleanup_issue(s) != "") tb_fail(cleanup_issue(s));
        if (monitor.first_window_writes[s] != 0)
          tb_fail($sformatf("subch %0d: %0d delay writes in the first window after reset", s,
                            monitor.first_window_writes[s]));
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++)
            for (int b = 0; b < BitsPerNibble; b++)
              for (int f = 0; f < NumFields; f++)
                if (plants[s].code[r][n][b][f] != held[s][r][n][b][f])
                  tb_fail($sformatf("subch %0d rank %0d nibble %0d bit %0d %s: PHY code %0d after the cleanup, %0d before",
                                    s, r, n, b, dly_field_e'(f), plants[s].code[r][n][b][f],
                                    held[s][r][n][b][f]));
        check_untouched(s, 0);
      end
      $display("every PHY code kept through the reset and the cleanup windows");
    endtask

    // Pages and tables after a reset: one tracking subchannel, read DQS training
    task tracking_page(int unsigned subch);
      program_tables(DLY_RD_DQS);
      for (int s = 0; s < num_subch; s++) begin
        if (s == subch) begin
          program_tracking_page(s, 1024, 128, 16, TrackInterval, 32'h3);
        end else begin
          apb.write(page_addr(s, PageCtrl), 32'h0);
        end
      end
      enable_engine();
      wait_clean(MaxSubch'(1 << subch), 60000);
    endtask

    // A reset of a few cycles, after which the controller still holds the
    // acknowledge that the cut window raised. Nothing may fence and no request
    // may rise until the acknowledge is low.
    task short_reset(int unsigned subch, bit update);
      longint start;
      bit held_high;
      vif.rst_n <= 1'b0;
      ticks(urange(1, 4));
      vif.rst_n <= 1'b1;
      tick();
      held_high = 1'b0;
      start = now;
      while (vif.phymstr_ack[subch] || vif.phyupd_ack[subch]) begin
        held_high = 1'b1;
        if (vif.phymstr_req[subch] || vif.phyupd_req[subch])
          tb_fail($sformatf("cycle %0d: request of subch %0d while the acknowledge of the cut window is high",
                            now, subch));
        if (now - start > 1000) tb_fail("controller model still acknowledging 1000 cycles after reset");
        tick();
      end
      if (!held_high)
        tb_fail($sformatf("%s acknowledge low when the reset ended, the case was not reached",
                          update ? "PHY-update" : "PHY-master"));
      $display("%s acknowledge fell %0d cycles after a short reset", update ? "PHY-update" : "PHY-master",
               now - start);
      ticks(200);
      if (vif.fenced[subch]) tb_fail($sformatf("subch %0d fenced by a short reset", subch));
      wait_init_done();
      for (int s = 0; s < num_subch; s++) begin
        logic [31:0] data;
        read_field(s, PageError, data);
        if (data[17:0] != 0)
          tb_fail($sformatf("subch %0d ERROR 0x%05h after a short reset", s, data[17:0]));
      end
    endtask

    task wait_window(int unsigned subch, bit update, int unsigned limit);
      longint start;
      start = now;
      while (update ? !(vif.phyupd_req[subch] && vif.phyupd_ack[subch]) :
                      !(vif.phymstr_req[subch] && vif.phymstr_ack[subch])) begin
        tick();
        if (now - start > limit)
          tb_fail($sformatf("no %s window of subch %0d within %0d cycles",
                            update ? "PHY-update" : "PHY-master", subch, limit));
      end
    endtask

    // Short resets inside a PHY-master window and inside a PHY-update window,
    // with the controller releasing slowly, then training and tracking as usual
    task test_reset_ack_held();
      int unsigned victim;
      int unsigned rises;
      int unsigned updates;
      longint start;
      monitor.cycle_budget = 800000;
      begin_victim_run(90, 90, victim);
      make_dqs_eyes(victim);
      // An acknowledge held across a reset meets the reset release timeout of 32, which
      // no register write can raise in time, and a later release fences by design.
      mstr_mc[victim].release_min = 24;
      mstr_mc[victim].release_max = 30;
      upd_mc[victim].release_min = 24;
      upd_mc[victim].release_max = 30;

      // reset inside the second window of a job
      tracking_page(victim);
      rises = mstr_rise_count[victim];
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      start = now;
      while (mstr_rise_count[victim] < rises + 2) begin
        tick();
        if (now - start > 60000) tb_fail("no second window of the job");
      end
      wait_window(victim, 1'b0, 4000);
      ticks(urange(8, 120));
      if (!vif.phymstr_ack[victim]) tb_fail("PHY-master window closed before the reset");
      $display("reset at cycle %0d in a PHY-master window of subch %0d", now, victim);
      short_reset(victim, 1'b0);

      // train again, then reset inside a tracking window
      tracking_page(victim);
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(MaxSubch'(1 << victim), 1, 200000);
      wait_window(victim, 1'b1, 200000);
      ticks(urange(1, 3));
      if (!vif.phyupd_ack[victim]) tb_fail("PHY-update window closed before the reset");
      $display("reset at cycle %0d in a PHY-update window of subch %0d", now, victim);
      short_reset(victim, 1'b1);

      // normal operation afterwards: a job, then tracking windows opening and closing
      tracking_page(victim);
      tlm.job_begin(victim);
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      wait_jobs(MaxSubch'(1 << victim), 1, 200000);
      updates = upd_mc[victim].releases;
      start = now;
      while (upd_mc[victim].releases < updates + 2) begin
        tick();
        if (now - start > 200000) tb_fail("fewer than two tracking windows after the resets");
      end
      ticks(200);
      for (int s = 0; s < num_subch; s++) check_untouched(s, s == victim ? 1 : 0);
      $display("job and %0d tracking windows after two short resets, no fence",
               upd_mc[victim].releases - updates);
    endtask

    // A job submitted after recovery from a lost window starts afresh, even
    // though the job that lost the window had swept part of its codes
    task test_recover_fresh_job();
      logic [31:0] data;
      longint start;
      int unsigned victim;
      int unsigned rises;
      monitor.cycle_budget = 400000;
      choose_addresses();
      set_backpressure(urange(60, 95), urange(60, 95));
      victim = pick_victim();
      focus = victim;
      start_run(0);
      for (int s = 0; s < num_subch; s++) make_plain_eyes(s);
      program_tables(DLY_RD_DQ);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd1024);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageRecoverTime), 32'd64);
        apb.write(page_addr(s, PageCtrl), 32'h1);
      end
      enable_engine();
      wait_clean(MaxSubch'((1 << num_subch) - 1), 60000);

      // the first job loses its window in its third slice, in the middle of the sweep
      drop_in_slice(victim, 3, "first", rises);

      // the eyes move while the subchannel is fenced, and the engine is held off
      // so that the new job is queued before the first grant after recovery
      make_plain_eyes(victim);
      apb.write(GlbCtrl, 32'h0);
      recover(victim);
      read_field(victim, PageJobCount, data);
      tlm.job_begin(victim);
      submit(victim, MaxRanks'(1));
      enable_engine();
      wait_jobs(MaxSubch'(1 << victim), data[15:0] + 1, 200000);
      $display("job after recovery done at cycle %0d, %0d windows since the fence", now,
               mstr_rise_count[victim] - rises);
      ticks(200);
      read_field(victim, PageStatus, data);
      if (data[StDirty] || data[StFenced] || !data[StTrained])
        tb_fail($sformatf("status 0x%08h after the job", data));
      check_commits(victim, 0, '0);
      report_misses("read centering after recovery");
    endtask

    // The window is lost at every offset in turn after the last read of a
    // sweep, so one of the losses lands while the sweep is handing its finish
    // to the eye. The recovery window afterwards must end normally, because a
    // lost window leaves nothing of itself in the shared engine.
    task test_lost_at_finish();
      logic [31:0] data;
      longint start;
      int unsigned victim;
      int unsigned reads;
      int unsigned last_read;
      int unsigned hits;
      monitor.cycle_budget = 2000000;
      choose_addresses();
      set_backpressure(100, 100);
      victim = pick_victim();
      focus = victim;
      last_read = num_codes * setup.bursts;
      start_run(0);
      make_plain_eyes(victim);
      program_tables(DLY_RD_DQ);
      apb.write(page_addr(victim, PageSliceMax), 32'd4096);
      apb.write(page_addr(victim, PageDataTimeout), 32'd128);
      apb.write(page_addr(victim, PageRecoverTime), 32'd16);
      apb.write(page_addr(victim, PageCtrl), 32'h1);
      for (int s = 0; s < num_subch; s++) if (s != victim) apb.write(page_addr(s, PageCtrl), 32'h0);
      enable_engine();
      wait_clean(MaxSubch'(1 << victim), 60000);

      hits = 0;
      for (int offset = 8; offset <= 40; offset++) begin
        submit(victim, MaxRanks'(1));
        reads = 0;
        start = now;
        while (reads < last_read) begin
          if (vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == victim && vif.cmd.kind == CMD_RD)
            reads++;
          tick();
          if (now - start > 100000) tb_fail($sformatf("%0d of %0d sweep reads", reads, last_read));
        end
        ticks(offset);
        if (!(vif.phymstr_req[victim] && vif.phymstr_ack[victim])) continue;
        hits++;
        drop_mstr_ack(victim);

        // recovery and its cleanup window
        apb.write(page_addr(victim, PageCtrl), 32'h101);
        start = now;
        do begin
          ticks(32);
          read_field(victim, PageStatus, data);
          if (now - start > 20000)
            tb_fail($sformatf("offset %0d: status 0x%08h 20000 cycles after the recover write",
                              offset, data));
        end while (data[StDirty] || data[StFenced]);
      end
      if (hits < 8) tb_fail($sformatf("window lost after the last read in %0d runs only", hits));
      $display("window lost %0d to 40 cycles after the last read of a sweep, %0d runs, every recovery clean",
               8, hits);
    endtask

    task run(string name);
      case (name)
        "reset_keeps_codes", "reset_ack_held", "recover_fresh_job", "lost_at_finish": begin
          start_observers();
          case (name)
            "reset_keeps_codes": test_reset_keeps_codes();
            "reset_ack_held": test_reset_ack_held();
            "lost_at_finish": test_lost_at_finish();
            default: test_recover_fresh_job();
          endcase
          check_observers();
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
