// Training kinds, accuracy and paired commits

package coc_tb_train_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;
  import coc_tb_tests_pkg::*;
  import coc_tb_slices_pkg::*;

  // Readings of the specification where it leaves a choice open. Reads of a write-first
  // code step use the columns of its writes, both counted from column zero. The plant
  // returns read data with every gate sample, and a gate code passes when a strict
  // majority of its samples are one, as leveling feedback does. A committed code that
  // differs from the model fails the test, while a center more than one step from the
  // plant's truth only counts against the 99% accuracy target.
  localparam int unsigned AccuracyPercent = 99;

  // S3 drift at the ramp of the tracking target, and a page budget that spreads the job
  // over several budget windows so that the drift adds up during it
  localparam int unsigned S3DriftPeriod = 20000;
  localparam int unsigned S3Budget = 4000;
  localparam int unsigned R1Budget = 16000;

  // The bit without an eye in the fresh-rank tests
  localparam int unsigned FreshBadNibble = 1;
  localparam int unsigned FreshBadBit = 2;

  // Shadow readback slots
  localparam int unsigned SlotRdDq = 0;
  localparam int unsigned SlotWrDq = 4;
  localparam int unsigned SlotRdDqs = 8;
  localparam int unsigned SlotGateCoarse = 9;
  localparam int unsigned SlotGateFine = 10;
  localparam int unsigned SlotWrDqs = 11;
  localparam int unsigned SlotHostVref = 12;

  // Vref rows of the 2D tables, and the Vref both sides start from
  localparam int unsigned VrefFirstRow = 20;
  localparam int unsigned VrefRows = 8;
  localparam int unsigned VrefRowStep = 4;
  localparam int unsigned VrefCodesPerRow = 4;
  localparam int unsigned VrefStart = 32;

  // Page register of the default host Vref, and the kinds and shadow slots of the Vref
  // tables without OP_VREF
  localparam logic [15:0] PageHostVref = 16'h54;
  localparam train_kind_e NoVrefKinds[2] = '{KIND_RD_VREF, KIND_WR_VREF};
  localparam int unsigned VrefKindSlots[10] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12};

  // Fold tie shapes: the best Vref lies between rows 3 and 4, where the tie rule trains
  localparam int FoldBestOffset = 14;
  localparam int FoldTieRow = 3;

  // One delay write of the focus subchannel and the PHY-master window it fell in
  typedef struct {
    longint cycle;
    longint window;
    int unsigned rank;
    int unsigned nibble;
    int unsigned bit_sel;
    dly_field_e field;
    int unsigned code;
    int target;
  } train_write_t;

  class tb_train_tests extends tb_slice_tests;
    train_model train;

    // mode-register table entries of the leveling, gate and Vref tables
    int unsigned wl_enter_index;
    int unsigned wl_exit_index;
    int unsigned gate_enter_index;
    int unsigned gate_exit_index;
    int unsigned vref_index;
    byte unsigned wl_address;
    byte unsigned gate_address;
    byte unsigned vref_address;

    // accuracy against the plant's truth, read (0) and write (1)
    int unsigned centers_checked[2];
    int unsigned centers_near[2];
    string truth_misses[$];
    int unsigned wrapped_count;
    int unsigned short_wrapped_count;

    // delay writes and PHY-master windows of the focus subchannel
    bit train_watch_on;
    longint train_cycle;
    longint train_windows;
    bit train_req_q;
    train_write_t train_writes[$];

    // range of the read DQS tracking error per nibble while a job runs
    bit error_watch_on;
    int error_low[MaxNibbles];
    int error_high[MaxNibbles];

    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
      train_watch_on = 1'b0;
      train_cycle = 0;
      train_windows = 0;
      train_req_q = 1'b0;
      error_watch_on = 1'b0;
      wl_address = 8'd240;
      gate_address = 8'd241;
      vref_address = 8'd242;
    endfunction

    task train_watch();
      forever begin
        @(posedge vif.clk);
        #1;
        train_cycle++;
        if (vif.block_rst_n) begin
          if (vif.phymstr_req[focus] && !train_req_q) train_windows++;
          train_req_q = vif.phymstr_req[focus];
          if (train_watch_on && vif.dly_valid && vif.dly_ready && vif.dly_write.subch == focus &&
              vif.phymstr_req[focus]) begin
            train_write_t write;
            write.cycle = train_cycle;
            write.window = train_windows;
            write.rank = vif.dly_write.rank;
            write.nibble = vif.dly_write.nibble;
            write.bit_sel = vif.dly_write.bit_sel;
            write.field = vif.dly_write.field;
            write.code = vif.dly_write.code;
            write.target = (plants[focus].pd_target[write.nibble] + plants[focus].drift(write.nibble) +
                            int'(num_codes)) % int'(num_codes);
            train_writes.push_back(write);
          end
          if (error_watch_on)
            for (int n = 0; n < num_nibbles; n++) begin
              int error;
              error = plants[focus].dqs_error(n);
              if (error < error_low[n]) error_low[n] = error;
              if (error > error_high[n]) error_high[n] = error;
            end
        end
      end
    endtask

    // Fresh run with the read-centering choices, three samples per code so that a
    // majority is always strict
    task train_start();
      choose_addresses();
      setup.bursts = 3;
      tlm.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
      start_run(0);
      train = new(num_subch, num_ranks, num_nibbles, num_codes);
      train.wl_addr = wl_address;
      train.wl_mask = 8'h02;
      train.gate_addr = gate_address;
      train.gate_mask = 8'h01;
      train.vref_addr = vref_address;
      train.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
      train_tlm = train;
      for (int s = 0; s < num_subch; s++) begin
        plants[s].wl_addr = wl_address;
        plants[s].wl_mask = 8'h02;
        plants[s].gate_addr = gate_address;
        plants[s].gate_mask = 8'h01;
        plants[s].dram_vref_addr = vref_address;
        for (int r = 0; r < num_ranks; r++) begin
          for (int d = 0; d < num_bits; d++) set_eye(s, r, d, 0, int'(num_codes), 1'b0);
          for (int n = 0; n < num_nibbles; n++)
            plants[s].gate_edge[r][n] = int'(num_codes) + int'(num_codes / 2);
        end
      end
      centers_checked = '{0, 0};
      centers_near = '{0, 0};
      truth_misses.delete();
      misses.delete();
      wrapped_count = 0;
      short_wrapped_count = 0;
    endtask

    // Mode-register table and the tables of the four one-dimensional kinds
    task program_train_tables();
      int unsigned free_index[$];
      int unsigned entry;
      tables_begin();
      for (int i = 24; i < 32; i++) if (i != setup.exit_index) free_index.push_back(i);
      wl_enter_index = free_index[0];
      wl_exit_index = free_index[1];
      gate_enter_index = free_index[2];
      gate_exit_index = free_index[3];
      vref_index = free_index[4];
      program_tables(DLY_RD_DQ);
      apb.write(mr_addr(wl_enter_index), {16'h0, 8'h02, wl_address});
      apb.write(mr_addr(wl_exit_index), {16'h0, 8'h00, wl_address});
      apb.write(mr_addr(gate_enter_index), {16'h0, 8'h01, gate_address});
      apb.write(mr_addr(gate_exit_index), {16'h0, 8'h00, gate_address});
      apb.write(mr_addr(vref_index), {16'h0, 8'(VrefStart), vref_address});

      entry = 0;
      write_step(KIND_WR_LEVEL, entry++, step_mrw(wl_enter_index, setup.tmrd));
      write_step(KIND_WR_LEVEL, entry++, step_sweep(DLY_WR_DQS, 1'b0, 1'b0, setup.hyst,
                                                    setup.threshold, setup.bursts,
                                                    setup.burst_gap, setup.settle,
                                                    setup.pattern));
      write_step(KIND_WR_LEVEL, entry++, step_epilogue());
      write_step(KIND_WR_LEVEL, entry++, step_mrw(wl_exit_index, setup.tmrd));
      write_step(KIND_WR_LEVEL, entry++, step_end());

      entry = 0;
      write_step(KIND_RD_GATE, entry++, step_mrw(gate_enter_index, setup.tmrd));
      write_step(KIND_RD_GATE, entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                 setup.trcd));
      write_step(KIND_RD_GATE, entry++, step_sweep(DLY_GATE_COARSE, 1'b0, 1'b0, setup.hyst,
                                                   setup.threshold, setup.bursts,
                                                   setup.burst_gap, setup.settle,
                                                   setup.pattern));
      write_step(KIND_RD_GATE, entry++, step_sweep(DLY_GATE_FINE, 1'b0, 1'b0, setup.hyst,
                                                   setup.threshold, setup.bursts,
                                                   setup.burst_gap, setup.settle,
                                                   setup.pattern));
      write_step(KIND_RD_GATE, entry++, step_epilogue());
      write_step(KIND_RD_GATE, entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
      write_step(KIND_RD_GATE, entry++, step_mrw(gate_exit_index, setup.tmrd));
      write_step(KIND_RD_GATE, entry++, step_end());

      entry = 0;
      write_step(KIND_WR_CENTER, entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                   setup.trcd));
      write_step(KIND_WR_CENTER, entry++, step_sweep(DLY_WR_DQ, 1'b0, 1'b1, setup.hyst,
                                                     setup.threshold, setup.bursts,
                                                     setup.burst_gap, setup.settle,
                                                     setup.pattern));
      write_step(KIND_WR_CENTER, entry++, step_epilogue());
      write_step(KIND_WR_CENTER, entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
      write_step(KIND_WR_CENTER, entry++, step_end());
      tables_end();
    endtask

    task enable_pages(logic [MaxSubch-1:0] pages, logic [31:0] ctrl);
      for (int s = 0; s < num_subch; s++) begin
        apb.write(page_addr(s, PageSliceMax), 32'd1024);
        apb.write(page_addr(s, PageDataTimeout), 32'd128);
        apb.write(page_addr(s, PageIrqEnable), 32'h7);
        apb.write(page_addr(s, PageCtrl), pages[s] ? ctrl : 32'h0);
      end
      enable_engine();
      wait_clean(pages, 60000);
    endtask

    task submit_kinds(int unsigned subch, logic [NumKinds-1:0] kinds,
                      logic [MaxRanks-1:0] ranks);
      apb.write(page_addr(subch, PageJobInitial), {20'h0, ranks, 1'b0, kinds});
    endtask

    function logic [MaxRanks-1:0] all_ranks();
      return MaxRanks'((1 << num_ranks) - 1);
    endfunction

    // Write eyes like the read ones: centers skewed per bit by up to 1 UI from a base of
    // each rank, widths 0.3 to 0.6 UI, against write DQ plus write DQS
    function void set_write_eye(int unsigned subch, int unsigned rank, int unsigned dq,
                                int center, int half, bit jitter);
      plants[subch].wr_eye_center[rank][dq] = ((center % int'(num_codes)) + int'(num_codes)) %
                                              int'(num_codes);
      plants[subch].wr_eye_half[rank][dq] = half;
      plants[subch].wr_eye_jitter[rank][dq] = jitter;
    endfunction

    function void make_write_eyes(int unsigned subch, bit wrapped);
      for (int r = 0; r < num_ranks; r++) begin
        int base;
        int dqs;
        base = int'(urange(max_half() + 2, num_codes - 3 - max_half() - ui_codes));
        for (int d = 0; d < num_bits; d++) begin
          int half;
          int part;
          dqs = plants[subch].phy_code(r, d / BitsPerNibble, 0, DLY_WR_DQS);
          half = int'(urange(min_half(), max_half()));
          part = int'(urange(1, setup.hyst - 1));
          if (!wrapped)
            set_write_eye(subch, r, d, dqs + base + int'(urange(0, ui_codes)), half, 1'b1);
          else
            case ((d + r) % 3)
              0: set_write_eye(subch, r, d, dqs + int'(urange(0, ui_codes)) - int'(ui_codes / 2),
                               half, 1'b1);
              1: set_write_eye(subch, r, d, dqs + part - 1 - half, half, 1'b0);
              default: set_write_eye(subch, r, d, dqs + int'(num_codes) - part + half, half, 1'b0);
            endcase
        end
      end
    endfunction

    // True center of a DQ in code terms, from the plant's eye and the DQS code it rides on
    function int true_dq_center(dly_field_e field, int unsigned subch, int unsigned rank,
                                int unsigned dq);
      int nibble;
      nibble = dq / BitsPerNibble;
      if (field == DLY_WR_DQ)
        return ((plants[subch].wr_eye_center[rank][dq] -
                 plants[subch].phy_code(rank, nibble, 0, DLY_WR_DQS)) % int'(num_codes) +
                int'(num_codes)) % int'(num_codes);
      return ((plants[subch].eye_center[rank][dq] + plants[subch].drift(nibble) -
               plants[subch].phy_code(rank, nibble, 0, DLY_RD_DQS)) % int'(num_codes) +
              int'(num_codes)) % int'(num_codes);
    endfunction

    function void truth_miss(string what);
      truth_misses.push_back(what);
    endfunction

    // Committed DQ codes of one rank against the model, the shadow, the PHY and the truth.
    // Kept bits must hold their earlier commit.
    task check_dq(dly_field_e field, int unsigned subch, int unsigned rank,
                  logic [MaxBits-1:0] kept, int unsigned old_codes[MaxBits],
                  int unsigned tolerance = 1, logic [MaxBits-1:0] skip = '0);
      int unsigned field_index;
      int unsigned slot_base;
      string name;
      field_index = (field == DLY_WR_DQ) ? 1 : 0;
      slot_base = (field == DLY_WR_DQ) ? SlotWrDq : SlotRdDq;
      name = (field == DLY_WR_DQ) ? "write" : "read";
      for (int d = 0; d < num_bits; d++) begin
        logic [31:0] data;
        eye_t eye;
        string issue;
        int expected;
        int phy;
        int truth;
        int unsigned nibble;
        int unsigned bit_index;
        if (skip[d]) continue;
        nibble = d / BitsPerNibble;
        bit_index = d % BitsPerNibble;
        apb.read(shadow_addr(subch, rank, nibble, slot_base + bit_index), data);
        phy = plants[subch].phy_code(rank, nibble, bit_index, field);
        if (kept[d]) begin
          expected = int'(old_codes[d]);
        end else begin
          eye = train.predict_dq(field, subch, rank, d, issue);
          if (issue != "" || eye.empty) begin
            misses.push_back($sformatf("%s subch %0d rank %0d dq %0d: no model center, %s passes %s",
                                       name, subch, rank, d, issue,
                                       train.dq_string(field, subch, rank, d)));
            continue;
          end
          expected = eye.center;
          if (eye.start + eye.width > int'(num_codes)) begin
            int above;
            above = int'(num_codes) - eye.start;
            wrapped_count++;
            if (above < int'(setup.hyst) || eye.width - above < int'(setup.hyst))
              short_wrapped_count++;
          end
        end
        if (data[7:0] != 8'(expected) || !data[8] || phy != expected)
          misses.push_back($sformatf("%s subch %0d rank %0d dq %0d: shadow 0x%03h, PHY %0d, expected %0d (%s) passes %s",
                                     name, subch, rank, d, data[8:0], phy, expected,
                                     kept[d] ? "kept" : "model",
                                     train.dq_string(field, subch, rank, d)));
        if (!kept[d]) begin
          truth = true_dq_center(field, subch, rank, d);
          centers_checked[field_index]++;
          if (circ_dist(int'(data[7:0]), truth, num_codes) <= 1) centers_near[field_index]++;
          if (circ_dist(int'(data[7:0]), truth, num_codes) > int'(tolerance))
            truth_miss($sformatf("%s subch %0d rank %0d dq %0d: center %0d, true center %0d",
                                 name, subch, rank, d, data[7:0], truth));
        end
      end
    endtask

    function void clear_accuracy();
      centers_checked = '{0, 0};
      centers_near = '{0, 0};
      truth_misses.delete();
    endfunction

    // The accuracy figure in one parseable line per field, and the truth misses as a list
    function void report_accuracy(string what, bit enforce);
      for (int f = 0; f < 2; f++) begin
        real percent;
        string field_name;
        if (centers_checked[f] == 0) continue;
        field_name = (f == 1) ? "write" : "read";
        percent = 100.0 * real'(centers_near[f]) / real'(centers_checked[f]);
        $display("ACCURACY test=%s field=%s centers=%0d within_one_step=%0d percent=%0.2f target=%0d",
                 what, field_name, centers_checked[f], centers_near[f], percent,
                 AccuracyPercent);
        if (enforce && centers_near[f] * 100 < centers_checked[f] * AccuracyPercent)
          misses.push_back($sformatf("%s centers: %0d of %0d within one step, target %0d%%",
                                     (f == 1) ? "write" : "read", centers_near[f],
                                     centers_checked[f], AccuracyPercent));
      end
      if (truth_misses.size() != 0) begin
        $display("%0d centers more than one step from the true center:", truth_misses.size());
        foreach (truth_misses[i]) $display("  MISS %s", truth_misses[i]);
      end
    endfunction

    // Every subchannel other than the listed ones kept its pages quiet
    task check_others(logic [MaxSubch-1:0] busy_pages, int unsigned jobs);
      for (int s = 0; s < num_subch; s++)
        check_untouched(s, busy_pages[s] ? jobs : 0);
      if (train.stray != 0)
        tb_fail($sformatf("%0d returned bursts or samples with no command outstanding",
                          train.stray));
    endtask

    task read_codes(int unsigned subch, int unsigned slot_base, int unsigned count,
                    output int unsigned codes[MaxRanks][MaxBits]);
      logic [31:0] data;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          for (int b = 0; b < count; b++) begin
            apb.read(shadow_addr(subch, r, n, slot_base + b), data);
            codes[r][n * BitsPerNibble + b] = data[7:0];
          end
    endtask

    // Committed write DQS of one rank against the leveling model. Dead nibbles keep their
    // earlier code.
    task check_wl(int unsigned subch, int unsigned rank, logic [MaxNibbles-1:0] dead,
                  int unsigned old_codes[MaxNibbles]);
      if (plants[subch].wl_samples == 0) misses.push_back("no leveling feedback was ever sampled");
      for (int n = 0; n < num_nibbles; n++) begin
        logic [31:0] data;
        eye_t eye;
        string issue;
        int expected;
        int phy;
        apb.read(shadow_addr(subch, rank, n, SlotWrDqs), data);
        phy = plants[subch].phy_code(rank, n, 0, DLY_WR_DQS);
        if (dead[n]) begin
          expected = int'(old_codes[n]);
        end else begin
          eye = train.predict_wl(subch, rank, n, issue);
          if (issue != "" || eye.empty) begin
            misses.push_back($sformatf("leveling subch %0d rank %0d nibble %0d: no model edge, %s feedback %s",
                                       subch, rank, n, issue, train.wl_string(subch, rank, n)));
            continue;
          end
          expected = eye.start;
          if (circ_dist(expected, plants[subch].wl_edge[rank][n], num_codes) > 1)
            misses.push_back($sformatf("leveling subch %0d rank %0d nibble %0d: edge %0d, true edge %0d",
                                       subch, rank, n, expected,
                                       plants[subch].wl_edge[rank][n]));
        end
        if (data[7:0] != 8'(expected) || !data[8] || phy != expected)
          misses.push_back($sformatf("leveling subch %0d rank %0d nibble %0d: shadow 0x%03h, PHY %0d, expected %0d (%s) feedback %s",
                                     subch, rank, n, data[8:0], phy, expected,
                                     dead[n] ? "kept" : "model", train.wl_string(subch, rank, n)));
      end
    endtask

    task read_nibble_codes(int unsigned subch, int unsigned slot,
                           output int unsigned codes[MaxRanks][MaxNibbles]);
      logic [31:0] data;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          apb.read(shadow_addr(subch, r, n, slot), data);
          codes[r][n] = data[7:0];
        end
    endtask

    task wait_fence(int unsigned subch, int unsigned limit);
      longint start;
      longint latency;
      start = now;
      while (!vif.fenced[subch]) begin
        tick();
        if (now - start > limit) tb_fail($sformatf("no fence within %0d cycles of the job", limit));
      end
      latency = fences.latency(subch);
      $display("fenced %0d cycles after the acknowledge fell, %0d cycles after the submit",
               latency, now - start);
      if (latency < 1 || latency > 1 + FenceFlagLatency)
        tb_fail($sformatf("fence flag %0d cycles after the acknowledge fell, expected 1 to %0d",
                          latency, 1 + FenceFlagLatency));
    endtask

    // The model's fault record must be the one the test planted
    task check_model_fault(err_cause_e planted_cause, int unsigned planted_nibble,
                           int unsigned planted_bit, bit found, err_cause_e cause,
                           int unsigned nibble, int unsigned bit_index);
      $display("model fault: found %0d, %s nibble %0d bit %0d", found, cause.name(), nibble,
               bit_index);
      if (!found || cause != planted_cause || nibble != planted_nibble ||
          bit_index != planted_bit)
        tb_fail($sformatf("model predicts %s nibble %0d bit %0d (found %0d), planted %s nibble %0d bit %0d",
                          cause.name(), nibble, bit_index, found, planted_cause.name(),
                          planted_nibble, planted_bit));
    endtask

    // Page of a subchannel that failed one job after completing jobs_done
    task check_failed_page(int unsigned subch, err_cause_e cause, train_kind_e kind,
                           int unsigned nibble, int unsigned bit_index,
                           int unsigned jobs_done);
      logic [31:0] data;
      check_fence(subch, cause);
      read_field(subch, PageError, data);
      if (data[17:0] != 18'(1 << cause))
        tb_fail($sformatf("ERROR 0x%05h, expected only cause %s", data[17:0], cause.name()));
      read_field(subch, PageErrorInfo, data);
      if (data[17:0] != expected_error_info(cause, kind, 0, nibble, bit_index))
        tb_fail($sformatf("ERROR_INFO 0x%05h, expected 0x%05h", data[17:0],
                          expected_error_info(cause, kind, 0, nibble, bit_index)));
      read_field(subch, PageJobCount, data);
      if (data[15:0] != 16'(jobs_done))
        tb_fail($sformatf("job count %0d, %0d jobs completed and one failed", data[15:0],
                          jobs_done));
      read_field(subch, PageStatus, data);
      if (data[StBusy] || data[StDirty])
        tb_fail($sformatf("status 0x%08h after restore and epilogue in the window", data));
      for (int b = 0; b < 32; b++)
        if (plants[subch].bank_open[0][b]) tb_fail($sformatf("bank %0d of rank 0 left open", b));
      if (plants[subch].in_wl(0)) tb_fail("rank 0 left in write-leveling mode");
    endtask

    // Write centering on one subchannel, every rank
    task test_wr_center(bit wrapped);
      int unsigned victim;
      int unsigned none[MaxBits];
      monitor.cycle_budget = 1500000;
      train_start();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      focus = victim;
      make_write_eyes(victim, wrapped);
      program_train_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_WR_CENTER), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      ticks(200);
      $display("write centering of subch %0d done at cycle %0d", victim, now);
      foreach (none[d]) none[d] = 0;
      for (int r = 0; r < num_ranks; r++) check_dq(DLY_WR_DQ, victim, r, '0, none);
      $display("%0d write eyes wrapped past code zero, %0d of them by fewer than H codes on one side",
               wrapped_count, short_wrapped_count);
      if (wrapped && short_wrapped_count == 0)
        misses.push_back("no measured write eye wrapped by fewer than H codes on one side");
      check_others(MaxSubch'(1 << victim), 1);
      report_accuracy(wrapped ? "wr_center_wrap" : "wr_center", 1'b1);
      report_misses(wrapped ? "wrapped write centering" : "write centering");
    endtask

    // Read and write centering on every subchannel and rank at once
    task test_accuracy();
      logic [MaxSubch-1:0] pages;
      logic [MaxRanks-1:0] ranks;
      int unsigned none[MaxBits];
      monitor.cycle_budget = 4000000;
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      focus = 0;
      pages = MaxSubch'((1 << num_subch) - 1);
      for (int s = 0; s < num_subch; s++) begin
        make_plain_eyes(s);
        make_write_eyes(s, 1'b0);
      end
      program_train_tables();
      enable_pages(pages, 32'h1);
      // the first and the last rank, which are both ranks of the default build, so that
      // the maximum build stays near a minute
      ranks = MaxRanks'(1 | (1 << (num_ranks - 1)));
      train.clear();
      for (int s = 0; s < num_subch; s++)
        submit_kinds(s, NumKinds'((1 << KIND_RD_CENTER) | (1 << KIND_WR_CENTER)), ranks);
      wait_jobs(pages, 1, 3500000);
      ticks(200);
      $display("read and write centering of %0d subchannels done at cycle %0d", num_subch, now);
      foreach (none[d]) none[d] = 0;
      for (int s = 0; s < num_subch; s++)
        for (int r = 0; r < num_ranks; r++) begin
          if (!ranks[r]) continue;
          check_dq(DLY_RD_DQ, s, r, '0, none);
          check_dq(DLY_WR_DQ, s, r, '0, none);
        end
      check_others(pages, 1);
      report_accuracy("train_accuracy", 1'b1);
      report_misses("training accuracy");
    endtask

    // One write DQ with no passing region while its nibble passes, beside a healthy job
    task test_empty_bit_wr();
      err_cause_e cause;
      int unsigned model_nibble;
      int unsigned model_bit;
      int unsigned victim;
      int unsigned bystander;
      int unsigned bad_nibble;
      int unsigned bad_bit;
      int unsigned shift;
      int unsigned none[MaxBits];
      int unsigned old_codes[MaxRanks][MaxBits];
      logic [MaxBits-1:0] kept;
      logic [MaxSubch-1:0] pages;
      monitor.cycle_budget = 2000000;
      train_start();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      bystander = (victim + 1) % num_subch;
      focus = victim;
      pages = MaxSubch'((1 << num_subch) - 1);
      for (int s = 0; s < num_subch; s++) make_write_eyes(s, 1'b0);
      program_train_tables();
      enable_pages(pages, 32'h1);

      // a first job commits every write DQ of every rank
      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_WR_CENTER), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      foreach (none[d]) none[d] = 0;
      for (int r = 0; r < num_ranks; r++) check_dq(DLY_WR_DQ, victim, r, '0, none);
      report_misses("first write-centering job");
      read_codes(victim, SlotWrDq, BitsPerNibble, old_codes);
      apb.write(page_addr(victim, PageIrqStatus), 32'h7);

      // rank 0 loses one bit's write eye, every other write eye moves a few codes
      bad_nibble = urange(0, num_nibbles - 1);
      bad_bit = urange(0, BitsPerNibble - 1);
      shift = urange(2, 4);
      for (int r = 0; r < num_ranks; r++)
        for (int d = 0; d < num_bits; d++)
          plants[victim].wr_eye_center[r][d] = (plants[victim].wr_eye_center[r][d] + shift) %
                                               num_codes;
      set_write_eye(victim, 0, bad_nibble * BitsPerNibble + bad_bit, 0, -1, 1'b0);
      kept = '0;
      kept[bad_nibble * BitsPerNibble + bad_bit] = 1'b1;
      $display("victim subch %0d rank 0 nibble %0d bit %0d has no write eye, eyes moved by %0d, bystander subch %0d",
               victim, bad_nibble, bad_bit, shift, bystander);

      train.clear();
      fences.predict(victim, ERR_EMPTY_EYE, REF_MSTR_ACK_FALL, 0);
      submit_kinds(victim, NumKinds'(1 << KIND_WR_CENTER), all_ranks());
      if (bystander != victim)
        submit_kinds(bystander, NumKinds'(1 << KIND_WR_CENTER), all_ranks());
      wait_fence(victim, 800000);
      if (bystander != victim) wait_jobs(MaxSubch'(1 << bystander), 1, 800000);
      ticks(2000);

      check_model_fault(ERR_EMPTY_EYE, bad_nibble, bad_bit,
                        train.predict_dq_fault(DLY_WR_DQ, victim, 0, cause, model_nibble, model_bit),
                        cause, model_nibble, model_bit);
      check_failed_page(victim, cause, KIND_WR_CENTER, model_nibble, model_bit, 1);
      check_dq(DLY_WR_DQ, victim, 0, kept, old_codes[0]);
      for (int r = 1; r < num_ranks; r++) check_dq(DLY_WR_DQ, victim, r, '1, old_codes[r]);
      if (bystander != victim) begin
        for (int r = 0; r < num_ranks; r++) check_dq(DLY_WR_DQ, bystander, r, '0, none);
        check_untouched(bystander, 1);
      end
      for (int s = 0; s < num_subch; s++)
        if (s != victim && s != bystander) check_untouched(s, 0);
      report_accuracy("empty_bit_wr", 1'b1);
      report_misses("empty write eye");
    endtask

    // A recorded write of the focus subchannel that belongs to a sweep step: it lies in a
    // run of consecutive writes that gives one code to every bit of the field on the rank
    function bit in_sweep_step(int unsigned index);
      train_write_t write;
      write = train_writes[index];
      for (int first = int'(index) - int'(num_bits) + 1; first <= int'(index); first++) begin
        logic [MaxBits-1:0] seen;
        bit whole;
        if (first < 0 || first + int'(num_bits) > int'(train_writes.size())) continue;
        seen = '0;
        whole = 1'b1;
        for (int i = first; i < first + int'(num_bits); i++) begin
          train_write_t other;
          other = train_writes[i];
          if (other.rank != write.rank || other.field != write.field ||
              other.code != write.code || other.window != write.window ||
              seen[other.nibble * BitsPerNibble + other.bit_sel]) begin
            whole = 1'b0;
            break;
          end
          seen[other.nibble * BitsPerNibble + other.bit_sel] = 1'b1;
        end
        if (whole) return 1'b1;
      end
      return 1'b0;
    endfunction

    // One run with one bit of rank 0 passing no code of the swept DQ field. Without an
    // earlier commit the good bits are committed, and the failing bit gets the sweep codes
    // 0 to N-1 and no other write, so it keeps the last scratch code, and its slot reads
    // 0x000. After an earlier job of the rank it keeps its committed code and flag, and
    // every write to it is a sweep step or a write-back of that code.
    task empty_bit_run(dly_field_e field, bit committed_before);
      train_kind_e kind;
      err_cause_e cause;
      logic [31:0] data;
      logic [MaxBits-1:0] kept;
      logic [MaxBits-1:0] skip;
      int unsigned victim;
      int unsigned bad;
      int unsigned slot_base;
      int unsigned model_nibble;
      int unsigned model_bit;
      int unsigned shift;
      int unsigned writes_to_bad;
      int unsigned none[MaxBits];
      int unsigned codes[MaxRanks][MaxBits];
      int unsigned old_codes[MaxBits];
      int held;
      int phy;
      string name;
      kind = (field == DLY_WR_DQ) ? KIND_WR_CENTER : KIND_RD_CENTER;
      slot_base = (field == DLY_WR_DQ) ? SlotWrDq : SlotRdDq;
      if (field == DLY_WR_DQ) name = "write DQ";
      else name = "read DQ";
      if (committed_before) name = {name, ", committed before"};
      else name = {name, ", fresh rank"};
      bad = FreshBadNibble * BitsPerNibble + FreshBadBit;
      train_start();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      focus = victim;
      if (field == DLY_WR_DQ) make_write_eyes(victim, 1'b0);
      else make_plain_eyes(victim);
      program_train_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      foreach (none[d]) none[d] = 0;
      foreach (old_codes[d]) old_codes[d] = 0;

      // the earlier job commits every bit, then every eye moves a few codes
      if (committed_before) begin
        train.clear();
        submit_kinds(victim, NumKinds'(1 << kind), MaxRanks'(1));
        wait_jobs(MaxSubch'(1 << victim), 1, 800000);
        check_dq(field, victim, 0, '0, none);
        report_misses($sformatf("%s: first job", name));
        read_codes(victim, slot_base, BitsPerNibble, codes);
        old_codes = codes[0];
        apb.write(page_addr(victim, PageIrqStatus), 32'hF);
        shift = urange(2, 4);
        for (int d = 0; d < num_bits; d++)
          if (field == DLY_WR_DQ)
            plants[victim].wr_eye_center[0][d] = (plants[victim].wr_eye_center[0][d] + shift) %
                                                 num_codes;
          else
            plants[victim].eye_center[0][d] = (plants[victim].eye_center[0][d] + shift) %
                                              num_codes;
      end

      if (field == DLY_WR_DQ) set_write_eye(victim, 0, bad, 0, -1, 1'b0);
      else set_eye(victim, 0, bad, 0, -1, 1'b0);
      $display("%s: subch %0d rank 0 nibble %0d bit %0d has no eye", name, victim,
               FreshBadNibble, FreshBadBit);
      train.clear();
      train_writes.delete();
      train_watch_on = 1'b1;
      fences.predict(victim, ERR_EMPTY_EYE, REF_MSTR_ACK_FALL, 0);
      submit_kinds(victim, NumKinds'(1 << kind), MaxRanks'(1));
      wait_fence(victim, 800000);
      ticks(2000);
      train_watch_on = 1'b0;

      check_model_fault(ERR_EMPTY_EYE, FreshBadNibble, FreshBadBit,
                        train.predict_dq_fault(field, victim, 0, cause, model_nibble, model_bit),
                        cause, model_nibble, model_bit);
      check_failed_page(victim, cause, kind, model_nibble, model_bit, committed_before ? 1 : 0);

      // the good bits, and a failing bit committed before
      kept = '0;
      skip = '0;
      if (committed_before) kept[bad] = 1'b1;
      else skip[bad] = 1'b1;
      check_dq(field, victim, 0, kept, old_codes, 1, skip);

      // every write to the failing bit is a sweep step or its committed code
      held = -1;
      writes_to_bad = 0;
      foreach (train_writes[i]) begin
        train_write_t write;
        write = train_writes[i];
        if (write.rank != 0 || write.field != field || write.nibble != FreshBadNibble ||
            write.bit_sel != FreshBadBit)
          continue;
        held = int'(write.code);
        if (!committed_before) begin
          if (writes_to_bad >= num_codes)
            misses.push_back($sformatf("%s: cycle %0d, window %0d: write %0d to the failing bit, after its last sweep code, gives it code %0d",
                                       name, write.cycle, write.window, writes_to_bad,
                                       write.code));
          else if (write.code != writes_to_bad || !in_sweep_step(i))
            misses.push_back($sformatf("%s: cycle %0d, window %0d: write %0d to the failing bit gives it code %0d, sweep code %0d expected",
                                       name, write.cycle, write.window, writes_to_bad,
                                       write.code, writes_to_bad));
        end else if (write.code != old_codes[bad] && !in_sweep_step(i)) begin
          misses.push_back($sformatf("%s: cycle %0d, window %0d: the failing bit written code %0d, which is neither a sweep step nor its committed code",
                                     name, write.cycle, write.window, write.code));
        end
        writes_to_bad++;
      end
      apb.read(shadow_addr(victim, 0, FreshBadNibble, slot_base + FreshBadBit), data);
      phy = plants[victim].phy_code(0, FreshBadNibble, FreshBadBit, field);
      $display("%s: %0d writes to the failing bit, the last one code %0d, PHY %0d, shadow slot 0x%03h",
               name, writes_to_bad, held, phy, data[8:0]);
      if (writes_to_bad == 0) misses.push_back($sformatf("%s: the failing bit was never swept", name));
      if (!committed_before) begin
        if (data[8:0] != 9'h000)
          misses.push_back($sformatf("%s: shadow slot of the failing bit reads 0x%03h, not 0x000",
                                     name, data[8:0]));
        if (writes_to_bad != num_codes)
          misses.push_back($sformatf("%s: %0d writes to the failing bit, one per sweep code expected",
                                     name, writes_to_bad));
        if (phy != int'(num_codes) - 1)
          misses.push_back($sformatf("%s: PHY holds %0d for the failing bit, the last sweep code is %0d",
                                     name, phy, num_codes - 1));
      end
      for (int r = 1; r < num_ranks; r++)
        for (int d = 0; d < num_bits; d++) begin
          apb.read(shadow_addr(victim, r, d / BitsPerNibble, slot_base + d % BitsPerNibble), data);
          if (data[8])
            misses.push_back($sformatf("%s: rank %0d dq %0d reads 0x%03h, committed without a job",
                                       name, r, d, data[8:0]));
        end
      report_misses(name);
    endtask

    task test_empty_bit_fresh(dly_field_e field);
      monitor.cycle_budget = 3000000;
      empty_bit_run(field, 1'b0);
      empty_bit_run(field, 1'b1);
    endtask

    // Leveling edges anywhere on the circle, write eyes riding on their nibble's edge
    function void make_wl_plant(int unsigned subch);
      for (int r = 0; r < num_ranks; r++) begin
        int base;
        base = int'(urange(max_half() + 2, num_codes - 3 - max_half() - ui_codes));
        for (int n = 0; n < num_nibbles; n++) begin
          plants[subch].wl_edge[r][n] = int'(urange(0, num_codes - 1));
          for (int b = 0; b < BitsPerNibble; b++)
            set_write_eye(subch, r, n * BitsPerNibble + b,
                          plants[subch].wl_edge[r][n] + base + int'(urange(0, ui_codes)),
                          int'(urange(min_half(), max_half())), 1'b1);
        end
      end
    endfunction

    // Write leveling, then a second leveling after every edge moved: each write DQ of a
    // nibble moves with its write DQS, in the window of the DQS commit and after it (S1)
    task test_wr_level();
      int unsigned victim;
      int unsigned none[MaxBits];
      int unsigned old_dqs[MaxRanks][MaxNibbles];
      int unsigned new_dqs[MaxRanks][MaxNibbles];
      int unsigned old_dq[MaxRanks][MaxBits];
      int unsigned new_dq[MaxRanks][MaxBits];
      int unsigned no_nibbles[MaxNibbles];
      longint last_dqs_cycle;
      int unsigned moved_pairs;
      monitor.cycle_budget = 2500000;
      train_start();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      focus = victim;
      make_wl_plant(victim);
      program_train_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      foreach (none[d]) none[d] = 0;
      foreach (no_nibbles[n]) no_nibbles[n] = 0;

      // leveling then write centering, nothing committed before
      train.clear();
      train_writes.delete();
      train_watch_on = 1'b1;
      submit_kinds(victim, NumKinds'((1 << KIND_WR_LEVEL) | (1 << KIND_WR_CENTER)), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 1000000);
      ticks(200);
      train_watch_on = 1'b0;
      for (int r = 0; r < num_ranks; r++) begin
        check_wl(victim, r, '0, no_nibbles);
        check_dq(DLY_WR_DQ, victim, r, '0, none);
      end
      last_dqs_cycle = -1;
      foreach (train_writes[i])
        if (train_writes[i].field == DLY_WR_DQS) last_dqs_cycle = train_writes[i].cycle;
      foreach (train_writes[i])
        if (train_writes[i].field == DLY_WR_DQ && train_writes[i].cycle < last_dqs_cycle)
          misses.push_back($sformatf("cycle %0d: write DQ written during the first leveling, before any write DQ commit",
                                     train_writes[i].cycle));
      report_misses("leveling and write centering");
      $display("first job: leveling and write centering of %0d ranks checked", num_ranks);

      // every edge moves by 1 to 5 codes, and the write eyes with it
      read_nibble_codes(victim, SlotWrDqs, old_dqs);
      read_codes(victim, SlotWrDq, BitsPerNibble, old_dq);
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int delta;
          delta = int'(urange(1, 5)) * (urange(0, 1) ? 1 : -1);
          plants[victim].wl_edge[r][n] = (plants[victim].wl_edge[r][n] + delta +
                                          int'(num_codes)) % int'(num_codes);
          for (int b = 0; b < BitsPerNibble; b++)
            plants[victim].wr_eye_center[r][n * BitsPerNibble + b] =
                (plants[victim].wr_eye_center[r][n * BitsPerNibble + b] + delta +
                 int'(num_codes)) % int'(num_codes);
        end
      train.clear();
      train_writes.delete();
      train_watch_on = 1'b1;
      submit_kinds(victim, NumKinds'(1 << KIND_WR_LEVEL), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 2, 1000000);
      ticks(200);
      train_watch_on = 1'b0;
      for (int r = 0; r < num_ranks; r++) check_wl(victim, r, '0, no_nibbles);
      read_nibble_codes(victim, SlotWrDqs, new_dqs);
      read_codes(victim, SlotWrDq, BitsPerNibble, new_dq);

      // S1: the pair moves together, in the window of the DQS commit
      moved_pairs = 0;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int move;
          longint dqs_cycle;
          longint dqs_window;
          bit dq_seen[BitsPerNibble];
          move = circ_diff(int'(new_dqs[r][n]), int'(old_dqs[r][n]), num_codes);
          if (move != 0) moved_pairs++;
          dqs_cycle = -1;
          dqs_window = -1;
          foreach (train_writes[i])
            if (train_writes[i].field == DLY_WR_DQS && train_writes[i].rank == r &&
                train_writes[i].nibble == n) begin
              dqs_cycle = train_writes[i].cycle;
              dqs_window = train_writes[i].window;
            end
          foreach (dq_seen[b]) dq_seen[b] = 1'b0;
          foreach (train_writes[i])
            if (train_writes[i].field == DLY_WR_DQ && train_writes[i].rank == r &&
                train_writes[i].nibble == n) begin
              dq_seen[train_writes[i].bit_sel] = 1'b1;
              if (train_writes[i].window != dqs_window || train_writes[i].cycle < dqs_cycle)
                misses.push_back($sformatf("rank %0d nibble %0d: write DQ bit %0d written at cycle %0d in window %0d, write DQS committed at cycle %0d in window %0d",
                                           r, n, train_writes[i].bit_sel, train_writes[i].cycle,
                                           train_writes[i].window, dqs_cycle, dqs_window));
            end
          for (int b = 0; b < BitsPerNibble; b++) begin
            int d;
            int expected;
            d = n * BitsPerNibble + b;
            expected = (int'(old_dq[r][d]) + move + int'(num_codes)) % int'(num_codes);
            if (move != 0 && !dq_seen[b])
              misses.push_back($sformatf("rank %0d nibble %0d: write DQS moved by %0d, write DQ bit %0d never written",
                                         r, n, move, b));
            if (int'(new_dq[r][d]) != expected ||
                plants[victim].phy_code(r, n, b, DLY_WR_DQ) != expected)
              misses.push_back($sformatf("rank %0d dq %0d: write DQ shadow %0d, PHY %0d, expected %0d (%0d moved by %0d)",
                                         r, d, new_dq[r][d],
                                         plants[victim].phy_code(r, n, b, DLY_WR_DQ), expected,
                                         old_dq[r][d], move));
          end
        end
      $display("second leveling: %0d of %0d write DQS codes moved, their write DQ moved with them",
               moved_pairs, num_ranks * num_nibbles);
      if (moved_pairs == 0) misses.push_back("no write DQS moved in the second leveling");
      check_others(MaxSubch'(1 << victim), 2);
      report_misses("write leveling");
    endtask

    // A nibble with no leveling feedback edge fences as a dead lane
    task test_wr_level_dead();
      int unsigned model_nibble;
      int unsigned victim;
      int unsigned bad_nibble;
      int unsigned old_dqs[MaxRanks][MaxNibbles];
      int unsigned no_nibbles[MaxNibbles];
      logic [MaxNibbles-1:0] dead;
      monitor.cycle_budget = 1500000;
      train_start();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      focus = victim;
      make_wl_plant(victim);
      program_train_tables();
      enable_pages(MaxSubch'((1 << num_subch) - 1), 32'h1);
      foreach (no_nibbles[n]) no_nibbles[n] = 0;

      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_WR_LEVEL), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      for (int r = 0; r < num_ranks; r++) check_wl(victim, r, '0, no_nibbles);
      report_misses("first leveling");
      read_nibble_codes(victim, SlotWrDqs, old_dqs);
      apb.write(page_addr(victim, PageIrqStatus), 32'h7);

      bad_nibble = urange(0, num_nibbles - 1);
      plants[victim].wl_dead[0][bad_nibble] = 1'b1;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          plants[victim].wl_edge[r][n] = (plants[victim].wl_edge[r][n] + 3) % num_codes;
      dead = '0;
      dead[bad_nibble] = 1'b1;
      $display("victim subch %0d rank 0 nibble %0d gives no leveling feedback", victim,
               bad_nibble);

      train.clear();
      fences.predict(victim, ERR_DEAD_LANE, REF_MSTR_ACK_FALL, 0);
      submit_kinds(victim, NumKinds'(1 << KIND_WR_LEVEL), all_ranks());
      wait_fence(victim, 800000);
      ticks(2000);
      check_model_fault(ERR_DEAD_LANE, bad_nibble, 0,
                        train.predict_wl_fault(victim, 0, model_nibble), ERR_DEAD_LANE,
                        model_nibble, 0);
      check_failed_page(victim, ERR_DEAD_LANE, KIND_WR_LEVEL, model_nibble, 0, 1);
      check_wl(victim, 0, dead, old_dqs[0]);
      for (int r = 1; r < num_ranks; r++) check_wl(victim, r, '1, old_dqs[r]);
      for (int s = 0; s < num_subch; s++) if (s != victim) check_untouched(s, 0);
      report_misses("dead nibble in write leveling");
    endtask

    // S3: read DQS drifts and tracking follows it while a multi-slice read DQ sweep runs.
    // The DQ sweep is measured relative to DQS, so it must carry no tracking offset.
    task test_s3_dq_drift();
      int unsigned victim;
      int unsigned none[MaxBits];
      int dqs_start[MaxNibbles];
      int largest_move;
      int unsigned tolerance;
      logic [31:0] data;
      monitor.cycle_budget = 3000000;
      train_start();
      set_backpressure(90, 90);
      victim = pick_victim();
      focus = victim;

      // nibble eyes around a shared center, bits skewed by a few codes
      for (int n = 0; n < num_nibbles; n++) begin
        int center;
        center = int'(urange(0, num_codes - 1));
        for (int r = 0; r < num_ranks; r++)
          for (int b = 0; b < BitsPerNibble; b++)
            set_eye(victim, r, n * BitsPerNibble + b, center + int'(urange(0, 6)) - 3,
                    int'(ui_codes / 4), 1'b1);
      end
      program_train_tables();
      program_tables(DLY_RD_DQS);
      enable_pages(MaxSubch'(1 << victim), 32'h1);

      // read DQS committed first, so that tracking may move it
      submit_kinds(victim, NumKinds'(1 << KIND_RD_CENTER), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 400000);

      // drift one step every S3DriftPeriod cycles, the phase detector aimed at the commit
      drift_from_commit(victim);
      program_tables(DLY_RD_DQ);
      apb.write(page_addr(victim, PageTrackGain), {16'h0, 8'd0, 8'd16});
      apb.write(page_addr(victim, PageTrackCtrl), {16'(TrackInterval), 8'h00, 4'd1, 4'd0});
      apb.write(page_addr(victim, PageBudget), S3Budget);
      apb.write(page_addr(victim, PageCtrl), 32'h3);
      ticks(4 * S3DriftPeriod);

      for (int n = 0; n < num_nibbles; n++) begin
        dqs_start[n] = plants[victim].phy_code(0, n, 0, DLY_RD_DQS);
        error_low[n] = plants[victim].dqs_error(n);
        error_high[n] = error_low[n];
      end
      train.clear();
      error_watch_on = 1'b1;
      submit_kinds(victim, NumKinds'(1 << KIND_RD_CENTER), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 2, 2000000);
      error_watch_on = 1'b0;
      tolerance = 1;
      for (int n = 0; n < num_nibbles; n++)
        if (1 + error_high[n] - error_low[n] > tolerance)
          tolerance = 1 + error_high[n] - error_low[n];
      largest_move = 0;
      for (int n = 0; n < num_nibbles; n++) begin
        int move;
        move = circ_dist(plants[victim].phy_code(0, n, 0, DLY_RD_DQS), dqs_start[n], num_codes);
        if (move > largest_move) largest_move = move;
      end
      $display("read DQ sweep done at cycle %0d in %0d windows, read DQS tracked by up to %0d steps meanwhile, worst DQS error now %0d",
               now, mstr_rise_count[victim], largest_move, worst_dqs_error(victim));
      if (largest_move < 3)
        tb_fail($sformatf("read DQS moved only %0d steps during the sweep, too few to show an offset",
                          largest_move));

      // The truth follows the live DQS, so a center measured while tracking was k steps
      // behind lies k steps off the truth at the end. The band is one step plus the spread
      // of the tracking error during the job, and the model check stays exact.
      $display("read DQS tracking error spread during the job %0d steps, truth band %0d steps",
               tolerance - 1, tolerance);
      foreach (none[d]) none[d] = 0;
      for (int r = 0; r < num_ranks; r++)
        check_dq(DLY_RD_DQ, victim, r, '0, none, tolerance);
      check_untouched(victim, 2);
      report_accuracy("s3_dq_drift", 1'b0);
      if (truth_misses.size() != 0)
        misses.push_back($sformatf("%0d centers outside the truth band", truth_misses.size()));
      report_misses("read DQ sweep under DQS drift");
    endtask

    // Gate pairs of one rank against the two-stage model, and against the true edge:
    // exactly on a clean plant, within one step on a noisy one. Dead nibbles keep their pair.
    task check_gate(int unsigned subch, int unsigned rank, logic [MaxNibbles-1:0] dead,
                    int unsigned old_coarse[MaxNibbles], int unsigned old_fine[MaxNibbles],
                    bit exact);
      if (plants[subch].gate_samples == 0) misses.push_back("no gate sample was ever taken");
      for (int n = 0; n < num_nibbles; n++) begin
        logic [31:0] coarse_data;
        logic [31:0] fine_data;
        int coarse_edge;
        int coarse;
        int fine;
        string issue;
        longint position;
        longint truth;
        apb.read(shadow_addr(subch, rank, n, SlotGateCoarse), coarse_data);
        apb.read(shadow_addr(subch, rank, n, SlotGateFine), fine_data);
        if (dead[n]) begin
          coarse = int'(old_coarse[n]);
          fine = int'(old_fine[n]);
        end else if (!train.predict_gate(subch, rank, n, coarse_edge, coarse, fine, issue)) begin
          misses.push_back($sformatf("gate subch %0d rank %0d nibble %0d: no model pair, %s coarse %s",
                                     subch, rank, n, (issue == "") ? "no edge," : issue,
                                     train.gate_string(subch, rank, n, 1'b0, 0, num_codes)));
          continue;
        end
        if (coarse_data[7:0] != 8'(coarse) || fine_data[7:0] != 8'(fine) || !coarse_data[8] ||
            !fine_data[8] || plants[subch].phy_code(rank, n, 0, DLY_GATE_COARSE) != coarse ||
            plants[subch].phy_code(rank, n, 0, DLY_GATE_FINE) != fine)
          misses.push_back($sformatf("gate subch %0d rank %0d nibble %0d: shadow (0x%03h, 0x%03h), PHY (%0d, %0d), expected (%0d, %0d) %s, fine steps %s",
                                     subch, rank, n, coarse_data[8:0], fine_data[8:0],
                                     plants[subch].phy_code(rank, n, 0, DLY_GATE_COARSE),
                                     plants[subch].phy_code(rank, n, 0, DLY_GATE_FINE), coarse,
                                     fine, dead[n] ? "kept" : "model",
                                     dead[n] ? "" : train.gate_string(subch, rank, n, 1'b1,
                                                                      coarse_edge,
                                                                      num_codes +
                                                                      2 * setup.hyst - 1)));
        if (dead[n]) continue;
        position = longint'(coarse) * num_codes + fine;
        truth = plants[subch].gate_edge[rank][n];
        if ((exact && position != truth) || position > truth + 1 || position < truth - 1)
          misses.push_back($sformatf("gate subch %0d rank %0d nibble %0d: pair (%0d, %0d) at %0d, true edge %0d (%0d, %0d)",
                                     subch, rank, n, coarse, fine, position, truth,
                                     truth / num_codes, truth % num_codes));
      end
    endtask

    task read_gate_codes(int unsigned subch, output int unsigned coarse[MaxRanks][MaxNibbles],
                         output int unsigned fine[MaxRanks][MaxNibbles]);
      read_nibble_codes(subch, SlotGateCoarse, coarse);
      read_nibble_codes(subch, SlotGateFine, fine);
    endtask

    // A valid edge lies from N/2 + 1 to (N - H) * N + N/2
    function int gate_edge_pick();
      int coarse;
      coarse = int'(urange(1, num_codes - setup.hyst - 2));
      return coarse * int'(num_codes) + int'(urange(0, num_codes - 1));
    endfunction

    task gate_job(int unsigned subch, int unsigned jobs_before);
      int unsigned near;
      near = 0;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int offset;
          offset = circ_diff(plants[subch].gate_edge[r][n], int'(num_codes / 2), num_codes);
          if (offset <= 0 && offset >= -int'(setup.hyst)) near++;
        end
      $display("gate job %0d at cycle %0d: %0d edges at or up to H codes before a coarse sample point",
               jobs_before + 1, now, near);
      train.clear();
      submit_kinds(subch, NumKinds'(1 << KIND_RD_GATE), all_ranks());
      wait_jobs(MaxSubch'(1 << subch), jobs_before + 1, 800000);
      ticks(200);
    endtask

    // A gate trained, then every edge one cycle away: the search finds the new cycle
    task test_gate_off_cycle();
      int unsigned victim;
      int unsigned no_nibbles[MaxNibbles];
      int unsigned coarse[MaxRanks][MaxNibbles];
      int unsigned fine[MaxRanks][MaxNibbles];
      monitor.cycle_budget = 1500000;
      train_start();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      focus = victim;
      foreach (no_nibbles[n]) no_nibbles[n] = 0;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          plants[victim].gate_edge[r][n] = int'(num_codes) + gate_edge_pick();
      program_train_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      gate_job(victim, 0);
      for (int r = 0; r < num_ranks; r++) check_gate(victim, r, '0, no_nibbles, no_nibbles, 1'b0);
      report_misses("first gate job");
      read_gate_codes(victim, coarse, fine);

      // one cycle later or earlier, inside the valid range
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int position;
          position = plants[victim].gate_edge[r][n];
          if (position / int'(num_codes) >= int'(num_codes) - int'(setup.hyst) - 1 ||
              (position - int'(num_codes) > int'(num_codes / 2) && urange(0, 1) == 1))
            plants[victim].gate_edge[r][n] = position - int'(num_codes);
          else
            plants[victim].gate_edge[r][n] = position + int'(num_codes);
        end
      gate_job(victim, 1);
      for (int r = 0; r < num_ranks; r++) begin
        check_gate(victim, r, '0, no_nibbles, no_nibbles, 1'b0);
        for (int n = 0; n < num_nibbles; n++) begin
          logic [31:0] coarse_data;
          logic [31:0] fine_data;
          longint moved;
          apb.read(shadow_addr(victim, r, n, SlotGateCoarse), coarse_data);
          apb.read(shadow_addr(victim, r, n, SlotGateFine), fine_data);
          moved = longint'(coarse_data[7:0]) * num_codes + fine_data[7:0] -
                  (longint'(coarse[r][n]) * num_codes + fine[r][n]);
          if (moved < 0) moved = -moved;
          if (moved < num_codes - 2 || moved > num_codes + 2)
            misses.push_back($sformatf("gate rank %0d nibble %0d: pair (%0d, %0d) after the edge moved one cycle from (%0d, %0d)",
                                       r, n, coarse_data[7:0], fine_data[7:0], coarse[r][n],
                                       fine[r][n]));
        end
      end
      check_others(MaxSubch'(1 << victim), 2);
      report_misses("gate one cycle off");
    endtask

    // Clean edges at every offset within H + 2 codes of a coarse sample point, within two
    // codes of the fine wrap, and at both ends of the valid range, as many lanes a job as
    // the build has
    task test_gate_offsets();
      int unsigned victim;
      int unsigned no_nibbles[MaxNibbles];
      int offsets[$];
      int sample_coarse;
      int jobs;
      monitor.cycle_budget = 3000000;
      train_start();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      focus = victim;
      foreach (no_nibbles[n]) no_nibbles[n] = 0;
      plants[victim].gate_noise = 1'b0;
      sample_coarse = int'(urange(2, num_codes - setup.hyst - 3));
      for (int o = -int'(setup.hyst) - 2; o <= int'(setup.hyst) + 2; o++)
        offsets.push_back(sample_coarse * int'(num_codes) + int'(num_codes / 2) + o);
      for (int o = -2; o <= 2; o++) offsets.push_back(sample_coarse * int'(num_codes) + o);
      offsets.push_back(int'(num_codes / 2) + 1);
      offsets.push_back((int'(num_codes) - int'(setup.hyst)) * int'(num_codes) +
                        int'(num_codes / 2));
      $display("%0d edges around coarse sample point %0d, fine wrap %0d and the range ends",
               offsets.size(), sample_coarse * num_codes + num_codes / 2,
               sample_coarse * num_codes);
      program_train_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      jobs = 0;
      while (offsets.size() != 0) begin
        for (int r = 0; r < num_ranks; r++)
          for (int n = 0; n < num_nibbles; n++)
            if (offsets.size() != 0) plants[victim].gate_edge[r][n] = offsets.pop_front();
            else plants[victim].gate_edge[r][n] = int'(num_codes) + gate_edge_pick();
        gate_job(victim, jobs);
        jobs++;
        for (int r = 0; r < num_ranks; r++)
          check_gate(victim, r, '0, no_nibbles, no_nibbles, 1'b1);
      end
      $display("%0d gate jobs checked", jobs);
      check_others(MaxSubch'(1 << victim), jobs);
      report_misses("gate edges around a coarse sample point");
    endtask

    // Drop the focus subchannel's PHY-master acknowledge right after a chosen write of a
    // paired commit lands. Each entry of the trigger is one write to see in a row.
    bit pair_armed;
    bit pair_fired;
    bit pair_reset;
    int pair_first_field;
    int pair_phy_before[7];
    train_write_t pair_trigger[$];
    int unsigned pair_matched;
    longint pair_fire_cycle;
    int pair_expect_first;
    int pair_expect_second;

    task pair_watch();
      forever begin
        @(posedge vif.clk);
        #1;
        if (pair_armed && !pair_fired && vif.rst_n && vif.dly_valid && vif.dly_ready &&
            vif.dly_write.subch == focus && vif.phymstr_req[focus]) begin
          train_write_t want;
          want = pair_trigger[pair_matched];
          if (vif.dly_write.rank == want.rank && vif.dly_write.nibble == want.nibble &&
              vif.dly_write.field == want.field && int'(vif.dly_write.code) == int'(want.code) &&
              (want.field != DLY_WR_DQ || vif.dly_write.bit_sel == want.bit_sel)) begin
            pair_matched++;
            pair_first_field = int'(want.field);
          end else if (pair_reset && want.field == DLY_GATE_COARSE &&
                       vif.dly_write.rank == want.rank && vif.dly_write.nibble == want.nibble &&
                       vif.dly_write.field == DLY_GATE_FINE &&
                       int'(vif.dly_write.code) == pair_expect_second) begin
            // the order of a gate pair's two writes is free, so either half can come first
            pair_matched++;
            pair_first_field = int'(DLY_GATE_FINE);
          end else begin
            pair_matched = 0;
          end
          if (pair_matched == pair_trigger.size()) begin
            pair_fired = 1'b1;
            pair_fire_cycle = now;
            if (!pair_reset) begin
              mstr_mc[focus].drop_now = 1'b1;
            end else begin
              // The write transfers at the next edge. The block takes the reset only at the
              // edge after that, so the PHY refuses writes from the next edge on to keep the
              // other half of the pair out.
              vif.rst_n <= 1'b0;
              dly_ready_force = 1;
              pair_phy_before[0] = plants[focus].phy_code(want.rank, want.nibble, 0,
                                                          DLY_GATE_COARSE);
              pair_phy_before[1] = plants[focus].phy_code(want.rank, want.nibble, 0,
                                                          DLY_GATE_FINE);
              pair_phy_before[2] = plants[focus].phy_code(want.rank, want.nibble, 0, DLY_WR_DQS);
              for (int b = 0; b < BitsPerNibble; b++)
                pair_phy_before[3 + b] = plants[focus].phy_code(want.rank, want.nibble, b,
                                                                DLY_WR_DQ);
            end
          end
        end
      end
    endtask

    // Arms the drop on the final coarse code of nibble split, once the model can predict
    // every nibble's pair, so that a sweep step cannot match
    task arm_gate_trigger(int unsigned subch, int unsigned split);
      forever begin
        bit ready;
        int coarse_edge;
        int coarse;
        int fine;
        string issue;
        ticks(8);
        ready = 1'b1;
        for (int n = 0; n < num_nibbles; n++)
          if (!train.predict_gate(subch, 0, n, coarse_edge, coarse, fine, issue)) ready = 1'b0;
        if (ready) begin
          void'(train.predict_gate(subch, 0, split, coarse_edge, coarse, fine, issue));
          pair_expect_first = coarse;
          pair_expect_second = fine;
          pair_trigger.push_back(pair_write(split, DLY_GATE_COARSE, coarse));
          pair_matched = 0;
          pair_armed = 1'b1;
          break;
        end
      end
    endtask

    task arm_level_trigger(int unsigned subch, int unsigned split, int unsigned old_dqs,
                           int unsigned old_dq, bit on_dqs = 1'b0);
      forever begin
        bit ready;
        eye_t eye;
        string issue;
        ticks(8);
        ready = 1'b1;
        for (int n = 0; n < num_nibbles; n++) begin
          eye = train.predict_wl(subch, 0, n, issue);
          if (issue != "") ready = 1'b0;
        end
        if (ready) begin
          eye = train.predict_wl(subch, 0, split, issue);
          pair_expect_first = eye.start;
          pair_expect_second = circ_diff(eye.start, int'(old_dqs), num_codes);
          if (on_dqs)
            pair_trigger.push_back(pair_write(split, DLY_WR_DQS, pair_expect_first));
          else
            pair_trigger.push_back(pair_write(split, DLY_WR_DQ,
                                              (int'(old_dq) + pair_expect_second +
                                               int'(num_codes)) % int'(num_codes), 0));
          pair_matched = 0;
          pair_armed = 1'b1;
          break;
        end
      end
    endtask

    // The lost window fences; a job that completes instead never wrote the trigger
    task wait_pair_fence(int unsigned subch, int unsigned jobs_before, string what);
      logic [31:0] data;
      longint start;
      start = now;
      while (!vif.fenced[subch]) begin
        ticks(16);
        read_field(subch, PageJobCount, data);
        if (data[15:0] >= 16'(jobs_before))
          tb_fail($sformatf("the job completed and the trigger in %s never matched (armed %0d)",
                            what, pair_armed));
        if (now - start > 400000) tb_fail($sformatf("no fence from a window lost in %s", what));
      end
      pair_armed = 1'b0;
    endtask

    function train_write_t pair_write(int unsigned nibble, dly_field_e field, int unsigned code,
                                      int unsigned bit_index = 0);
      train_write_t write;
      write.cycle = 0;
      write.window = 0;
      write.rank = 0;
      write.nibble = nibble;
      write.bit_sel = bit_index;
      write.field = field;
      write.code = code;
      write.target = 0;
      return write;
    endfunction

    // Recover a fenced subchannel and wait for its cleanup window to close
    task recover_and_clean(int unsigned subch);
      longint start;
      int unsigned rises;
      mstr_mc[subch].mode = MC_GOOD;
      upd_mc[subch].mode = MC_GOOD;
      start = now;
      recover(subch);
      rises = mstr_rise_count[subch];
      while (!(mstr_rise_count[subch] > rises && !vif.phymstr_req[subch] &&
               !vif.phymstr_ack[subch])) begin
        tick();
        if (now - start > 60000) tb_fail("no cleanup window after recovery");
      end
    endtask

    // Both halves of every nibble's pair in the PHY equal the shadow
    task check_pair_shadow(int unsigned subch, dly_field_e first, int unsigned first_slot,
                           dly_field_e second, int unsigned second_slot, int unsigned count,
                           string when);
      logic [31:0] data;
      for (int n = 0; n < num_nibbles; n++) begin
        apb.read(shadow_addr(subch, 0, n, first_slot), data);
        if (plants[subch].phy_code(0, n, 0, first) != int'(data[7:0]))
          misses.push_back($sformatf("%s: nibble %0d %s PHY %0d, shadow %0d", when, n,
                                     first.name(), plants[subch].phy_code(0, n, 0, first),
                                     data[7:0]));
        for (int b = 0; b < count; b++) begin
          apb.read(shadow_addr(subch, 0, n, second_slot + b), data);
          if (plants[subch].phy_code(0, n, b, second) != int'(data[7:0]))
            misses.push_back($sformatf("%s: nibble %0d %s bit %0d PHY %0d, shadow %0d", when, n,
                                       second.name(), b, plants[subch].phy_code(0, n, b, second),
                                       data[7:0]));
        end
      end
    endtask

    // A window lost inside a paired commit: gate coarse and fine, then write DQS and the
    // write DQ move. The cleanup after recovery must leave every pair matched in the PHY
    // and the shadow, the split one rolled forward, before the subchannel carries traffic.
    task test_pair_split();
      int unsigned victim;
      int unsigned split;
      int unsigned no_nibbles[MaxNibbles];
      int unsigned old_coarse[MaxRanks][MaxNibbles];
      int unsigned old_fine[MaxRanks][MaxNibbles];
      int unsigned old_dqs[MaxRanks][MaxNibbles];
      int unsigned old_dq[MaxRanks][MaxBits];
      int unsigned new_dqs[MaxRanks][MaxNibbles];
      int unsigned new_dq[MaxRanks][MaxBits];
      int edge_coarse[MaxNibbles];
      int edge_fine[MaxNibbles];
      int unsigned jobs_done;
      longint start;
      logic [31:0] data;
      monitor.cycle_budget = 2500000;
      train_start();
      set_backpressure(100, 100);
      victim = pick_victim();
      focus = victim;
      foreach (no_nibbles[n]) no_nibbles[n] = 0;
      if (num_nibbles < 4) tb_fail("the test needs four nibbles");
      split = urange(2, num_nibbles - 2);
      pair_armed = 1'b0;
      pair_fired = 1'b0;
      fork
        pair_watch();
      join_none

      // gate: clean edges whose fine parts differ, so that no sweep step writes the final
      // pairs of two nibbles in a row and only the commit group matches the trigger
      plants[victim].gate_noise = 1'b0;
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          plants[victim].gate_edge[r][n] = (int'(urange(setup.hyst + 2, num_codes - setup.hyst - 3))) *
                                           int'(num_codes) + 3 + 5 * n;
      make_wl_plant(victim);
      program_train_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      gate_job(victim, 0);
      check_gate(victim, 0, '0, no_nibbles, no_nibbles, 1'b1);
      report_misses("first gate job");
      read_gate_codes(victim, old_coarse, old_fine);

      // every edge moves one cycle and a few codes, the window drops inside the final
      // commit of nibble split, after its coarse code
      for (int n = 0; n < num_nibbles; n++) begin
        int position;
        position = plants[victim].gate_edge[0][n] + int'(num_codes) + 2;
        plants[victim].gate_edge[0][n] = position;
        edge_coarse[n] = position / int'(num_codes);
        edge_fine[n] = position % int'(num_codes);
      end
      fences.predict(victim, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
      train.clear();
      pair_trigger.delete();
      pair_armed = 1'b0;
      pair_fired = 1'b0;
      fork
        arm_gate_trigger(victim, split);
      join_none
      submit_kinds(victim, NumKinds'(1 << KIND_RD_GATE), MaxRanks'(1));
      wait_pair_fence(victim, 2, "the gate commit");
      pair_armed = 1'b0;
      $display("gate: window lost at cycle %0d after the coarse code of nibble %0d, PHY pair (%0d, %0d), new (%0d, %0d), old (%0d, %0d)",
               pair_fire_cycle, split, plants[victim].phy_code(0, split, 0, DLY_GATE_COARSE),
               plants[victim].phy_code(0, split, 0, DLY_GATE_FINE), edge_coarse[split],
               edge_fine[split], old_coarse[0][split], old_fine[0][split]);
      read_field(victim, PageStatus, data);
      if (!data[StDirty]) tb_fail($sformatf("status 0x%08h after the lost window, not dirty", data));
      recover_and_clean(victim);
      check_pair_shadow(victim, DLY_GATE_COARSE, SlotGateCoarse, DLY_GATE_FINE, SlotGateFine, 1,
                        "gate after the cleanup");
      // nibbles up to the split one hold the edge, the later ones their old pair, because
      // nothing is committed between the gate stages
      for (int n = 0; n < num_nibbles; n++) begin
        int coarse;
        int fine;
        int coarse_edge;
        int model_coarse;
        int model_fine;
        string issue;
        coarse = plants[victim].phy_code(0, n, 0, DLY_GATE_COARSE);
        fine = plants[victim].phy_code(0, n, 0, DLY_GATE_FINE);
        void'(train.predict_gate(victim, 0, n, coarse_edge, model_coarse, model_fine, issue));
        if (n <= int'(split) && (coarse != edge_coarse[n] || fine != edge_fine[n]))
          misses.push_back($sformatf("gate nibble %0d: pair (%0d, %0d) after the cleanup, committed pair (%0d, %0d)%s",
                                     n, coarse, fine, edge_coarse[n], edge_fine[n],
                                     (n == int'(split)) ? " rolled forward" : ""));
        if (n > int'(split) && (coarse != int'(old_coarse[0][n]) || fine != int'(old_fine[0][n])))
          misses.push_back($sformatf("gate nibble %0d: pair (%0d, %0d) after the cleanup, old pair (%0d, %0d), coarse edge %0d",
                                     n, coarse, fine, old_coarse[0][n], old_fine[0][n],
                                     coarse_edge));
      end
      read_field(victim, PageStatus, data);
      if (data[StDirty] || data[StFenced]) misses.push_back($sformatf("status 0x%08h after the cleanup", data));
      report_misses("gate pair split by a lost window");
      jobs_done = 1;

      // write leveling: both fields committed, then the window drops after the first write
      // DQ code of nibble split has landed behind its write DQS
      train.clear();
      submit_kinds(victim, NumKinds'((1 << KIND_WR_LEVEL) | (1 << KIND_WR_CENTER)), MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << victim), jobs_done + 1, 800000);
      ticks(200);
      check_wl(victim, 0, '0, no_nibbles);
      report_misses("leveling and write centering");
      read_nibble_codes(victim, SlotWrDqs, old_dqs);
      read_codes(victim, SlotWrDq, BitsPerNibble, old_dq);
      for (int n = 0; n < num_nibbles; n++) begin
        plants[victim].wl_edge[0][n] = (plants[victim].wl_edge[0][n] + 4) % int'(num_codes);
        for (int b = 0; b < BitsPerNibble; b++)
          plants[victim].wr_eye_center[0][n * BitsPerNibble + b] =
              (plants[victim].wr_eye_center[0][n * BitsPerNibble + b] + 4) % int'(num_codes);
      end

      // the DQS commit of nibble split is known once the sweep has measured every code,
      // and the trigger is the first write DQ write of that nibble, the old code plus the move
      fences.predict(victim, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
      train.clear();
      pair_trigger.delete();
      pair_armed = 1'b0;
      pair_fired = 1'b0;
      fork
        arm_level_trigger(victim, split, old_dqs[0][split], old_dq[0][split * BitsPerNibble]);
      join_none
      submit_kinds(victim, NumKinds'(1 << KIND_WR_LEVEL), MaxRanks'(1));
      wait_pair_fence(victim, jobs_done + 2, "the leveling commit");
      pair_armed = 1'b0;
      $display("leveling: window lost at cycle %0d after write DQS %0d and the first write DQ of nibble %0d (move %0d), PHY write DQ %0d %0d %0d %0d",
               pair_fire_cycle, pair_expect_first, split, pair_expect_second,
               plants[victim].phy_code(0, split, 0, DLY_WR_DQ),
               plants[victim].phy_code(0, split, 1, DLY_WR_DQ),
               plants[victim].phy_code(0, split, 2, DLY_WR_DQ),
               plants[victim].phy_code(0, split, 3, DLY_WR_DQ));
      recover_and_clean(victim);
      check_pair_shadow(victim, DLY_WR_DQS, SlotWrDqs, DLY_WR_DQ, SlotWrDq, BitsPerNibble,
                        "leveling after the cleanup");
      read_nibble_codes(victim, SlotWrDqs, new_dqs);
      read_codes(victim, SlotWrDq, BitsPerNibble, new_dq);
      for (int n = 0; n < num_nibbles; n++) begin
        int move;
        move = circ_diff(int'(new_dqs[0][n]), int'(old_dqs[0][n]), num_codes);
        if (n == int'(split) && move != pair_expect_second)
          misses.push_back($sformatf("leveling nibble %0d: write DQS %0d after the cleanup, committed %0d",
                                     n, new_dqs[0][n], pair_expect_first));
        for (int b = 0; b < BitsPerNibble; b++) begin
          int d;
          d = n * BitsPerNibble + b;
          if (circ_diff(int'(new_dq[0][d]), int'(old_dq[0][d]), num_codes) != move)
            misses.push_back($sformatf("leveling nibble %0d: write DQS moved by %0d, write DQ bit %0d by %0d after the cleanup",
                                       n, move, b,
                                       circ_diff(int'(new_dq[0][d]), int'(old_dq[0][d]),
                                                 num_codes)));
        end
      end
      read_field(victim, PageStatus, data);
      if (data[StDirty] || data[StFenced]) misses.push_back($sformatf("status 0x%08h after the cleanup", data));
      report_misses("leveling pair split by a lost window");
    endtask

    function logic [63:0] step_vref(bit dram, int unsigned mr_index, int unsigned wait_cycles);
      logic [63:0] entry;
      entry = '0;
      entry[63:60] = 4'd6;
      entry[49] = dram;
      entry[48:44] = 5'(mr_index);
      entry[43:36] = 8'(VrefFirstRow);
      entry[35:28] = 8'(VrefRows);
      entry[27:24] = 4'(VrefRowStep);
      entry[23:16] = 8'(VrefCodesPerRow);
      entry[15:0] = 16'(wait_cycles);
      return entry;
    endfunction

    // Read Vref 2D with its final deskew, and write Vref 2D
    task program_vref_tables();
      int unsigned entry;
      tables_begin();
      entry = 0;
      write_step(KIND_RD_VREF, entry++, step_mrw(setup.rtm_index, setup.tmrd));
      write_step(KIND_RD_VREF, entry++, step_mrw(setup.pattern_low_index, setup.tmrd));
      write_step(KIND_RD_VREF, entry++, step_mrw(setup.pattern_high_index, setup.tmrd));
      write_step(KIND_RD_VREF, entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                 setup.trcd));
      write_step(KIND_RD_VREF, entry++, step_vref(1'b0, 0, 8));
      write_step(KIND_RD_VREF, entry++, step_sweep(DLY_RD_DQS, 1'b0, 1'b0, setup.hyst,
                                                   setup.threshold, setup.bursts,
                                                   setup.burst_gap, setup.settle,
                                                   setup.pattern));
      write_step(KIND_RD_VREF, entry++, step_sweep(DLY_RD_DQ, 1'b0, 1'b0, setup.hyst,
                                                   setup.threshold, setup.bursts,
                                                   setup.burst_gap, setup.settle,
                                                   setup.pattern));
      write_step(KIND_RD_VREF, entry++, step_epilogue());
      write_step(KIND_RD_VREF, entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
      write_step(KIND_RD_VREF, entry++, step_mrw(setup.exit_index, setup.tmrd));
      write_step(KIND_RD_VREF, entry++, step_end());

      entry = 0;
      write_step(KIND_WR_VREF, entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                 setup.trcd));
      write_step(KIND_WR_VREF, entry++, step_vref(1'b1, vref_index, 8));
      write_step(KIND_WR_VREF, entry++, step_sweep(DLY_WR_DQ, 1'b0, 1'b1, setup.hyst,
                                                   setup.threshold, setup.bursts,
                                                   setup.burst_gap, setup.settle,
                                                   setup.pattern));
      write_step(KIND_WR_VREF, entry++, step_epilogue());
      write_step(KIND_WR_VREF, entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
      write_step(KIND_WR_VREF, entry++, step_end());
      tables_end();
    endtask

    function int vref_of_row(int row, int modulus);
      return (int'(VrefFirstRow) + row * int'(VrefRowStep)) % modulus;
    endfunction

    // Host Vref and read DQS of one rank against the fold model, then the final deskew
    task check_rd_vref(int unsigned subch, int unsigned rank, bit deskew = 1'b1);
      int unsigned none[MaxBits];
      int chosen;
      int rows[MaxNibbles];
      int center[MaxNibbles];
      int side[MaxNibbles];
      string issue;
      foreach (none[d]) none[d] = 0;
      void'(train.fold_rows(0, subch, rank, VrefFirstRow, VrefRows, VrefRowStep,
                            VrefCodesPerRow, 1'b0, none, chosen, rows, center, side, issue));
      if (issue != "") begin
        misses.push_back($sformatf("read Vref subch %0d rank %0d: %s", subch, rank, issue));
        return;
      end
      for (int n = 0; n < num_nibbles; n++) begin
        logic [31:0] vref_data;
        logic [31:0] dqs_data;
        int vref;
        int best;
        if (center[n] < 0) begin
          misses.push_back($sformatf("read Vref subch %0d rank %0d nibble %0d: model region empty",
                                     subch, rank, n));
          continue;
        end
        vref = vref_of_row(rows[n], num_codes);
        best = plants[subch].host_vref_best[rank][n];
        apb.read(shadow_addr(subch, rank, n, SlotHostVref), vref_data);
        apb.read(shadow_addr(subch, rank, n, SlotRdDqs), dqs_data);
        $display("read Vref rank %0d nibble %0d: row %0d Vref %0d (best %0d) read DQS %0d side %0d, committed Vref %0d read DQS %0d",
                 rank, n, rows[n], vref, best, center[n], side[n], vref_data[7:0], dqs_data[7:0]);
        if (vref_data[7:0] != 8'(vref) || !vref_data[8] ||
            plants[subch].phy_code(rank, n, 0, DLY_HOST_VREF) != vref)
          misses.push_back($sformatf("read Vref rank %0d nibble %0d: host Vref shadow 0x%03h, PHY %0d, model %0d",
                                     rank, n, vref_data[8:0],
                                     plants[subch].phy_code(rank, n, 0, DLY_HOST_VREF), vref));
        if (dqs_data[7:0] != 8'(center[n]) || !dqs_data[8] ||
            plants[subch].phy_code(rank, n, 0, DLY_RD_DQS) != center[n])
          misses.push_back($sformatf("read Vref rank %0d nibble %0d: read DQS shadow 0x%03h, PHY %0d, model %0d",
                                     rank, n, dqs_data[8:0],
                                     plants[subch].phy_code(rank, n, 0, DLY_RD_DQS), center[n]));
        if (vref > best + 2 * int'(VrefRowStep) || vref < best - 2 * int'(VrefRowStep))
          misses.push_back($sformatf("read Vref rank %0d nibble %0d: Vref %0d chosen, the plant's best is %0d",
                                     rank, n, vref, best));
      end
      if (deskew) check_dq(DLY_RD_DQ, subch, rank, '0, none);
    endtask

    // Shared DRAM Vref and write DQ of one rank against the fold model
    task check_wr_vref(int unsigned subch, int unsigned rank, int unsigned base[MaxBits]);
      int chosen;
      int rows[MaxNibbles];
      int center[MaxNibbles];
      int side[MaxNibbles];
      int vref;
      int low;
      int high;
      string issue;
      bit found;
      found = train.fold_rows(1, subch, rank, VrefFirstRow, VrefRows, VrefRowStep,
                              VrefCodesPerRow, 1'b1, base, chosen, rows, center, side, issue);
      if (issue != "" || !found) begin
        misses.push_back($sformatf("write Vref subch %0d rank %0d: %s", subch, rank,
                                   (issue == "") ? "model region empty" : issue));
        return;
      end
      vref = vref_of_row(chosen, 256);
      low = 1 << 30;
      high = -1;
      for (int n = 0; n < num_nibbles; n++) begin
        if (plants[subch].dram_vref_best[rank][n] < low) low = plants[subch].dram_vref_best[rank][n];
        if (plants[subch].dram_vref_best[rank][n] > high) high = plants[subch].dram_vref_best[rank][n];
      end
      $display("write Vref rank %0d: row %0d Vref %0d (nibble bests %0d to %0d), DRAM holds %0d",
               rank, chosen, vref, low, high, plants[subch].mr[rank][vref_address]);
      if (int'(plants[subch].mr[rank][vref_address]) != vref)
        misses.push_back($sformatf("write Vref rank %0d: DRAM Vref %0d, model %0d", rank,
                                   plants[subch].mr[rank][vref_address], vref));
      if (vref > high + 2 * int'(VrefRowStep) || vref < low - 2 * int'(VrefRowStep))
        misses.push_back($sformatf("write Vref rank %0d: Vref %0d chosen, nibble bests %0d to %0d",
                                   rank, vref, low, high));
      for (int n = 0; n < num_nibbles; n++)
        for (int b = 0; b < BitsPerNibble; b++) begin
          logic [31:0] data;
          int d;
          int expected;
          d = n * BitsPerNibble + b;
          expected = (int'(base[d]) + center[n] + int'(num_codes / 2)) % int'(num_codes);
          apb.read(shadow_addr(subch, rank, n, SlotWrDq + b), data);
          if (data[7:0] != 8'(expected) || !data[8] ||
              plants[subch].phy_code(rank, n, b, DLY_WR_DQ) != expected)
            misses.push_back($sformatf("write Vref rank %0d dq %0d: shadow 0x%03h, PHY %0d, model %0d (committed %0d, nibble offset %0d)",
                                       rank, d, data[8:0], plants[subch].phy_code(rank, n, b, DLY_WR_DQ),
                                       expected, base[d], center[n]));
        end
    endtask

    // Every eye at least four codes wider than the narrowest, so that the start Vref,
    // up to four settings from the best, leaves the one-dimensional kinds a usable eye
    function void widen_vref_eyes(int unsigned subch);
      int least;
      least = (min_half() + 4 < max_half()) ? min_half() + 4 : max_half();
      for (int r = 0; r < num_ranks; r++)
        for (int d = 0; d < num_bits; d++) begin
          if (plants[subch].eye_half[r][d] < least) plants[subch].eye_half[r][d] = least;
          if (plants[subch].wr_eye_half[r][d] < least) plants[subch].wr_eye_half[r][d] = least;
        end
    endfunction

    // Eyes narrowing away from the best Vref of each rank and nibble, near the start value
    function void make_vref_plant(int unsigned subch);
      widen_vref_eyes(subch);
      plants[subch].vref_model = 1'b1;
      plants[subch].vref_slope = 1;
      plants[subch].host_vref_start = VrefStart;
      for (int r = 0; r < num_ranks; r++) begin
        plants[subch].mr[r][vref_address] = 8'(VrefStart);
        for (int n = 0; n < num_nibbles; n++) begin
          plants[subch].host_vref_best[r][n] = int'(VrefStart) + int'(urange(0, 8)) - 4;
          plants[subch].dram_vref_best[r][n] = int'(VrefStart) + int'(urange(0, 8)) - 4;
        end
      end
    endfunction

    // Read Vref 2D after a read centering: Vref and DQS per nibble, then the deskew
    task test_rd_vref2d();
      int unsigned victim;
      int unsigned none[MaxBits];
      monitor.cycle_budget = 2500000;
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      victim = pick_victim();
      focus = victim;
      make_plain_eyes(victim);
      make_vref_plant(victim);
      program_train_tables();
      program_vref_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      foreach (none[d]) none[d] = 0;

      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_RD_CENTER), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      for (int r = 0; r < num_ranks; r++) check_dq(DLY_RD_DQ, victim, r, '0, none);
      report_misses("read centering before the 2D job");
      clear_accuracy();

      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_RD_VREF), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 2, 2000000);
      ticks(200);
      $display("read Vref 2D done at cycle %0d", now);
      for (int r = 0; r < num_ranks; r++) check_rd_vref(victim, r);
      check_others(MaxSubch'(1 << victim), 2);
      report_accuracy("rd_vref2d", 1'b1);
      report_misses("read Vref 2D");
    endtask

    // Write Vref 2D after a write centering: one DRAM Vref per rank, write DQ per nibble
    task test_wr_vref2d();
      int unsigned victim;
      int unsigned none[MaxBits];
      int unsigned base[MaxRanks][MaxBits];
      monitor.cycle_budget = 2500000;
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      victim = pick_victim();
      focus = victim;
      make_write_eyes(victim, 1'b0);
      make_vref_plant(victim);
      program_train_tables();
      program_vref_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      foreach (none[d]) none[d] = 0;

      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_WR_CENTER), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      for (int r = 0; r < num_ranks; r++) begin
        check_dq(DLY_WR_DQ, victim, r, '0, none);
        for (int d = 0; d < num_bits; d++) begin
          eye_t eye;
          string issue;
          eye = train.predict_dq(DLY_WR_DQ, victim, r, d, issue);
          base[r][d] = eye.center;
        end
      end
      report_misses("write centering before the 2D job");

      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_WR_VREF), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 2, 2000000);
      ticks(200);
      $display("write Vref 2D done at cycle %0d", now);
      for (int r = 0; r < num_ranks; r++) check_wr_vref(victim, r, base[r]);
      check_others(MaxSubch'(1 << victim), 2);
      report_misses("write Vref 2D");
    endtask

    // Vref rows of every nibble of the focus subchannel: the same best Vref on both sides,
    // the given half width at it and no jitter, so that each row's composite interval has
    // exactly the width the shape asks for
    function void make_fold_shape(int unsigned subch, int half, int unsigned slope);
      plants[subch].vref_model = 1'b1;
      plants[subch].vref_slope = slope;
      plants[subch].eye_trim = 1;
      for (int r = 0; r < num_ranks; r++)
        for (int d = 0; d < num_bits; d++) begin
          plants[subch].eye_half[r][d] = half;
          plants[subch].eye_jitter[r][d] = 1'b0;
          plants[subch].wr_eye_half[r][d] = half;
          plants[subch].wr_eye_jitter[r][d] = 1'b0;
        end
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          plants[subch].host_vref_best[r][n] = int'(VrefFirstRow) + FoldBestOffset;
          plants[subch].dram_vref_best[r][n] = int'(VrefFirstRow) + FoldBestOffset;
        end
    endfunction

    // The fold model's row for every nibble of every rank must be the middle row the tie
    // rule gives for these shapes, so that the test shows the rule and not only agreement
    task check_fold_row(bit write_kind, int unsigned subch, int unsigned base[MaxRanks][MaxBits],
                        string shape);
      for (int r = 0; r < num_ranks; r++) begin
        int chosen;
        int rows[MaxNibbles];
        int center[MaxNibbles];
        int side[MaxNibbles];
        string issue;
        void'(train.fold_rows(write_kind ? 1 : 0, subch, r, VrefFirstRow, VrefRows, VrefRowStep,
                              VrefCodesPerRow, write_kind, base[r], chosen, rows, center, side,
                              issue));
        for (int n = 0; n < num_nibbles; n++) begin
          if (n == 0 || rows[n] != FoldTieRow)
            $display("%s %s rank %0d nibble %0d: model row %0d side %0d code %0d",
                     write_kind ? "write" : "read", shape, r, n, rows[n], side[n], center[n]);
          if (rows[n] != FoldTieRow)
            misses.push_back($sformatf("%s %s rank %0d nibble %0d: model row %0d, the tie rule gives row %0d",
                                       write_kind ? "write" : "read", shape, r, n, rows[n],
                                       FoldTieRow));
        end
      end
    endtask

    // N3: a diamond region symmetric about a Vref between rows 3 and 4 (composite widths 8,
    // 16, 24, 32, 32, 24, 16, 8 codes at K 4), then eight equal rows of 16 codes. Several
    // stacks reach the largest side in both, and the tie goes to row 3.
    task test_fold_tie(bit write_kind);
      int unsigned victim;
      int unsigned none[MaxBits];
      int unsigned base[MaxRanks][MaxBits];
      train_kind_e kind;
      monitor.cycle_budget = 4000000;
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      victim = pick_victim();
      focus = victim;
      if (write_kind) make_write_eyes(victim, 1'b0);
      else make_plain_eyes(victim);
      make_fold_shape(victim, 18, 1);
      for (int r = 0; r < num_ranks; r++) plants[victim].mr[r][vref_address] = 8'(VrefStart);
      plants[victim].host_vref_start = VrefStart;
      program_train_tables();
      program_vref_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      foreach (none[d]) none[d] = 0;
      kind = write_kind ? KIND_WR_VREF : KIND_RD_VREF;

      // one-dimensional centering first, so that the four bits of a nibble line up
      train.clear();
      submit_kinds(victim, NumKinds'(1 << (write_kind ? KIND_WR_CENTER : KIND_RD_CENTER)),
                   all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      for (int r = 0; r < num_ranks; r++)
        check_dq(write_kind ? DLY_WR_DQ : DLY_RD_DQ, victim, r, '0, none);
      report_misses("centering before the 2D jobs");
      clear_accuracy();

      for (int shape = 0; shape < 2; shape++) begin
        string name;
        name = (shape == 0) ? "diamond" : "equal rows";
        if (shape == 1) make_fold_shape(victim, 8, 0);
        read_codes(victim, SlotWrDq, BitsPerNibble, base);
        train.clear();
        submit_kinds(victim, NumKinds'(1 << kind), all_ranks());
        wait_jobs(MaxSubch'(1 << victim), 2 + shape, 2000000);
        ticks(200);
        $display("%s Vref 2D on the %s region done at cycle %0d",
                 write_kind ? "write" : "read", name, now);
        check_fold_row(write_kind, victim, base, name);
        for (int r = 0; r < num_ranks; r++) begin
          if (write_kind) check_wr_vref(victim, r, base[r]);
          else check_rd_vref(victim, r);
        end
        report_misses($sformatf("%s Vref 2D on the %s region", write_kind ? "write" : "read",
                                name));
      end
      check_others(MaxSubch'(1 << victim), 3);
    endtask

    // Drop the focus subchannel's acknowledge inside a Vref commit group. Once armed, and
    // after the MRW of group_mrw where it is not negative, the watch follows the commit
    // writes of group_sequence in order, passing over any other write, and drops the
    // window once group_count of them have transferred.
    bit group_armed;
    bit group_fired;
    int group_mrw;
    bit group_mrw_seen;
    train_write_t group_sequence[$];
    int unsigned group_matched;
    int unsigned group_count;
    longint group_fire_cycle;
    int unsigned vref_mrw_count;
    int unsigned host_vref_writes;
    int unsigned field_writes[NumFields];

    task group_watch();
      forever begin
        @(posedge vif.clk);
        #1;
        if (!vif.block_rst_n) continue;
        if (vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == focus && vif.cmd.kind == CMD_MRW &&
            vif.cmd.mr_addr == vref_address) begin
          vref_mrw_count++;
          if (group_armed && int'(vif.cmd.mr_data) == group_mrw) group_mrw_seen = 1'b1;
        end
        if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch == focus) begin
          if (vif.dly_write.field == DLY_HOST_VREF) host_vref_writes++;
          if (vif.dly_write.field < NumFields) field_writes[vif.dly_write.field]++;
        end
        if (group_armed && !group_fired && (group_mrw < 0 || group_mrw_seen) && vif.dly_valid &&
            vif.dly_ready && vif.dly_write.subch == focus && vif.phymstr_req[focus] &&
            group_matched < group_sequence.size()) begin
          train_write_t want;
          want = group_sequence[group_matched];
          if (vif.dly_write.rank == want.rank && vif.dly_write.nibble == want.nibble &&
              vif.dly_write.field == want.field && int'(vif.dly_write.code) == int'(want.code) &&
              (want.field != DLY_WR_DQ || vif.dly_write.bit_sel == want.bit_sel))
            group_matched++;
          if (group_matched == group_count) begin
            mstr_mc[focus].drop_now = 1'b1;
            group_fired = 1'b1;
            group_fire_cycle = now;
          end
        end
      end
    endtask

    // Fold of rank 0 once the last row has been measured on every nibble, then the commit
    // group it gives: host Vref and read DQS of every nonempty nibble, or the MRW of the
    // shared row and every write DQ at q_b + center - N/2
    task arm_group_trigger(bit write_kind, int unsigned subch, int unsigned base[MaxBits],
                           int unsigned count);
      forever begin
        bit ready;
        int chosen;
        int rows[MaxNibbles];
        int center[MaxNibbles];
        int side[MaxNibbles];
        string issue;
        ticks(4);
        ready = 1'b1;
        for (int n = 0; n < num_nibbles && ready; n++) begin
          void'(train.row_interval(write_kind ? 1 : 0, subch, 0, n,
                                   vref_of_row(VrefRows - 1, write_kind ? 256 : num_codes), base,
                                   issue));
          if (issue != "") ready = 1'b0;
        end
        if (!ready) continue;
        void'(train.fold_rows(write_kind ? 1 : 0, subch, 0, VrefFirstRow, VrefRows, VrefRowStep,
                              VrefCodesPerRow, write_kind, base, chosen, rows, center, side,
                              issue));
        group_sequence.delete();
        if (write_kind) begin
          group_mrw = vref_of_row(chosen, 256);
          for (int d = 0; d < num_bits; d++)
            group_sequence.push_back(pair_write(d / BitsPerNibble, DLY_WR_DQ,
                                                (int'(base[d]) + center[d / BitsPerNibble] +
                                                 int'(num_codes / 2)) % int'(num_codes),
                                                d % BitsPerNibble));
        end else begin
          group_mrw = -1;
          for (int n = 0; n < num_nibbles; n++)
            if (center[n] >= 0)
              group_sequence.push_back(pair_write(n, DLY_HOST_VREF, vref_of_row(rows[n], num_codes)));
          for (int n = 0; n < num_nibbles; n++)
            if (center[n] >= 0) group_sequence.push_back(pair_write(n, DLY_RD_DQS, center[n]));
        end
        $display("commit group armed at cycle %0d: row %0d (nibble 0 row %0d), %0d commits, drop after %0d",
                 now, chosen, rows[0], group_sequence.size(), count);
        group_count = count;
        group_matched = 0;
        group_mrw_seen = 1'b0;
        group_armed = 1'b1;
        break;
      end
    endtask

    // The lost window fences; a job that completes instead never reached the drop
    task wait_group_fence(int unsigned subch, int unsigned jobs_before, string what);
      logic [31:0] data;
      longint start;
      start = now;
      while (!vif.fenced[subch]) begin
        ticks(16);
        read_field(subch, PageJobCount, data);
        if (data[15:0] > 16'(jobs_before))
          tb_fail($sformatf("the job completed and the drop in %s never fired (armed %0d, %0d of %0d commits matched, MRW seen %0d)",
                            what, group_armed, group_matched, group_count, group_mrw_seen));
        if (now - start > 3000000) tb_fail($sformatf("no fence from a window lost in %s", what));
      end
      group_armed = 1'b0;
      $display("%s: window lost at cycle %0d after %0d of %0d commits", what, group_fire_cycle,
               group_matched, group_sequence.size());
      read_field(subch, PageStatus, data);
      if (!data[StDirty]) tb_fail($sformatf("status 0x%08h after the lost window, not dirty", data));
    endtask

    // Every bit of a nibble on one eye center, so that a 2D job needs no deskew before it
    function void make_nibble_eyes(int unsigned subch);
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++) begin
          int center;
          center = int'(urange(0, num_codes - 1));
          for (int b = 0; b < BitsPerNibble; b++)
            set_eye(subch, r, n * BitsPerNibble + b, center,
                    int'(urange(min_half() + 4, max_half())), 1'b1);
        end
    endfunction

    function void set_host_best(int unsigned subch, int vref);
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          plants[subch].host_vref_best[r][n] = vref + int'(urange(0, 4)) - 2;
    endfunction

    // Every other subchannel kept out of the focus subchannel's fences
    task check_bystanders(int unsigned subch);
      for (int s = 0; s < num_subch; s++) if (s != subch) check_untouched(s, 0);
      if (train.stray != 0)
        tb_fail($sformatf("%0d returned bursts or samples with no command outstanding",
                          train.stray));
    endtask

    task check_group_status(int unsigned subch, string when);
      logic [31:0] data;
      read_field(subch, PageStatus, data);
      if (data[StDirty] || data[StFenced])
        misses.push_back($sformatf("status 0x%08h %s", data, when));
    endtask

    // A DQS drift ramp of one step every S3DriftPeriod cycles, with the phase detector
    // aimed at each nibble's committed read DQS of rank 0
    task drift_from_commit(int unsigned subch);
      logic [31:0] data;
      for (int n = 0; n < num_nibbles; n++) begin
        apb.read(shadow_addr(subch, 0, n, SlotRdDqs), data);
        if (!data[8]) tb_fail($sformatf("read DQS of nibble %0d not committed", n));
        plants[subch].pd_target[n] = data[7:0];
        plants[subch].drift_sign[n] = urange(0, 1) ? 1 : -1;
        plants[subch].drift_offset[n] = urange(0, S3DriftPeriod - 1);
      end
      plants[subch].drift_period = S3DriftPeriod;
      plants[subch].drift_origin = plants[subch].cycle;
      plants[subch].pd_model = 1'b1;
    endtask

    // Write eyes and a DRAM Vref optimum a few rows above the table default on one victim,
    // write Vref tables, the victim's page alone enabled
    task begin_wr_vref_run(output int unsigned victim);
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      victim = pick_victim();
      focus = victim;
      make_write_eyes(victim, 1'b0);
      make_vref_plant(victim);
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          plants[victim].dram_vref_best[r][n] = int'(VrefStart) + 8 + int'(urange(0, 4)) - 2;
      program_train_tables();
      program_vref_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
    endtask

    // N1: write Vref 2D loses its window after the MRW of the chosen row and part of the
    // write DQ commits. The cleanup rolls the group forward, so the rank holds the new DRAM
    // Vref and every new write DQ code before any traffic.
    task test_vref_group_wr();
      int unsigned victim;
      int unsigned none[MaxBits];
      int unsigned base[MaxRanks][MaxBits];
      int unsigned split;
      int unsigned shift;
      monitor.cycle_budget = 3000000;
      // the chosen row must differ from the table default that a slice end restores
      begin_wr_vref_run(victim);
      foreach (none[d]) none[d] = 0;
      group_armed = 1'b0;
      group_fired = 1'b0;
      fork
        group_watch();
      join_none

      train.clear();
      submit_kinds(victim, NumKinds'(1 << KIND_WR_CENTER), MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      check_dq(DLY_WR_DQ, victim, 0, '0, none);
      read_codes(victim, SlotWrDq, BitsPerNibble, base);
      report_misses("write centering before the 2D job");

      // the write eyes move a few codes, so that every new write DQ code differs from the
      // committed one it replaces
      shift = urange(2, 4);
      for (int d = 0; d < num_bits; d++)
        plants[victim].wr_eye_center[0][d] = (plants[victim].wr_eye_center[0][d] + shift) %
                                             int'(num_codes);
      split = urange(1, num_nibbles - 2);
      fences.predict(victim, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
      train.clear();
      fork
        arm_group_trigger(1'b1, victim, base[0], split * BitsPerNibble + 2);
      join_none
      submit_kinds(victim, NumKinds'(1 << KIND_WR_VREF), MaxRanks'(1));
      wait_group_fence(victim, 1, "the write Vref 2D commit group");
      $display("DRAM Vref %0d after the lost window, %0d Vref MRWs in all",
               plants[victim].mr[0][vref_address], vref_mrw_count);
      recover_and_clean(victim);
      check_wr_vref(victim, 0, base[0]);
      check_group_status(victim, "after the cleanup");
      check_bystanders(victim);
      report_misses("write Vref 2D commit group cut by a lost window");
    endtask

    // N1: read Vref 2D loses its window after part of the host Vref commits, and in a second
    // job after every host Vref and part of the read DQS commits. The rank must hold the
    // whole group after each cleanup.
    task test_vref_group_rd();
      int unsigned victim;
      int unsigned none[MaxBits];
      int unsigned split;
      monitor.cycle_budget = 5000000;
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      victim = pick_victim();
      focus = victim;
      make_nibble_eyes(victim);
      make_vref_plant(victim);
      program_train_tables();
      program_vref_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      foreach (none[d]) none[d] = 0;
      group_armed = 1'b0;
      group_fired = 1'b0;
      fork
        group_watch();
      join_none

      for (int cut = 0; cut < 2; cut++) begin
        string what;
        what = (cut == 0) ? "the host Vref commits" : "the read DQS commits";
        // rows apart from the last row and from the first job's, so that neither a row
        // start nor a restore writes a commit code
        set_host_best(victim, (cut == 0) ? int'(VrefStart) + 8 : int'(VrefStart) - 6);
        // and read eyes a few codes away from the first job's, for new read DQS centers
        if (cut == 1)
          for (int d = 0; d < num_bits; d++)
            plants[victim].eye_center[0][d] = (plants[victim].eye_center[0][d] + 3) %
                                              int'(num_codes);
        split = urange(1, num_nibbles - 2);
        fences.predict(victim, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
        train.clear();
        group_fired = 1'b0;
        fork
          arm_group_trigger(1'b0, victim, none, (cut == 0) ? split + 1 : num_nibbles + split + 1);
        join_none
        submit_kinds(victim, NumKinds'(1 << KIND_RD_VREF), MaxRanks'(1));
        wait_group_fence(victim, 0, $sformatf("the read Vref 2D group, %s", what));
        recover_and_clean(victim);
        check_rd_vref(victim, 0, 1'b0);
        check_group_status(victim, "after the cleanup");
        report_misses($sformatf("read Vref 2D commit group cut inside %s", what));
      end
      check_bystanders(victim);
    endtask

    // N2: read Vref 2D on a page whose host Vref was never committed, with one nibble that
    // passes at no row. Every slice end, and the failed job's end, leaves every uncommitted
    // nibble at the page's default host Vref.
    task test_vref_default_host();
      int unsigned victim;
      int unsigned empty_nibble;
      int unsigned default_vref;
      int unsigned slice_ends;
      int unsigned rises;
      string slice_misses[$];
      logic [31:0] data;
      monitor.cycle_budget = 3000000;
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      victim = pick_victim();
      focus = victim;
      make_nibble_eyes(victim);
      make_vref_plant(victim);
      empty_nibble = urange(0, num_nibbles - 1);
      for (int r = 0; r < num_ranks; r++) plants[victim].host_vref_best[r][empty_nibble] = 250;
      default_vref = 50;
      program_train_tables();
      program_vref_tables();
      apb.write(page_addr(victim, PageHostVref), default_vref);
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      fork
        group_watch();
      join_none
      $display("nibble %0d passes at no Vref row, default host Vref %0d", empty_nibble,
               default_vref);

      train.clear();
      fences.predict(victim, ERR_EMPTY_EYE, REF_MSTR_ACK_FALL, 0);
      submit_kinds(victim, NumKinds'(1 << KIND_RD_VREF), MaxRanks'(1));
      slice_ends = 0;
      rises = mstr_rise_count[victim];
      // The last slice commits the nonempty nibbles, so its end is checked for the empty
      // nibble only, and every earlier slice end for every nibble
      while (!vif.fenced[victim]) begin
        tick();
        if (mstr_rise_count[victim] != rises && !vif.phymstr_req[victim] &&
            !vif.phymstr_ack[victim]) begin
          foreach (slice_misses[i]) if (misses.size() < 20) misses.push_back(slice_misses[i]);
          slice_misses.delete();
          rises = mstr_rise_count[victim];
          slice_ends++;
          for (int n = 0; n < num_nibbles; n++)
            if (plants[victim].phy_code(0, n, 0, DLY_HOST_VREF) != int'(default_vref)) begin
              if (n == int'(empty_nibble) && misses.size() < 20)
                misses.push_back($sformatf("slice end %0d at cycle %0d: empty nibble %0d host Vref %0d in the PHY, default %0d",
                                           slice_ends, now, n,
                                           plants[victim].phy_code(0, n, 0, DLY_HOST_VREF),
                                           default_vref));
              else if (n != int'(empty_nibble))
                slice_misses.push_back($sformatf("slice end %0d at cycle %0d: nibble %0d host Vref %0d in the PHY, default %0d",
                                                 slice_ends, now, n,
                                                 plants[victim].phy_code(0, n, 0, DLY_HOST_VREF),
                                                 default_vref));
            end
        end
        if (slice_ends > 2000) tb_fail("no fence after 2,000 slices");
      end
      ticks(2000);
      $display("%0d slice ends checked, %0d host Vref writes", slice_ends, host_vref_writes);
      if (slice_ends < 3) misses.push_back($sformatf("the job ran in %0d slices, too few to show a slice end",
                                                     slice_ends));
      check_failed_page(victim, ERR_EMPTY_EYE, KIND_RD_VREF, empty_nibble, 0, 0);

      // committed nibbles against the fold, the empty one at the default and uncommitted
      for (int n = 0; n < num_nibbles; n++) begin
        apb.read(shadow_addr(victim, 0, n, SlotHostVref), data);
        if (n == int'(empty_nibble) &&
            (data[8] || plants[victim].phy_code(0, n, 0, DLY_HOST_VREF) != int'(default_vref)))
          misses.push_back($sformatf("empty nibble %0d: host Vref shadow 0x%03h, PHY %0d, default %0d uncommitted",
                                     n, data[8:0], plants[victim].phy_code(0, n, 0, DLY_HOST_VREF),
                                     default_vref));
      end
      begin
        int unsigned none[MaxBits];
        int chosen;
        int rows[MaxNibbles];
        int center[MaxNibbles];
        int side[MaxNibbles];
        string issue;
        foreach (none[d]) none[d] = 0;
        void'(train.fold_rows(0, victim, 0, VrefFirstRow, VrefRows, VrefRowStep, VrefCodesPerRow,
                              1'b0, none, chosen, rows, center, side, issue));
        if (issue != "") misses.push_back($sformatf("read Vref model: %s", issue));
        for (int n = 0; n < num_nibbles; n++) begin
          logic [31:0] vref_data;
          logic [31:0] dqs_data;
          if ((n == int'(empty_nibble)) != (center[n] < 0))
            misses.push_back($sformatf("nibble %0d: model region %s", n,
                                       (center[n] < 0) ? "empty" : "not empty"));
          if (center[n] < 0) continue;
          apb.read(shadow_addr(victim, 0, n, SlotHostVref), vref_data);
          apb.read(shadow_addr(victim, 0, n, SlotRdDqs), dqs_data);
          if (vref_data[7:0] != 8'(vref_of_row(rows[n], num_codes)) || !vref_data[8] ||
              plants[victim].phy_code(0, n, 0, DLY_HOST_VREF) != vref_of_row(rows[n], num_codes) ||
              dqs_data[7:0] != 8'(center[n]) || !dqs_data[8] ||
              plants[victim].phy_code(0, n, 0, DLY_RD_DQS) != center[n])
            misses.push_back($sformatf("nibble %0d: host Vref shadow 0x%03h PHY %0d, read DQS shadow 0x%03h PHY %0d, model Vref %0d read DQS %0d",
                                       n, vref_data[8:0],
                                       plants[victim].phy_code(0, n, 0, DLY_HOST_VREF),
                                       dqs_data[8:0], plants[victim].phy_code(0, n, 0, DLY_RD_DQS),
                                       vref_of_row(rows[n], num_codes), center[n]));
        end
      end
      check_bystanders(victim);
      report_misses("read Vref 2D with a default host Vref and an empty nibble");
    endtask

    // N15: Vref tables without OP_VREF. Each kind passes over its sweep, runs its other
    // entries and completes with nothing committed and no Vref written.
    task test_vref_no_entry();
      int unsigned victim;
      int unsigned entry;
      int unsigned acts;
      int unsigned pres;
      int unsigned writes;
      logic [31:0] data;
      monitor.cycle_budget = 1000000;
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      victim = pick_victim();
      focus = victim;
      make_nibble_eyes(victim);
      make_vref_plant(victim);
      program_train_tables();
      foreach (NoVrefKinds[k]) begin
        entry = 0;
        write_step(NoVrefKinds[k], entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                              setup.trcd));
        write_step(NoVrefKinds[k], entry++,
                   step_sweep((NoVrefKinds[k] == KIND_WR_VREF) ? DLY_WR_DQ : DLY_RD_DQS,
                              1'b0, NoVrefKinds[k] == KIND_WR_VREF, setup.hyst,
                              setup.threshold, setup.bursts, setup.burst_gap, setup.settle,
                              setup.pattern));
        write_step(NoVrefKinds[k], entry++, step_epilogue());
        write_step(NoVrefKinds[k], entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
        write_step(NoVrefKinds[k], entry++, step_end());
      end
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      fork
        group_watch();
      join_none
      group_armed = 1'b0;

      vref_mrw_count = 0;
      host_vref_writes = 0;
      acts = plants[victim].commands[CMD_ACT];
      pres = plants[victim].commands[CMD_PRE];
      writes = plants[victim].delay_writes;
      submit_kinds(victim, NumKinds'((1 << KIND_RD_VREF) | (1 << KIND_WR_VREF)), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 400000);
      ticks(200);
      $display("Vref kinds without OP_VREF: %0d ACT, %0d PRE, %0d delay writes, %0d Vref MRWs, %0d host Vref writes",
               plants[victim].commands[CMD_ACT] - acts, plants[victim].commands[CMD_PRE] - pres,
               plants[victim].delay_writes - writes, vref_mrw_count, host_vref_writes);
      if (plants[victim].commands[CMD_ACT] - acts != 2 * num_ranks ||
          plants[victim].commands[CMD_PRE] - pres != 2 * num_ranks)
        misses.push_back($sformatf("%0d ACT and %0d PRE, expected %0d of each (both tables on every rank)",
                                   plants[victim].commands[CMD_ACT] - acts,
                                   plants[victim].commands[CMD_PRE] - pres, 2 * num_ranks));
      if (vref_mrw_count != 0 || host_vref_writes != 0)
        misses.push_back($sformatf("%0d Vref MRWs and %0d host Vref writes without OP_VREF",
                                   vref_mrw_count, host_vref_writes));
      if (plants[victim].delay_writes != writes)
        misses.push_back($sformatf("%0d delay writes from kinds that sweep nothing",
                                   plants[victim].delay_writes - writes));
      for (int r = 0; r < num_ranks; r++)
        for (int n = 0; n < num_nibbles; n++)
          foreach (VrefKindSlots[i]) begin
            apb.read(shadow_addr(victim, r, n, VrefKindSlots[i]), data);
            if (data[8])
              misses.push_back($sformatf("rank %0d nibble %0d slot %0d committed 0x%03h", r, n,
                                         VrefKindSlots[i], data[8:0]));
          end
      read_field(victim, PageError, data);
      if (data[17:0] != 0) misses.push_back($sformatf("ERROR 0x%05h", data[17:0]));
      check_group_status(victim, "after the job");
      check_others(MaxSubch'(1 << victim), 1);
      report_misses("Vref kinds without OP_VREF");
    endtask

    // R1: read DQS drifts and tracking follows it through a read Vref 2D job of many
    // slices. Live codes stay within the tracking target and the committed read DQS lies
    // within one step of the true center when it is written.
    task test_r1_vref_drift();
      int unsigned victim;
      int unsigned none[MaxBits];
      logic [31:0] data;
      int worst_live;
      longint live_samples;
      int commit_code[MaxNibbles];
      int commit_target[MaxNibbles];
      longint job_start;
      monitor.cycle_budget = 6000000;
      train_start();
      set_backpressure(90, 90);
      victim = pick_victim();
      focus = victim;
      for (int n = 0; n < num_nibbles; n++) begin
        int center;
        center = int'(urange(0, num_codes - 1));
        for (int r = 0; r < num_ranks; r++)
          for (int b = 0; b < BitsPerNibble; b++)
            set_eye(victim, r, n * BitsPerNibble + b, center + int'(urange(0, ui_codes)),
                    int'(urange(min_half() + 4, max_half())), 1'b1);
      end
      make_vref_plant(victim);
      program_train_tables();
      program_vref_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      foreach (none[d]) none[d] = 0;

      // deskew, then a first 2D job commits read DQS
      submit_kinds(victim, NumKinds'((1 << KIND_RD_CENTER) | (1 << KIND_RD_VREF)), MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << victim), 1, 2000000);

      // drift ramp at the tracking target's rate, tracking on, the job spread by the budget
      drift_from_commit(victim);
      apb.write(page_addr(victim, PageTrackGain), {16'h0, 8'd0, 8'd16});
      apb.write(page_addr(victim, PageTrackCtrl), {16'(TrackInterval), 8'h00, 4'd1, 4'd0});
      apb.write(page_addr(victim, PageBudget), R1Budget);
      apb.write(page_addr(victim, PageCtrl), 32'h3);
      ticks(4 * S3DriftPeriod);

      train_writes.delete();
      train_watch_on = 1'b1;
      job_start = now;
      worst_live = 0;
      live_samples = 0;
      submit_kinds(victim, NumKinds'(1 << KIND_RD_VREF), MaxRanks'(1));
      fork
        begin
          forever begin
            tick();
            if (!vif.phymstr_req[victim] && !vif.phymstr_ack[victim] && !vif.phyupd_req[victim])
              for (int n = 0; n < num_nibbles; n++) begin
                int error;
                error = plants[victim].dqs_error(n);
                if (error < 0) error = -error;
                if (error > worst_live) worst_live = error;
                live_samples++;
              end
          end
        end
      join_none
      wait_jobs(MaxSubch'(1 << victim), 2, 5000000);
      train_watch_on = 1'b0;
      foreach (commit_code[n]) begin
        commit_code[n] = -1;
        commit_target[n] = -1;
      end
      foreach (train_writes[i])
        if (train_writes[i].field == DLY_RD_DQS && train_writes[i].rank == 0) begin
          commit_code[train_writes[i].nibble] = train_writes[i].code;
          commit_target[train_writes[i].nibble] = train_writes[i].target;
        end
      $display("read Vref 2D under drift: %0d cycles in %0d windows, worst live read DQS error %0d steps over %0d samples",
               now - job_start, train_windows, worst_live, live_samples);
      if (worst_live > 2)
        misses.push_back($sformatf("a live read DQS code lay %0d steps from the true center, the tracking target is 2",
                                   worst_live));
      for (int n = 0; n < num_nibbles; n++) begin
        apb.read(shadow_addr(victim, 0, n, SlotRdDqs), data);
        $display("nibble %0d: last read DQS write of the job %0d, true center then %0d", n,
                 commit_code[n], commit_target[n]);
        if (commit_code[n] < 0 ||
            circ_dist(commit_code[n], commit_target[n], num_codes) > 1)
          misses.push_back($sformatf("nibble %0d: read DQS committed at %0d, true center then %0d",
                                     n, commit_code[n], commit_target[n]));
      end
      // the job swept its Vref rows and committed a Vref near the best one
      for (int n = 0; n < num_nibbles; n++) begin
        bit row_seen[VrefRows];
        int rows_seen;
        foreach (row_seen[r]) row_seen[r] = 1'b0;
        foreach (train_writes[i])
          if (train_writes[i].field == DLY_HOST_VREF && train_writes[i].rank == 0 &&
              train_writes[i].nibble == n)
            for (int r = 0; r < int'(VrefRows); r++)
              if (int'(train_writes[i].code) == vref_of_row(r, num_codes)) row_seen[r] = 1'b1;
        rows_seen = 0;
        foreach (row_seen[r]) if (row_seen[r]) rows_seen++;
        apb.read(shadow_addr(victim, 0, n, SlotHostVref), data);
        if (rows_seen != int'(VrefRows) || !data[8] ||
            int'(data[7:0]) > plants[victim].host_vref_best[0][n] + 2 * int'(VrefRowStep) ||
            int'(data[7:0]) < plants[victim].host_vref_best[0][n] - 2 * int'(VrefRowStep))
          misses.push_back($sformatf("nibble %0d: %0d of %0d Vref rows written, host Vref shadow 0x%03h, best %0d",
                                     n, rows_seen, VrefRows, data[8:0],
                                     plants[victim].host_vref_best[0][n]));
      end
      check_untouched(victim, 2);
      report_misses("read Vref 2D under a DQS drift ramp");
    endtask

    // The fold and gate models against the worked examples of the specification, with no
    // traffic: rows given as pass arcs per nibble, gate samples of a clean edge
    task fill_row(int unsigned nibble, int row, int first, int last);
      for (int c = 0; c < int'(num_codes); c++)
        for (int b = 0; b < BitsPerNibble; b++) begin
          longint key;
          bit pass;
          key = train.row_key(0, 0, 0, nibble * BitsPerNibble + b, row, c);
          pass = (first <= last) ? (c >= first && c <= last) : (c >= first || c <= last);
          train.row_bursts[key] = train.bursts;
          train.row_errors[key] = pass ? 0 : 1;
        end
    endtask

    // One worked fold, per nibble and then with Vref shared, against the example's row,
    // code and side. Every nibble holds the same rows.
    function void fold_example(string name, int row_count, int row, int code, int side_wanted,
                               bit shared_too = 1'b1);
      int unsigned none[MaxBits];
      int chosen;
      int rows[MaxNibbles];
      int center[MaxNibbles];
      int side[MaxNibbles];
      string issue;
      bit found;
      foreach (none[d]) none[d] = 0;
      void'(train.fold_rows(0, 0, 0, 0, row_count, 1, 4, 1'b0, none, chosen, rows, center, side,
                            issue));
      $display("%s: row %0d code %0d side %0d %s", name, rows[0], center[0], side[0], issue);
      if (issue != "" || rows[0] != row || center[0] != code || side[0] != side_wanted)
        misses.push_back($sformatf("%s: row %0d code %0d side %0d, expected row %0d code %0d side %0d",
                                   name, rows[0], center[0], side[0], row, code, side_wanted));
      if (!shared_too) return;
      found = train.fold_rows(0, 0, 0, 0, row_count, 1, 4, 1'b1, none, chosen, rows, center, side,
                              issue);
      if (!found || chosen != row || center[num_nibbles - 1] != code)
        misses.push_back($sformatf("shared %s: row %0d code %0d, expected row %0d code %0d", name,
                                   chosen, center[num_nibbles - 1], row, code));
    endfunction

    task test_model_examples();
      int unsigned none[MaxBits];
      int chosen;
      int rows[MaxNibbles];
      int center[MaxNibbles];
      int side[MaxNibbles];
      string issue;
      bit found;
      train = new(num_subch, num_ranks, num_nibbles, num_codes);
      train.set_sweep(16'h0, 0, 1, 3);
      foreach (none[d]) none[d] = 0;
      if (num_codes < 128) begin
        $display("the worked examples need 128 codes, build has %0d", num_codes);
        misses.push_back("model_fold runs at the default build only");
      end

      // rows 0 to 4 of the specification's example, every nibble alike
      for (int n = 0; n < num_nibbles; n++) begin
        fill_row(n, 0, 40, 55);
        fill_row(n, 1, 38, 57);
        fill_row(n, 2, 36, 60);
        fill_row(n, 3, 39, 58);
        fill_row(n, 4, 50, 52);
      end
      fold_example("example", 5, 1, 47, 16);

      // two arcs sharing two equal pieces keep the one at the start of the upper row's arc.
      // Row 0 alone (100 to 20) would put the code of this even stack at 124, outside the
      // kept piece, so the code comes from the piece.
      train.clear();
      for (int n = 0; n < num_nibbles; n++) begin
        fill_row(n, 0, 100, 20);
        fill_row(n, 1, 10, 110);
      end
      fold_example("two pieces", 2, 0, 15, 8, 1'b0);

      // the smallest nibble side picks the shared row
      train.clear();
      for (int n = 0; n < num_nibbles; n++) begin
        fill_row(n, 0, 30, 60);
        fill_row(n, 1, 30, 60);
        fill_row(n, 2, 30, 60);
      end
      fill_row(0, 0, 40, 41);
      found = train.fold_rows(0, 0, 0, 0, 3, 1, 4, 1'b1, none, chosen, rows, center, side, issue);
      $display("shared: row %0d code %0d side %0d", chosen, center[1], side[1]);
      if (!found || chosen != 1 || center[1] != 45 || side[0] != 8)
        misses.push_back($sformatf("shared: row %0d code %0d side %0d, expected row 1 code 45 side 8",
                                   chosen, center[1], side[0]));

      // a diamond symmetric between rows 3 and 4: six stacks reach side 16, and rows 2 to 5
      // win on the sum k*K + length of J (40) and the smaller top row
      train.clear();
      for (int n = 0; n < num_nibbles; n++)
        for (int r = 0; r < 8; r++) begin
          int half;
          half = 4 * ((r < 4) ? r + 1 : 8 - r);
          fill_row(n, r, 64 - half, 63 + half);
        end
      fold_example("diamond", 8, 3, 63, 16);

      // eight equal rows: the stack of all rows has the largest sum
      train.clear();
      for (int n = 0; n < num_nibbles; n++)
        for (int r = 0; r < 8; r++) fill_row(n, r, 40, 55);
      fold_example("equal rows", 8, 3, 47, 16);

      // gate edge at 1,000: coarse edge 8, fine edge 40 from 960, pair (7, 104)
      for (int k = 0; k < int'(num_codes) + int'(train.hyst); k++) begin
        longint position;
        for (int stage = 0; stage < 2; stage++) begin
          position = train.gate_position(stage == 1, 8, k);
          train.gate_ones[train.gate_key(0, 0, 0, position)] = (position >= 1000) ? 1 : 0;
          train.gate_count[train.gate_key(0, 0, 0, position)] = train.bursts;
          train.gate_first_ones[train.gate_key(0, 0, 0, position)] = (position >= 1000) ? 1 : 0;
          train.gate_first_count[train.gate_key(0, 0, 0, position)] = train.bursts;
        end
      end
      begin
        int coarse_edge;
        int coarse;
        int fine;
        found = train.predict_gate(0, 0, 0, coarse_edge, coarse, fine, issue);
        $display("gate: coarse edge %0d, pair (%0d, %0d) %s", coarse_edge, coarse, fine, issue);
        if (!found || coarse_edge != 8 || coarse != 7 || fine != 104)
          misses.push_back($sformatf("gate example: coarse edge %0d, pair (%0d, %0d), expected 8 and (7, 104)",
                                     coarse_edge, coarse, fine));
      end

      // a tilted region, row r passing 40 + 4r to 71 + 4r: rows 0 to 3 win the tie at side
      // 16 and sum 36 and train row 1, at the middle of rows 0 to 2 (48 to 71)
      train.clear();
      for (int n = 0; n < num_nibbles; n++)
        for (int r = 0; r < 8; r++) fill_row(n, r, 40 + 4 * r, 71 + 4 * r);
      fold_example("tilted", 8, 1, 59, 16);

      // tilted 5 codes a row: rows 0 to 3 win alone at side 16, row 1, code 60 from rows
      // 0 to 2 (50 to 71)
      train.clear();
      for (int n = 0; n < num_nibbles; n++)
        for (int r = 0; r < 8; r++) fill_row(n, r, 40 + 5 * r, 71 + 5 * r);
      fold_example("tilted by 5", 8, 1, 60, 16);

      // gate edge at 1,089 on nibble 1: coarse step 8 (1,088) passes on 1, 0, 1, so c1 is 8,
      // and fine step 128 at the same position fails on 0, 0, 1, giving the pair (8, 65)
      // from fine step 129; passing there instead gives (8, 64)
      for (int pass_at_128 = 0; pass_at_128 < 2; pass_at_128++) begin
        int coarse_edge;
        int coarse;
        int fine;
        train.clear();
        train.set_sweep(16'h0, 0, 3, 3);
        for (int k = 0; k < int'(num_codes) + 2 * int'(train.hyst) - 1; k++)
          for (int stage = 0; stage < 2; stage++) begin
            longint position;
            longint key;
            position = train.gate_position(stage == 1, 8, k);
            key = train.gate_key(0, 0, 1, position);
            train.gate_count[key] = train.bursts;
            train.gate_first_count[key] = train.bursts;
            train.gate_ones[key] = (position >= 1089) ? 3 : 0;
            train.gate_first_ones[key] = (position >= 1089) ? 3 : 0;
            if (position == 1088) begin
              train.gate_first_ones[key] = 2;
              train.gate_ones[key] = pass_at_128 ? 2 : 1;
            end
          end
        found = train.predict_gate(0, 0, 1, coarse_edge, coarse, fine, issue);
        $display("gate late pass: coarse edge %0d, pair (%0d, %0d) %s", coarse_edge, coarse,
                 fine, issue);
        if (!found || coarse_edge != 8 || coarse != 8 || fine != (pass_at_128 ? 64 : 65))
          misses.push_back($sformatf("gate late pass: coarse edge %0d, pair (%0d, %0d), expected 8 and (8, %0d)",
                                     coarse_edge, coarse, fine, pass_at_128 ? 64 : 65));
      end
      report_misses("model examples");
    endtask

    // Fine stage past a noisy coarse sample point: one nibble's edge lies one code past
    // the sample point of coarse step c, which passes on the samples 1, 0, 1, so the coarse
    // edge is c and the fine stage needs steps beyond N + H. The first job puts the edge at
    // coarse step 8 on rank 0, the second one a nibble of every rank at a random step.
    task test_gate_late_pass();
      int unsigned victim;
      int unsigned no_nibbles[MaxNibbles];
      int late_nibble[MaxRanks];
      int late_coarse[MaxRanks];
      monitor.cycle_budget = 2000000;
      train_start();
      set_backpressure(urange(70, 95), urange(70, 95));
      victim = pick_victim();
      focus = victim;
      foreach (no_nibbles[n]) no_nibbles[n] = 0;
      plants[victim].gate_noise = 1'b0;
      program_train_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);

      for (int job = 0; job < 2; job++) begin
        logic [31:0] data;
        longint start;
        for (int r = 0; r < num_ranks; r++) begin
          late_nibble[r] = -1;
          for (int n = 0; n < num_nibbles; n++) begin
            plants[victim].gate_edge[r][n] = int'(num_codes) + gate_edge_pick();
            plants[victim].gate_late[r][n] = 1'b0;
            plants[victim].gate_late_done[r][n] = 1'b0;
            plants[victim].gate_late_count[r][n] = 0;
          end
          if (job == 1 || r == 0) begin
            late_nibble[r] = int'(urange(0, num_nibbles - 1));
            late_coarse[r] = (job == 0) ? 8 : int'(urange(1, num_codes - setup.hyst - 2));
            plants[victim].gate_edge[r][late_nibble[r]] = late_coarse[r] * int'(num_codes) +
                                                          int'(num_codes / 2) + 1;
            plants[victim].gate_late[r][late_nibble[r]] = 1'b1;
            $display("job %0d rank %0d nibble %0d: edge %0d, coarse step %0d samples %0d",
                     job + 1, r, late_nibble[r], plants[victim].gate_edge[r][late_nibble[r]],
                     late_coarse[r], plants[victim].gate_edge[r][late_nibble[r]] - 1);
          end
        end

        train.clear();
        submit_kinds(victim, NumKinds'(1 << KIND_RD_GATE), all_ranks());
        start = now;
        do begin
          ticks(64);
          read_field(victim, PageJobCount, data);
          if (now - start > 800000) tb_fail($sformatf("gate job %0d not done after 800000 cycles",
                                                      job + 1));
        end while (data[15:0] < job + 1 && !vif.fenced[victim]);
        ticks(200);
        for (int s = 0; s < num_subch; s++) begin
          $display("GATE_LATE job=%0d subch=%0d fenced=%0d", job + 1, s, vif.fenced[s]);
          if (vif.fenced[s])
            misses.push_back($sformatf("job %0d: subch %0d fenced, the late-pass nibble was taken as a dead lane",
                                       job + 1, s));
        end
        report_misses($sformatf("gate job %0d with a noisy coarse pass", job + 1));

        for (int r = 0; r < num_ranks; r++) begin
          int coarse_edge;
          int coarse;
          int fine;
          string issue;
          if (late_nibble[r] < 0) continue;
          void'(train.predict_gate(victim, r, late_nibble[r], coarse_edge, coarse, fine, issue));
          $display("rank %0d nibble %0d: model coarse edge %0d, pair (%0d, %0d) %s", r,
                   late_nibble[r], coarse_edge, coarse, fine, issue);
          if (coarse_edge != late_coarse[r])
            misses.push_back($sformatf("rank %0d nibble %0d: coarse edge %0d, the plant's noisy pass gives %0d",
                                       r, late_nibble[r], coarse_edge, late_coarse[r]));
        end
        for (int r = 0; r < num_ranks; r++) check_gate(victim, r, '0, no_nibbles, no_nibbles, 1'b0);
        report_misses($sformatf("gate job %0d with a noisy coarse pass", job + 1));
      end
      check_others(MaxSubch'(1 << victim), 2);
    endtask

    // Truth of a tilted 2D eye: the composite interval of one nibble over the swept code at
    // one Vref, from the plant's eye parameters (read DQS against the read DQ codes of the
    // sweep, or the write DQ offset around the committed codes). Returns twice its center,
    // -1 when no code passes.
    function int tilt_truth2(bit write_kind, int unsigned subch, int unsigned rank,
                             int unsigned nibble, int vref, int unsigned base[MaxBits]);
      bit pass[];
      int start;
      int length;
      pass = new[num_codes];
      for (int c = 0; c < int'(num_codes); c++) begin
        pass[c] = 1'b1;
        for (int b = 0; b < BitsPerNibble; b++) begin
          int d;
          int delta;
          int left;
          int right;
          d = int'(nibble) * BitsPerNibble + b;
          if (write_kind) begin
            delta = circ_diff(int'(base[d]) + c - int'(num_codes / 2) +
                              plants[subch].phy_code(rank, nibble, 0, DLY_WR_DQS),
                              plants[subch].wr_eye_center[rank][d] +
                              plants[subch].dram_vref_shift(rank, nibble, vref), num_codes);
            right = plants[subch].wr_eye_half[rank][d];
            left = right - int'(plants[subch].eye_trim);
          end else begin
            delta = circ_diff(int'(base[d]) + c, plants[subch].eye_center[rank][d] +
                              plants[subch].host_vref_shift(rank, nibble, vref), num_codes);
            right = plants[subch].eye_half[rank][d];
            left = right - int'(plants[subch].eye_trim);
          end
          if (delta < -left || delta > right) pass[c] = 1'b0;
        end
      end
      start = -1;
      for (int c = 0; c < int'(num_codes); c++) begin
        int below;
        below = (c == 0) ? int'(num_codes) - 1 : c - 1;
        if (pass[c] && !pass[below]) start = c;
      end
      if (start < 0) return -1;
      length = 0;
      for (int c = start; length < int'(num_codes); c = (c + 1) % int'(num_codes)) begin
        if (!pass[c]) break;
        length++;
      end
      return (2 * start + length - 1) % (2 * int'(num_codes));
    endfunction

    // A tilted region: every row passes 32 codes and the eye moves up 4 codes a row, so
    // row r passes s + 4r to s + 4r + 31 at K 4. Nine stacks tie at side 16 and sum 36,
    // rows 0 to 3 win and train row 1, whose code must come from rows 0 to 2 to sit at the
    // middle of row 1's eye.
    task test_vref_tilt(bit write_kind);
      int unsigned victim;
      int unsigned none[MaxBits];
      int unsigned base[MaxRanks][MaxBits];
      train_kind_e kind;
      string kind_name;
      monitor.cycle_budget = 3000000;
      train_start();
      set_backpressure(urange(80, 95), urange(80, 95));
      victim = pick_victim();
      focus = victim;
      if (write_kind) make_write_eyes(victim, 1'b0);
      else make_plain_eyes(victim);
      make_fold_shape(victim, 16, 0);
      plants[victim].vref_tilt = 1;
      for (int r = 0; r < num_ranks; r++) begin
        plants[victim].mr[r][vref_address] = 8'(VrefStart);
        for (int n = 0; n < num_nibbles; n++) begin
          plants[victim].host_vref_best[r][n] = int'(VrefFirstRow + VrefRowStep);
          plants[victim].dram_vref_best[r][n] = int'(VrefFirstRow + VrefRowStep);
        end
      end
      plants[victim].host_vref_start = VrefStart;
      program_train_tables();
      program_vref_tables();
      enable_pages(MaxSubch'(1 << victim), 32'h1);
      foreach (none[d]) none[d] = 0;
      kind = write_kind ? KIND_WR_VREF : KIND_RD_VREF;
      kind_name = write_kind ? "write" : "read";

      train.clear();
      submit_kinds(victim, NumKinds'(1 << (write_kind ? KIND_WR_CENTER : KIND_RD_CENTER)),
                   all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 1, 800000);
      for (int r = 0; r < num_ranks; r++)
        check_dq(write_kind ? DLY_WR_DQ : DLY_RD_DQ, victim, r, '0, none);
      report_misses("centering before the 2D job");
      clear_accuracy();

      read_codes(victim, write_kind ? SlotWrDq : SlotRdDq, BitsPerNibble, base);
      train.clear();
      submit_kinds(victim, NumKinds'(1 << kind), all_ranks());
      wait_jobs(MaxSubch'(1 << victim), 2, 2000000);
      ticks(200);
      $display("%s Vref 2D on the tilted region done at cycle %0d",
               write_kind ? "write" : "read", now);

      for (int r = 0; r < num_ranks; r++) begin
        int chosen;
        int rows[MaxNibbles];
        int center[MaxNibbles];
        int side[MaxNibbles];
        string issue;
        void'(train.fold_rows(write_kind ? 1 : 0, victim, r, VrefFirstRow, VrefRows, VrefRowStep,
                              VrefCodesPerRow, write_kind, base[r], chosen, rows, center, side,
                              issue));
        for (int n = 0; n < num_nibbles; n++) begin
          int truth2;
          int offset2;
          truth2 = tilt_truth2(write_kind, victim, r, n, vref_of_row(rows[n], write_kind ? 256 :
                                                                   num_codes), base[r]);
          offset2 = circ_diff(2 * center[n], truth2, 2 * num_codes);
          $display("TILT kind=%s rank=%0d nibble=%0d row=%0d side=%0d code=%0d eye_center=%0.1f",
                   kind_name, r, n, rows[n], side[n], center[n],
                   real'(truth2) / 2.0);
          if (rows[n] != 1)
            misses.push_back($sformatf("rank %0d nibble %0d: model row %0d, the tie rule gives row 1",
                                       r, n, rows[n]));
          if (truth2 < 0 || offset2 > 2 || offset2 < -2)
            misses.push_back($sformatf("rank %0d nibble %0d: model code %0d at row %0d, the eye's center there is %0.1f",
                                       r, n, center[n], rows[n], real'(truth2) / 2.0));
        end
        if (write_kind) check_wr_vref(victim, r, base[r]);
        else check_rd_vref(victim, r);
      end
      report_misses($sformatf("%s Vref 2D on the tilted region", write_kind ? "write" : "read"));
      check_others(MaxSubch'(1 << victim), 2);
    endtask

    task run(string name);
      case (name)
        "wr_center", "wr_center_wrap", "train_accuracy", "empty_bit_wr", "wr_level",
        "wr_level_dead", "s3_dq_drift", "gate_off_cycle", "gate_offsets", "pair_split", "rd_vref2d", "wr_vref2d", "r1_vref_drift",
        "fold_tie_rd", "fold_tie_wr", "vref_group_wr", "vref_group_rd", "vref_default_host",
        "vref_no_entry", "gate_late_pass", "vref_tilt_rd", "vref_tilt_wr", "empty_bit_fresh_rd",
        "empty_bit_fresh_wr": begin
          start_observers();
          fork
            train_watch();
          join_none
          case (name)
            "wr_center": test_wr_center(1'b0);
            "wr_center_wrap": test_wr_center(1'b1);
            "train_accuracy": test_accuracy();
            "empty_bit_wr": test_empty_bit_wr();
            "empty_bit_fresh_rd": test_empty_bit_fresh(DLY_RD_DQ);
            "empty_bit_fresh_wr": test_empty_bit_fresh(DLY_WR_DQ);
            "wr_level": test_wr_level();
            "wr_level_dead": test_wr_level_dead();
            "gate_off_cycle": test_gate_off_cycle();
            "gate_offsets": test_gate_offsets();
            "pair_split": test_pair_split();
            "rd_vref2d": test_rd_vref2d();
            "wr_vref2d": test_wr_vref2d();
            "r1_vref_drift": test_r1_vref_drift();
            "fold_tie_rd": test_fold_tie(1'b0);
            "fold_tie_wr": test_fold_tie(1'b1);
            "vref_group_wr": test_vref_group_wr();
            "vref_group_rd": test_vref_group_rd();
            "vref_default_host": test_vref_default_host();
            "vref_no_entry": test_vref_no_entry();
            "gate_late_pass": test_gate_late_pass();
            "vref_tilt_rd": test_vref_tilt(1'b0);
            "vref_tilt_wr": test_vref_tilt(1'b1);
            default: test_s3_dq_drift();
          endcase
          check_observers();
        end
        "model_examples": test_model_examples();
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
