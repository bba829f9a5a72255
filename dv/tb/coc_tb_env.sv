// Port observation, watchdog and the top-level tests

interface coc_tb_if (
  input logic clk
);
  import coc_pkg::*;

  logic rst_n;
  logic block_rst_n;
  logic [MaxSubch-1:0] phymstr_req;
  logic [MaxSubch-1:0] phymstr_ack;
  logic [MaxSubch-1:0][MaxRanks-1:0] phymstr_cs_state;
  logic [MaxSubch-1:0][1:0] phymstr_type;
  logic [MaxSubch-1:0] phyupd_req;
  logic [MaxSubch-1:0] phyupd_ack;
  logic [MaxSubch-1:0] fenced;
  logic [MaxSubch-1:0] busy;
  logic [MaxSubch-1:0] trained;
  logic [MaxSubch-1:0] tracking;
  logic [MaxSubch-1:0] irq;
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic dly_valid;
  logic dly_ready;
  dly_write_t dly_write;
endinterface

package coc_tb_env_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;

  // Global page
  localparam logic [15:0] GlbId = 16'h0000;
  localparam logic [15:0] GlbParams = 16'h0004;
  localparam logic [15:0] GlbCtrl = 16'h0008;
  localparam logic [15:0] GlbStatus = 16'h000C;
  localparam logic [15:0] GlbQuantum = 16'h0010;
  localparam logic [15:0] GlbBudgetWindow = 16'h0014;
  localparam logic [15:0] GlbSliceMin = 16'h0018;
  localparam logic [15:0] GlbReleaseAllow = 16'h001C;
  localparam logic [15:0] GlbIrqSummary = 16'h0020;
  localparam logic [15:0] GlbPortStall = 16'h0024;

  // Subchannel page offsets
  localparam logic [15:0] PageCtrl = 16'h00;
  localparam logic [15:0] PageJobInitial = 16'h04;
  localparam logic [15:0] PageJobFirmware = 16'h08;
  localparam logic [15:0] PageJobPeriodic = 16'h0C;
  localparam logic [15:0] PageWeight = 16'h10;
  localparam logic [15:0] PageBudget = 16'h14;
  localparam logic [15:0] PageSliceMax = 16'h18;
  localparam logic [15:0] PageMstrTimeout = 16'h1C;
  localparam logic [15:0] PageUpdTimeout = 16'h20;
  localparam logic [15:0] PageRecoverTime = 16'h24;
  localparam logic [15:0] PageDataTimeout = 16'h28;
  localparam logic [15:0] PagePeriodicTimer = 16'h2C;
  localparam logic [15:0] PageMstrCfg = 16'h30;
  localparam logic [15:0] PageTrackGain = 16'h34;
  localparam logic [15:0] PageTrackCtrl = 16'h38;
  localparam logic [15:0] PageWrDriftGain = 16'h3C;
  localparam logic [15:0] PageStatus = 16'h40;
  localparam logic [15:0] PageError = 16'h44;
  localparam logic [15:0] PageErrorInfo = 16'h48;
  localparam logic [15:0] PageIrqEnable = 16'h4C;
  localparam logic [15:0] PageIrqStatus = 16'h50;
  localparam logic [15:0] PageFenceCount = 16'h60;
  localparam logic [15:0] PageRefusalCount = 16'h64;
  localparam logic [15:0] PageUpdateCount = 16'h68;
  localparam logic [15:0] PageJobCount = 16'h6C;
  localparam logic [15:0] PageMissedCount = 16'h70;
  localparam logic [15:0] PageDroppedCount = 16'h74;

  // Page status bits
  localparam int unsigned StFenced = 0;
  localparam int unsigned StBusy = 1;
  localparam int unsigned StTrained = 2;
  localparam int unsigned StDirty = 4;

  function automatic logic [15:0] page_addr(int unsigned subch, logic [15:0] offset);
    return 16'h1000 + 16'(subch) * 16'h0100 + offset;
  endfunction

  function automatic logic [15:0] step_addr(int unsigned kind, int unsigned entry);
    return 16'h2000 + 16'(kind) * 16'h0100 + 16'(entry) * 16'd8;
  endfunction

  function automatic logic [15:0] mr_addr(int unsigned index);
    return 16'h3000 + 16'(index) * 16'd4;
  endfunction

  function automatic logic [15:0] shadow_addr(int unsigned subch, int unsigned rank,
                                              int unsigned nibble, int unsigned slot);
    return 16'h8000 + 16'(subch) * 16'h1000 + 16'(rank) * 16'h0400 + 16'(nibble) * 16'h0040 +
           16'(slot) * 16'd4;
  endfunction

  // Counts at the ports, and the cycle watchdog
  class port_monitor;
    virtual coc_tb_if vif;
    int unsigned num_subch;
    longint unsigned cycle;
    longint unsigned cycle_budget;

    int unsigned slices[MaxSubch];
    int unsigned upd_windows[MaxSubch];
    int unsigned commands_to[MaxSubch];
    int unsigned writes_to[MaxSubch];
    bit busy_seen[MaxSubch];

    // requests allowed, and the fields they must carry
    bit expect_window[MaxSubch];
    bit check_fields[MaxSubch];
    logic [MaxRanks-1:0] expect_cs_state[MaxSubch];
    logic [1:0] expect_type[MaxSubch];
    int unsigned window_mismatches;
    string first_window_mismatch;

    logic [MaxSubch-1:0] phymstr_req_q;
    logic [MaxSubch-1:0] phyupd_req_q;
    logic [MaxSubch-1:0] irq_q;

    // job-done interrupt against the windows of the job
    int unsigned irq_rises[MaxSubch];
    longint irq_rise_cycle[MaxSubch];
    longint last_mstr_rise[MaxSubch];

    // activity since reset: 0 before the first PHY-master window, 1 inside it, 2 after
    int unsigned first_window[MaxSubch];
    cmd_t first_window_cmds[MaxSubch][$];
    int unsigned first_window_writes[MaxSubch];

    function new(virtual coc_tb_if bus, int unsigned subchs);
      vif = bus;
      num_subch = subchs;
      cycle = 0;
      cycle_budget = 1000000;
      phymstr_req_q = '0;
      phyupd_req_q = '0;
      irq_q = '0;
      for (int s = 0; s < MaxSubch; s++) begin
        first_window[s] = 0;
        first_window_writes[s] = 0;
        expect_window[s] = 1'b0;
        check_fields[s] = 1'b0;
        expect_cs_state[s] = '0;
        expect_type[s] = '0;
      end
      clear();
    endfunction

    function void clear();
      for (int s = 0; s < MaxSubch; s++) begin
        slices[s] = 0;
        upd_windows[s] = 0;
        commands_to[s] = 0;
        writes_to[s] = 0;
        busy_seen[s] = 1'b0;
        irq_rises[s] = 0;
        irq_rise_cycle[s] = -1;
        last_mstr_rise[s] = -1;
      end
      window_mismatches = 0;
      first_window_mismatch = "";
    endfunction

    function void mismatch(string what);
      window_mismatches++;
      if (first_window_mismatch == "") first_window_mismatch = what;
    endfunction

    // Nothing of a subchannel moves before its first PHY-master window after reset,
    // which must be the cleanup
    function void sample_first_window();
      for (int s = 0; s < num_subch; s++) begin
        bit cmd_here;
        bit write_here;
        cmd_here = vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == s;
        write_here = vif.dly_valid && vif.dly_ready && vif.dly_write.subch == s;
        case (first_window[s])
          0: begin
            if (cmd_here)
              tb_fail($sformatf("cycle %0d: %s to subch %0d before its first window after reset",
                                cycle, vif.cmd.kind.name(), s));
            if (write_here)
              tb_fail($sformatf("cycle %0d: delay write to subch %0d before its first window after reset",
                                cycle, s));
            if (vif.phyupd_req[s])
              tb_fail($sformatf("cycle %0d: PHY-update request of subch %0d before its first cleanup window",
                                cycle, s));
            if (vif.phymstr_req[s]) first_window[s] = 1;
          end
          1: begin
            if (cmd_here) first_window_cmds[s].push_back(vif.cmd);
            if (write_here) first_window_writes[s]++;
            if (!vif.phymstr_req[s] && !vif.phymstr_ack[s]) first_window[s] = 2;
          end
          default: ;
        endcase
      end
    endfunction

    function void sample();
      cycle++;
      if (cycle > cycle_budget) tb_fail($sformatf("watchdog at cycle %0d", cycle));
      if (!vif.block_rst_n) begin
        for (int s = 0; s < MaxSubch; s++) begin
          first_window[s] = 0;
          first_window_cmds[s].delete();
          first_window_writes[s] = 0;
        end
      end else begin
        sample_first_window();
        for (int s = 0; s < num_subch; s++) begin
          if (vif.irq[s] && !irq_q[s]) begin
            irq_rises[s]++;
            irq_rise_cycle[s] = cycle;
          end
          if (vif.phymstr_req[s] && !phymstr_req_q[s]) begin
            last_mstr_rise[s] = cycle;
            slices[s]++;
            if (!expect_window[s])
              mismatch($sformatf("PHY-master request of subch %0d at cycle %0d", s, cycle));
            else if (check_fields[s] && (vif.phymstr_cs_state[s] != expect_cs_state[s] ||
                                         vif.phymstr_type[s] != expect_type[s]))
              mismatch($sformatf("subch %0d request with cs_state %b type %0d, expected %b and %0d",
                                 s, vif.phymstr_cs_state[s], vif.phymstr_type[s],
                                 expect_cs_state[s], expect_type[s]));
          end
          if (vif.phyupd_req[s] && !phyupd_req_q[s]) upd_windows[s]++;
          if (vif.busy[s]) busy_seen[s] = 1'b1;
        end
        if (vif.cmd_valid && vif.cmd_ready && vif.cmd.subch < num_subch)
          commands_to[vif.cmd.subch]++;
        if (vif.dly_valid && vif.dly_ready && vif.dly_write.subch < num_subch)
          writes_to[vif.dly_write.subch]++;
      end
      phymstr_req_q = vif.phymstr_req;
      phyupd_req_q = vif.phyupd_req;
      irq_q = vif.irq;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        sample();
      end
    endtask
  endclass

  // Register reset values
  typedef struct {
    logic [15:0] offset;
    logic [31:0] mask;
    logic [31:0] value;
    string name;
  } reg_check_t;

  // Read-centering table and timing choices
  typedef struct {
    int unsigned rtm_index;
    int unsigned pattern_low_index;
    int unsigned pattern_high_index;
    int unsigned exit_index;
    logic [15:0] pattern;
    int unsigned hyst;
    int unsigned threshold;
    int unsigned bursts;
    int unsigned burst_gap;
    int unsigned settle;
    int unsigned trcd;
    int unsigned trp;
    int unsigned tmrd;
    int unsigned bank;
    int unsigned row;
  } rd_setup_t;

  // One shadow readback taken while a job runs
  typedef struct {
    int unsigned rank;
    int unsigned nibble;
    int unsigned slot;
    logic [8:0] value;
  } shadow_probe_t;

  localparam int unsigned NumShadowSlots = 13;

  class tb_env;
    virtual coc_tb_if vif;
    apb_driver apb;
    port_monitor monitor;
    rd_center_model tlm;
    int unsigned num_subch;
    int unsigned num_nibbles;
    int unsigned num_ranks;
    int unsigned code_width;
    int unsigned num_bits;
    int unsigned num_codes;
    int unsigned ui_codes;

    rd_setup_t setup;
    string misses[$];

    // jobs each page must have counted
    int unsigned jobs_expected[MaxSubch];

    // step tables as written, by kind and entry, and the engine paused for them
    logic [63:0] table_image[int unsigned][int unsigned];
    int unsigned table_depth;
    bit engine_paused;

    // write-drift table, when a test programs one
    bit drift_table;
    int unsigned osc_index;
    int unsigned osc_low_index;
    int unsigned osc_high_index;
    byte unsigned osc_addr;
    byte unsigned osc_low_addr;
    byte unsigned osc_high_addr;

    // shadow seen before and during a job
    logic [8:0] shadow_before[MaxRanks][MaxNibbles][NumShadowSlots];
    shadow_probe_t probes[$];
    int unsigned wrapped_eyes;
    int unsigned short_wrapped_eyes;

    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      table_depth = 0;
      engine_paused = 1'b0;
      vif = bus;
      apb = driver;
      tlm = model;
      num_subch = subchs;
      num_nibbles = nibbles;
      num_ranks = ranks;
      code_width = width;
      num_bits = nibbles * BitsPerNibble;
      num_codes = 1 << width;
      ui_codes = num_codes / 2;
      monitor = new(bus, subchs);
      drift_table = 1'b0;
      foreach (jobs_expected[s]) jobs_expected[s] = 0;
    endfunction

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    task write_step(int unsigned kind, int unsigned entry, logic [63:0] value);
      tables_begin();
      apb.write(step_addr(kind, entry), value[31:0]);
      apb.write(step_addr(kind, entry) + 16'd4, value[63:32]);
      table_image[kind][entry] = value;
      tables_end();
    endtask

    // The engine enable. A later layer raises the settings into the setting rules first.
    virtual task enable_engine();
      apb.write(GlbCtrl, 32'h1);
    endtask

    // Tables are written with the engine enable clear and the engine idle, as the rules
    // ask, and an engine that was enabled is enabled again after the last one
    task tables_begin();
      logic [31:0] data;
      longint unsigned start;
      if (table_depth++ != 0) return;
      apb.read(GlbCtrl, data);
      engine_paused = data[0];
      if (engine_paused) apb.write(GlbCtrl, 32'h0);
      start = monitor.cycle;
      do begin
        apb.read(GlbStatus, data);
        if (monitor.cycle - start > 200000) tb_fail("engine not idle for a table write");
      end while (!data[1]);
    endtask

    task tables_end();
      if (--table_depth != 0) return;
      if (engine_paused) enable_engine();
      engine_paused = 1'b0;
    endtask

    // Exit entries of the programmed tables, the only commands a cleanup may send
    function bit is_exit_command(cmd_t cmd);
      if (cmd.kind == CMD_PRE && cmd.all_banks) return 1'b1;
      if (cmd.kind == CMD_MRW && cmd.mr_addr == plants[0].rtm_addr && cmd.mr_data == 8'h00)
        return 1'b1;
      if (drift_table && cmd.kind == CMD_MRW && cmd.mr_addr == osc_addr && cmd.mr_data == 8'h00)
        return 1'b1;
      return 1'b0;
    endfunction

    // The first window after reset runs the exit entries of every kind and nothing else.
    // Which ranks get them is not given, so any rank is accepted.
    function string cleanup_issue(int unsigned subch);
      bit saw_pre;
      bit saw_rd_exit;
      bit saw_osc_exit;
      if (monitor.first_window[subch] != 2)
        return $sformatf("subch %0d: first window after reset not closed", subch);
      saw_pre = 1'b0;
      saw_rd_exit = 1'b0;
      saw_osc_exit = !drift_table;
      foreach (monitor.first_window_cmds[subch][i]) begin
        cmd_t cmd;
        cmd = monitor.first_window_cmds[subch][i];
        if (!is_exit_command(cmd))
          return $sformatf("subch %0d: first window after reset sent %s rank %0d MR 0x%02h data 0x%02h, not an exit entry",
                           subch, cmd.kind.name(), cmd.rank, cmd.mr_addr, cmd.mr_data);
        if (cmd.kind == CMD_PRE) saw_pre = 1'b1;
        else if (cmd.mr_addr == plants[0].rtm_addr) saw_rd_exit = 1'b1;
        else saw_osc_exit = 1'b1;
      end
      if (!saw_pre || !saw_rd_exit || !saw_osc_exit)
        return $sformatf("subch %0d: first window after reset sent %0d commands, missing exit entries (precharge %0d, read exit %0d, oscillator exit %0d)",
                         subch, monitor.first_window_cmds[subch].size(), saw_pre, saw_rd_exit,
                         saw_osc_exit);
      return "";
    endfunction

    // No job counted and no interrupt status set
    task check_quiet_pages(string when);
      for (int s = 0; s < num_subch; s++) begin
        apb.check(page_addr(s, PageJobCount), 32'h0000_FFFF, 32'(jobs_expected[s]),
                  $sformatf("subch %0d JOB_COUNT %s", s, when));
        apb.check(page_addr(s, PageIrqStatus), 32'h7, 32'h0,
                  $sformatf("subch %0d IRQ_STATUS %s", s, when));
      end
    endtask

    // Shadow slots a job can touch or must leave alone
    function bit probed_slot(int unsigned slot);
      return slot < 4 || slot == 8 || slot == 11;
    endfunction

    task shadow_snapshot(int unsigned subch, logic [MaxRanks-1:0] ranks);
      logic [31:0] data;
      probes.delete();
      for (int r = 0; r < num_ranks; r++)
        if (ranks[r])
          for (int n = 0; n < num_nibbles; n++)
            for (int f = 0; f < NumShadowSlots; f++)
              if (probed_slot(f)) begin
                apb.read(shadow_addr(subch, r, n, f), data);
                shadow_before[r][n][f] = data[8:0];
              end
    endtask

    task shadow_probe(int unsigned subch, logic [MaxRanks-1:0] ranks, int unsigned count);
      logic [31:0] data;
      shadow_probe_t probe;
      for (int i = 0; i < count; i++) begin
        do probe.rank = urange(0, num_ranks - 1); while (!ranks[probe.rank]);
        probe.nibble = urange(0, num_nibbles - 1);
        do probe.slot = urange(0, NumShadowSlots - 1); while (!probed_slot(probe.slot));
        apb.read(shadow_addr(subch, probe.rank, probe.nibble, probe.slot), data);
        probe.value = data[8:0];
        probes.push_back(probe);
      end
    endtask

    // A read DQ slot holds its old value until the commit, then the new one; nothing
    // else of the word moves
    task check_shadow_probes(int unsigned subch);
      logic [31:0] data;
      logic [8:0] final_value[MaxRanks][MaxNibbles][NumShadowSlots];
      bit final_seen[MaxRanks][MaxNibbles][NumShadowSlots];
      bit known[MaxRanks][MaxNibbles][NumShadowSlots];
      foreach (known[r, n, f]) begin
        known[r][n][f] = 1'b0;
        final_seen[r][n][f] = 1'b0;
      end
      foreach (probes[i]) begin
        shadow_probe_t probe;
        logic [8:0] old_value;
        probe = probes[i];
        if (!known[probe.rank][probe.nibble][probe.slot]) begin
          apb.read(shadow_addr(subch, probe.rank, probe.nibble, probe.slot), data);
          final_value[probe.rank][probe.nibble][probe.slot] = data[8:0];
          known[probe.rank][probe.nibble][probe.slot] = 1'b1;
        end
        old_value = shadow_before[probe.rank][probe.nibble][probe.slot];
        if (probe.slot >= 4) begin
          if (probe.value != old_value)
            tb_fail($sformatf("shadow rank %0d nibble %0d slot %0d read 0x%03h during the job, 0x%03h before it",
                              probe.rank, probe.nibble, probe.slot, probe.value, old_value));
        end else if (probe.value == final_value[probe.rank][probe.nibble][probe.slot]) begin
          final_seen[probe.rank][probe.nibble][probe.slot] = 1'b1;
        end else if (probe.value != old_value ||
                     final_seen[probe.rank][probe.nibble][probe.slot]) begin
          tb_fail($sformatf("shadow rank %0d nibble %0d slot %0d read 0x%03h during the job, 0x%03h before and 0x%03h after it",
                            probe.rank, probe.nibble, probe.slot, probe.value, old_value,
                            final_value[probe.rank][probe.nibble][probe.slot]));
        end
      end
      $display("%0d shadow readbacks during the job, every one the old or the final value",
               probes.size());
    endtask

    // Reset and initialization
    task reset_dut();
      apb.idle();
      vif.rst_n <= 1'b0;
      wait_cycles(urange(4, 12));
      vif.rst_n <= 1'b1;
      @(posedge vif.clk);
    endtask

    task wait_init_done();
      logic [31:0] data;
      longint unsigned start;
      start = monitor.cycle;
      do begin
        apb.read(GlbStatus, data);
        if (monitor.cycle - start > 20000) tb_fail("initialization not done after 20000 cycles");
      end while (!data[0]);
    endtask

    // Mode-register addresses and sweep parameters, told to the plants and the model
    task choose_rd_setup();
      byte unsigned rtm;
      byte unsigned low;
      byte unsigned high;
      rtm = 8'(urange(1, 80));
      low = 8'(urange(81, 160));
      high = 8'(urange(161, 250));
      setup.rtm_index = urange(0, 7);
      setup.pattern_low_index = setup.rtm_index + 8;
      setup.pattern_high_index = setup.rtm_index + 16;
      setup.exit_index = urange(24, 31);
      setup.pattern = 16'($urandom);
      setup.hyst = 3;
      setup.threshold = 0;
      setup.bursts = urange(2, 4);
      setup.burst_gap = urange(1, 6);
      setup.settle = urange(2, 8);
      setup.trcd = urange(8, 20);
      setup.trp = urange(4, 12);
      setup.tmrd = urange(4, 10);
      setup.bank = urange(0, 31);
      setup.row = urange(0, (1 << RowWidth) - 1);
      for (int s = 0; s < num_subch; s++) begin
        plants[s].rtm_addr = rtm;
        plants[s].rtm_mask = 8'h01;
        plants[s].pattern_low_addr = low;
        plants[s].pattern_high_addr = high;
        plants[s].settle_cycles = setup.settle;
        plants[s].trcd_cycles = setup.trcd;
      end
      tlm.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
    endtask

    // Read-centering table sweeping the given field, every other kind empty
    task program_rd_tables(dly_field_e field = DLY_RD_DQ);
      int unsigned entry;
      byte unsigned rtm;
      rtm = plants[0].rtm_addr;
      tables_begin();

      // mode-register table
      apb.write(mr_addr(setup.rtm_index), {16'h0, 8'h01, rtm});
      apb.write(mr_addr(setup.pattern_low_index), {16'h0, setup.pattern[7:0],
                                                   plants[0].pattern_low_addr});
      apb.write(mr_addr(setup.pattern_high_index), {16'h0, setup.pattern[15:8],
                                                    plants[0].pattern_high_addr});
      apb.write(mr_addr(setup.exit_index), {16'h0, 8'h00, rtm});

      // every kind ends at once, read centering gets the real table
      for (int kind = 0; kind < NumKinds; kind++) write_step(kind, 0, step_end());
      entry = 0;
      write_step(KIND_RD_CENTER, entry++, step_mrw(setup.rtm_index, setup.tmrd));
      write_step(KIND_RD_CENTER, entry++, step_mrw(setup.pattern_low_index, setup.tmrd));
      write_step(KIND_RD_CENTER, entry++, step_mrw(setup.pattern_high_index, setup.tmrd));
      write_step(KIND_RD_CENTER, entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                   setup.trcd));
      write_step(KIND_RD_CENTER, entry++, step_sweep(field, 1'b0, 1'b0, setup.hyst,
                                                     setup.threshold, setup.bursts,
                                                     setup.burst_gap, setup.settle,
                                                     setup.pattern));
      write_step(KIND_RD_CENTER, entry++, step_epilogue());
      write_step(KIND_RD_CENTER, entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
      write_step(KIND_RD_CENTER, entry++, step_mrw(setup.exit_index, setup.tmrd));
      write_step(KIND_RD_CENTER, entry++, step_end());
      tables_end();
    endtask

    // Eyes
    function void set_eye(int unsigned subch, int unsigned rank, int unsigned dq, int center,
                          int half, bit jitter);
      plants[subch].eye_center[rank][dq] = ((center % int'(num_codes)) + int'(num_codes)) %
                                           int'(num_codes);
      plants[subch].eye_half[rank][dq] = half;
      plants[subch].eye_jitter[rank][dq] = jitter;
    endfunction

    // Eye width 2 * half + 1 between 0.3 and 0.6 UI
    function int min_half();
      return (3 * ui_codes + 9) / 20;
    endfunction

    function int max_half();
      return (6 * ui_codes - 10) / 20;
    endfunction

    // Centers clear of code zero, skewed per bit by up to 1 UI
    function void make_plain_eyes(int unsigned subch);
      for (int r = 0; r < num_ranks; r++) begin
        int base;
        base = int'(urange(max_half() + 2, num_codes - 3 - max_half() - ui_codes));
        for (int d = 0; d < num_bits; d++)
          set_eye(subch, r, d, base + int'(urange(0, ui_codes)),
                  int'(urange(min_half(), max_half())), 1'b1);
      end
    endfunction

    // Centers within half a UI of code zero, two thirds of them cut 1 to H-1 codes past it
    function void make_wrapped_eyes(int unsigned subch);
      for (int r = 0; r < num_ranks; r++) begin
        for (int d = 0; d < num_bits; d++) begin
          int half;
          int part;
          half = int'(urange(min_half(), max_half()));
          part = int'(urange(1, setup.hyst - 1));
          case ((d + r) % 3)
            0: set_eye(subch, r, d, int'(urange(0, ui_codes)) - int'(ui_codes / 2), half, 1'b1);
            1: set_eye(subch, r, d, part - 1 - half, half, 1'b0);
            default: set_eye(subch, r, d, int'(num_codes) - part + half, half, 1'b0);
          endcase
        end
      end
    endfunction

    function void report_misses(string what);
      if (misses.size() != 0) begin
        $display("%s: %0d misses", what, misses.size());
        foreach (misses[i]) if (i < 40) $display("  %s", misses[i]);
        tb_fail($sformatf("%s: %0d misses, first: %s", what, misses.size(), misses[0]));
      end
    endfunction

    // Bring-up shared by the read-centering tests, ending after the cleanup window
    task rd_bring_up(bit wrapped);
      logic [31:0] data;
      longint unsigned start;

      cmd_ready_pct = urange(50, 95);
      dly_ready_pct = urange(60, 95);
      choose_rd_setup();
      if (wrapped) make_wrapped_eyes(0);
      else make_plain_eyes(0);
      $display("backpressure: command ready %0d%%, delay ready %0d%%, bursts %0d gap %0d settle %0d",
               cmd_ready_pct, dly_ready_pct, setup.bursts, setup.burst_gap, setup.settle);

      reset_dut();
      wait_init_done();
      foreach (jobs_expected[s]) jobs_expected[s] = 0;
      check_quiet_pages("after reset");

      // every record is dirty after reset
      for (int s = 0; s < num_subch; s++) begin
        apb.read(page_addr(s, PageStatus), data);
        if (!data[StDirty] || data[StTrained] || data[StBusy] || data[StFenced])
          tb_fail($sformatf("subch %0d status 0x%08h after reset", s, data));
      end

      program_rd_tables();
      apb.write(page_addr(0, PageSliceMax), 32'd1024);
      apb.write(page_addr(0, PageDataTimeout), 32'd192);
      monitor.expect_type[0] = 2'(urange(0, 3));
      apb.write(page_addr(0, PageMstrCfg), {26'h0, 2'b00, 2'b00, monitor.expect_type[0]});
      apb.write(page_addr(0, PageIrqEnable), 32'h2);
      apb.write(page_addr(0, PageCtrl), 32'h1);
      for (int s = 1; s < num_subch; s++) apb.write(page_addr(s, PageCtrl), 32'h0);

      // the first window is the cleanup
      monitor.clear();
      monitor.expect_window[0] = 1'b1;
      enable_engine();
      start = monitor.cycle;
      do begin
        wait_cycles(64);
        apb.read(page_addr(0, PageStatus), data);
        if (monitor.cycle - start > 50000) tb_fail("dirty record not cleaned within 50000 cycles");
      end while (data[StDirty]);
      wait_cycles(64);
      if (monitor.slices[0] == 0) tb_fail("dirty record cleared without a PHY-master window");
      if (vif.phymstr_req[0]) tb_fail("PHY-master request still high with no job");
      if (vif.trained[0]) tb_fail("trained set by the cleanup");
      if (monitor.window_mismatches != 0) tb_fail(monitor.first_window_mismatch);
      monitor.expect_window[0] = 1'b0;
      $display("cleanup done after %0d cycles in %0d windows", monitor.cycle - start,
               monitor.slices[0]);

      // the cleanup is no job
      if (cleanup_issue(0) != "") tb_fail(cleanup_issue(0));
      if (monitor.irq_rises[0] != 0 || vif.irq[0]) tb_fail("interrupt raised by the cleanup");
      check_quiet_pages("after the cleanup");
    endtask

    // One read-centering job, then every center against the model, the port, the PHY,
    // the shadow and the plant's truth
    task run_rd_job(int unsigned subch, logic [MaxRanks-1:0] ranks);
      logic [31:0] jobs_before;
      logic [31:0] jobs_after;
      logic [31:0] data;
      longint unsigned start;
      int unsigned truth_misses;
      int unsigned checked;

      monitor.clear();
      tlm.job_begin(subch);
      monitor.expect_window[subch] = 1'b1;
      monitor.check_fields[subch] = 1'b1;
      // every rank of the build, whatever ranks the job names
      monitor.expect_cs_state[subch] = MaxRanks'((1 << num_ranks) - 1);
      apb.read(page_addr(subch, PageJobCount), jobs_before);
      if (jobs_before[15:0] != 16'(jobs_expected[subch]))
        tb_fail($sformatf("job count %0d before the job, %0d jobs completed", jobs_before[15:0],
                          jobs_expected[subch]));
      shadow_snapshot(subch, ranks);
      monitor.clear();
      start = monitor.cycle;
      apb.write(page_addr(subch, PageJobInitial), {20'h0, ranks, 1'b0,
                                                   7'(1 << KIND_RD_CENTER)});

      // a table write inside a slice is refused and changes nothing
      while (!(vif.phymstr_req[subch] && vif.phymstr_ack[subch])) begin
        @(posedge vif.clk);
        if (monitor.cycle - start > 100000)
          tb_fail("no PHY-master window within 100000 cycles of the submit");
      end
      wait_cycles(8);
      apb.expect_error(1'b1, mr_addr(setup.rtm_index), 32'h0000_5A5A, 4'hF);
      apb.check(mr_addr(setup.rtm_index), 32'h0000_FFFF, {16'h0, 8'h01, plants[0].rtm_addr},
                "MR table entry after a refused write");

      // wait for the job-done count to move
      do begin
        shadow_probe(subch, ranks, 3);
        wait_cycles(200);
        apb.read(page_addr(subch, PageJobCount), jobs_after);
      end while (jobs_after[15:0] == jobs_before[15:0]);
      $display("job ranks %b done after %0d cycles, %0d slices, %0d commands, %0d delay writes",
               ranks, monitor.cycle - start, monitor.slices[subch], monitor.commands_to[subch],
               monitor.writes_to[subch]);
      wait_cycles(16);
      monitor.expect_window[subch] = 1'b0;
      monitor.check_fields[subch] = 1'b0;

      // job count, flags and interrupt
      if (jobs_after[15:0] != jobs_before[15:0] + 16'd1)
        tb_fail($sformatf("job count moved from %0d to %0d", jobs_before[15:0],
                          jobs_after[15:0]));
      if (monitor.slices[subch] < 3)
        tb_fail($sformatf("job ran in %0d slices, the test needs at least 3",
                          monitor.slices[subch]));
      if (!monitor.busy_seen[subch]) tb_fail("busy never seen during the job");
      if (vif.busy[subch]) tb_fail("busy still set after the job");
      if (!vif.trained[subch]) tb_fail("trained not set after the job");
      if (vif.fenced != '0) tb_fail($sformatf("fenced %b after the job", vif.fenced));
      apb.read(page_addr(subch, PageStatus), data);
      if (data[StFenced] || data[StBusy] || !data[StTrained] || data[StDirty])
        tb_fail($sformatf("page status 0x%08h after the job", data));
      apb.check(page_addr(subch, PageIrqStatus), 32'h2, 32'h2, "job-done interrupt status");
      if (!vif.irq[subch]) tb_fail("job-done interrupt not raised");
      if (monitor.irq_rises[subch] != 1)
        tb_fail($sformatf("interrupt rose %0d times during one job", monitor.irq_rises[subch]));
      if (monitor.irq_rise_cycle[subch] < monitor.last_mstr_rise[subch])
        tb_fail($sformatf("job-done interrupt at cycle %0d, before the last window of the job at %0d",
                          monitor.irq_rise_cycle[subch], monitor.last_mstr_rise[subch]));
      apb.write(page_addr(subch, PageIrqStatus), 32'h2);
      wait_cycles(4);
      if (vif.irq[subch]) tb_fail("interrupt still raised after the status was cleared");
      apb.check(page_addr(subch, PageError), 32'hFFFF_FFFF, 32'h0, "page error");

      // one completion, counted once and signalled once
      jobs_expected[subch]++;
      wait_cycles(1000);
      check_quiet_pages("1000 cycles after the job and the status clear");
      if (monitor.irq_rises[subch] != 1 || vif.irq[subch])
        tb_fail("job-done interrupt raised again with no new job");
      check_shadow_probes(subch);

      // ports and plants
      if (monitor.window_mismatches != 0) tb_fail(monitor.first_window_mismatch);
      for (int s = 0; s < num_subch; s++) begin
        if (s != subch && (monitor.slices[s] != 0 || monitor.commands_to[s] != 0 ||
                           monitor.writes_to[s] != 0))
          tb_fail($sformatf("disabled subch %0d saw %0d windows, %0d commands, %0d writes", s,
                            monitor.slices[s], monitor.commands_to[s], monitor.writes_to[s]));
        if (monitor.upd_windows[s] != 0)
          tb_fail($sformatf("subch %0d raised PHY-update with tracking off", s));
        if (plants[s].errors != 0)
          tb_fail($sformatf("plant of subch %0d: %0d protocol errors, first: %s", s,
                            plants[s].errors, plants[s].first_error));
      end
      if (tlm.stray_bursts != 0) tb_fail("read data with no command outstanding");

      // every center, misses listed at the end of the test
      truth_misses = 0;
      checked = 0;
      for (int r = 0; r < num_ranks; r++) begin
        if (ranks[r]) begin
          for (int d = 0; d < num_bits; d++) begin
            eye_t eye;
            string issue;
            int seen;
            int truth;
            int nibble;
            int bit_index;
            logic [31:0] shadow;
            nibble = d / BitsPerNibble;
            bit_index = d % BitsPerNibble;
            eye = tlm.predict(subch, r, d, issue);
            seen = tlm.get_last_write(subch, r, d);
            truth = plants[subch].eye_center[r][d];
            apb.read(shadow_addr(subch, r, nibble, bit_index), shadow);
            checked++;
            if (issue != "") begin
              misses.push_back($sformatf("rank %0d dq %0d: no prediction, %s", r, d, issue));
            end else if (eye.empty) begin
              misses.push_back($sformatf("rank %0d dq %0d: model eye empty, passes %s", r, d,
                                         tlm.pass_string(subch, r, d)));
            end else begin
              if (seen != eye.center)
                misses.push_back($sformatf(
                    "rank %0d dq %0d: committed %0d, model %0d (start %0d width %0d) passes %s",
                    r, d, seen, eye.center, eye.start, eye.width,
                    tlm.pass_string(subch, r, d)));
              if (shadow[7:0] != 8'(eye.center) || !shadow[8])
                misses.push_back($sformatf("rank %0d dq %0d: shadow 0x%03h, model %0d", r, d,
                                           shadow[8:0], eye.center));
              if (plants[subch].code[r][nibble][bit_index][DLY_RD_DQ] != 8'(eye.center))
                misses.push_back($sformatf("rank %0d dq %0d: PHY holds %0d, model %0d", r, d,
                                           plants[subch].code[r][nibble][bit_index][DLY_RD_DQ],
                                           eye.center));
              if (eye.start + eye.width > num_codes) begin
                int unsigned above;
                above = num_codes - eye.start;
                wrapped_eyes++;
                if (above < setup.hyst || eye.width - above < setup.hyst) short_wrapped_eyes++;
              end
              if (circ_dist(eye.center, truth, num_codes) > 1) begin
                truth_misses++;
                misses.push_back($sformatf("rank %0d dq %0d: center %0d, true center %0d", r, d,
                                           eye.center, truth));
              end
            end
          end
        end
      end
      $display("checked %0d centers, %0d off the true center by more than one step, %0d eyes wrapped so far, %0d of them by fewer than H codes on one side",
               checked, truth_misses, wrapped_eyes, short_wrapped_eyes);
    endtask

    task test_rd_center(bit wrapped);
      logic [MaxRanks-1:0] masks[2];
      monitor.cycle_budget = monitor.cycle + 200000 + longint'(1 + num_ranks) * num_codes * 2000;
      masks[0] = 1;
      masks[1] = MaxRanks'((1 << num_ranks) - 1);
      misses.delete();
      wrapped_eyes = 0;
      short_wrapped_eyes = 0;
      rd_bring_up(wrapped);
      foreach (masks[i]) run_rd_job(0, masks[i]);
      if (wrapped && short_wrapped_eyes == 0)
        misses.push_back("no measured eye wrapped by fewer than H codes on one side");
      report_misses("read centering");
    endtask

    task test_apb_basic();
      reg_check_t global_resets[$];
      reg_check_t page_resets[$];
      logic [15:0] unmapped[$];
      logic [31:0] params;
      monitor.cycle_budget = monitor.cycle + 100000;
      global_resets = '{
          '{GlbCtrl, 32'h0000_0001, 32'h0, "CTRL"},
          '{GlbStatus, 32'h0000_0013, 32'h0000_0003, "STATUS"},
          '{GlbQuantum, 32'h0000_0FFF, 32'd135, "QUANTUM"},
          '{GlbBudgetWindow, 32'h000F_FFFF, 32'd65536, "BUDGET_WINDOW"},
          '{GlbSliceMin, 32'h0000_0FFF, 32'd444, "SLICE_MIN"},
          '{GlbReleaseAllow, 32'h0000_03FF, 32'd64, "RELEASE_ALLOW"},
          '{GlbIrqSummary, 32'h0000_00FF, 32'h0, "IRQ_SUMMARY"},
          '{GlbPortStall, 32'h0000_03FF, 32'd16, "PORT_STALL"}};
      page_resets = '{
          '{PageCtrl, 32'h0000_0103, 32'h0, "page CTRL"},
          '{PageJobPeriodic, 32'h0000_0F7F, 32'h0, "JOB_PERIODIC"},
          '{PageWeight, 32'h0000_00FF, 32'd4, "WEIGHT"},
          '{PageBudget, 32'h000F_FFFF, 32'd65536, "BUDGET"},
          '{PageSliceMax, 32'h0000_1FFF, 32'd4096, "SLICE_MAX"},
          '{PageMstrTimeout, 32'h0FFF_0FFF, 32'h0020_0040, "MSTR_TIMEOUT"},
          '{PageUpdTimeout, 32'hFFFF_0FFF, 32'h0820_00C8, "UPD_TIMEOUT"},
          '{PageRecoverTime, 32'h0000_0FFF, 32'd64, "RECOVER_TIME"},
          '{PageDataTimeout, 32'h0000_FFFF, 32'd32, "DATA_TIMEOUT"},
          '{PagePeriodicTimer, 32'h00FF_FFFF, 32'h0, "PERIODIC_TIMER"},
          '{PageMstrCfg, 32'h0000_0033, 32'h0, "MSTR_CFG"},
          '{PageTrackGain, 32'h0000_FFFF, 32'h0000_0210, "TRACK_GAIN"},
          '{PageTrackCtrl, 32'hFFFF_00FF, 32'h1000_0011, "TRACK_CTRL"},
          '{PageWrDriftGain, 32'h0000_FFFF, 32'd256, "WR_DRIFT_GAIN"},
          '{PageStatus, 32'h0000_3F3F, 32'h0000_0010, "page STATUS"},
          '{PageError, 32'h0003_FFFF, 32'h0, "ERROR"},
          '{PageErrorInfo, 32'h0003_F7FF, 32'h0, "ERROR_INFO"},
          '{PageIrqEnable, 32'h0000_0007, 32'h0, "IRQ_ENABLE"},
          '{PageIrqStatus, 32'h0000_0007, 32'h0, "IRQ_STATUS"},
          '{PageFenceCount, 32'h0000_FFFF, 32'h0, "FENCE_COUNT"},
          '{PageRefusalCount, 32'h0000_FFFF, 32'h0, "REFUSAL_COUNT"},
          '{PageUpdateCount, 32'h0000_FFFF, 32'h0, "UPDATE_COUNT"},
          '{PageJobCount, 32'h0000_FFFF, 32'h0, "JOB_COUNT"},
          '{PageMissedCount, 32'h0000_FFFF, 32'h0, "MISSED_COUNT"},
          '{PageDroppedCount, 32'h0000_FFFF, 32'h0, "DROPPED_COUNT"}};
      reset_dut();
      apb.collect = 1'b1;

      // an access right after reset completes, stretched while the RAMs clear
      apb.check(GlbId, 32'hFFFF_FFFF, 32'h434F_4331, "ID");
      wait_init_done();
      params = {4'h0, 4'(code_width), 4'h0, 4'(num_ranks), 4'h0, 4'(num_nibbles), 4'h0,
                4'(num_subch)};
      apb.check(GlbParams, 32'h0F0F_0F0F, params, "PARAMS");

      // reset values, pages of the first and last subchannel
      foreach (global_resets[i])
        apb.check(global_resets[i].offset, global_resets[i].mask, global_resets[i].value,
                  global_resets[i].name);
      for (int i = 0; i < 2; i++) begin
        int unsigned s;
        s = (i == 0) ? 0 : num_subch - 1;
        foreach (page_resets[j])
          apb.check(page_addr(s, page_resets[j].offset), page_resets[j].mask,
                    page_resets[j].value, $sformatf("subch %0d %s", s, page_resets[j].name));
      end

      // clamps
      apb.write(page_addr(0, PageSliceMax), 32'd5000);
      apb.check(page_addr(0, PageSliceMax), 32'h0000_1FFF, 32'd4096, "SLICE_MAX clamp");
      apb.write(page_addr(0, PageMstrTimeout), {4'h0, 12'd3000, 4'h0, 12'd2500});
      apb.check(page_addr(0, PageMstrTimeout), 32'h0FFF_0FFF, {4'h0, 12'd2000, 4'h0, 12'd2000},
                "MSTR_TIMEOUT clamp");

      // tables read back
      write_step(KIND_RD_CENTER, 3, step_sweep(DLY_RD_DQ, 1'b0, 1'b0, 3, 0, 4, 4, 4, 16'hA5C3));
      apb.check(step_addr(KIND_RD_CENTER, 3), 32'hFFFF_FFFF, 32'h0404_A5C3, "step entry low");
      apb.check(step_addr(KIND_RD_CENTER, 3) + 16'd4, 32'hFFFF_FFFF, 32'h5003_0004,
                "step entry high");
      apb.write(mr_addr(5), 32'h0000_3C19);
      apb.check(mr_addr(5), 32'h0000_FFFF, 32'h0000_3C19, "MR table entry");

      // unmapped addresses, read and write
      unmapped = '{16'h0100, 16'h0800, 16'h3080, 16'h4000, 16'h7FFC, shadow_addr(0, 0, 15, 0),
                  shadow_addr(0, 0, 0, 13)};
      if (num_subch < MaxSubch) unmapped.push_back(page_addr(num_subch, PageCtrl));
      if (num_ranks < MaxRanks) unmapped.push_back(shadow_addr(0, num_ranks, 0, 0));
      foreach (unmapped[i]) begin
        apb.expect_error(1'b0, unmapped[i], 32'h0, 4'h0);
        apb.expect_error(1'b1, unmapped[i], 32'h1, 4'hF);
      end

      // partial strobes change nothing
      apb.expect_error(1'b1, GlbQuantum, 32'd512, 4'h3);
      apb.check(GlbQuantum, 32'h0000_0FFF, 32'd135, "QUANTUM after a partial-strobe write");

      apb.collect = 1'b0;
      misses = apb.complaints;
      report_misses("register access");
    endtask

    task run(string name);
      fork
        monitor.run();
      join_none
      case (name)
        "apb_basic": test_apb_basic();
        "rd_center": test_rd_center(1'b0);
        "rd_center_wrap": test_rd_center(1'b1);
        default: tb_fail($sformatf("unknown test '%s'", name));
      endcase
    endtask
  endclass

endpackage
