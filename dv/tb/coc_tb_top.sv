// Top-level testbench of coc_top

module coc_tb_top
  import coc_pkg::*;
  import coc_tb_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7
);

  localparam int unsigned NumBits = BitsPerNibble * NumNibbles;
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits;
  localparam int unsigned NumCodes = 1 << CodeWidth;
  localparam int unsigned UiCodes = NumCodes / 2;
  localparam int unsigned ApbTimeout = 4000;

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
    return 16'h4000 + 16'(subch) * 16'h0800 + 16'(rank) * 16'h0200 + 16'(nibble) * 16'h0020 +
           16'(slot) * 16'd4;
  endfunction

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned cycle_budget;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > cycle_budget) tb_fail($sformatf("watchdog at cycle %0d", cycle));
  end

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // DFI
  logic [NumSubch-1:0] phymstr_req;
  logic [NumSubch-1:0][1:0] phymstr_type;
  logic [NumSubch-1:0][NumRanks-1:0] phymstr_cs_state;
  logic [NumSubch-1:0] phymstr_ack;
  logic [NumSubch-1:0] phyupd_req;
  logic [NumSubch-1:0][1:0] phyupd_type;
  logic [NumSubch-1:0][NumRanks-1:0] phyupd_cs_state;
  logic [NumSubch-1:0] phyupd_ack;

  // PHY digital side
  logic [NumSubch-1:0] rd_valid;
  logic [NumSubch-1:0][DataWidth-1:0] rd_data;
  logic [NumSubch-1:0] wl_valid;
  logic [NumSubch-1:0][NumNibbles-1:0] wl_fb;
  logic [NumSubch-1:0] gate_valid;
  logic [NumSubch-1:0][NumNibbles-1:0] gate_dqs;
  logic [NumSubch-1:0] pd_valid;
  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_early;
  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_late;

  // Command and delay ports
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic [DataWidth-1:0] cmd_wdata;
  logic dly_valid;
  logic dly_ready;
  dly_write_t dly_write;

  // Status
  logic [NumSubch-1:0] fenced;
  logic [NumSubch-1:0] busy;
  logic [NumSubch-1:0] trained;
  logic [NumSubch-1:0] tracking;
  logic [NumSubch-1:0] irq;

  coc_top #(
    .NumSubch(NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks(NumRanks),
    .CodeWidth(CodeWidth)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .pstrb_i(pstrb),
    .pprot_i(3'b000),
    .prdata_o(prdata),
    .pready_o(pready),
    .pslverr_o(pslverr),
    .dfi_phymstr_req_o(phymstr_req),
    .dfi_phymstr_type_o(phymstr_type),
    .dfi_phymstr_cs_state_o(phymstr_cs_state),
    .dfi_phymstr_ack_i(phymstr_ack),
    .dfi_phyupd_req_o(phyupd_req),
    .dfi_phyupd_type_o(phyupd_type),
    .dfi_phyupd_cs_state_o(phyupd_cs_state),
    .dfi_phyupd_ack_i(phyupd_ack),
    .rd_valid_i(rd_valid),
    .rd_data_i(rd_data),
    .wl_valid_i(wl_valid),
    .wl_fb_i(wl_fb),
    .gate_valid_i(gate_valid),
    .gate_dqs_i(gate_dqs),
    .pd_valid_i(pd_valid),
    .pd_early_i(pd_early),
    .pd_late_i(pd_late),
    .cmd_valid_o(cmd_valid),
    .cmd_ready_i(cmd_ready),
    .cmd_o(cmd),
    .cmd_wdata_o(cmd_wdata),
    .dly_valid_o(dly_valid),
    .dly_ready_i(dly_ready),
    .dly_write_o(dly_write),
    .fenced_o(fenced),
    .busy_o(busy),
    .trained_o(trained),
    .tracking_o(tracking),
    .irq_o(irq)
  );

  // Plant and memory controller per subchannel
  for (genvar s = 0; s < NumSubch; s++) begin : gen_subch
    coc_plant #(
      .SubchIndex(s),
      .NumNibbles(NumNibbles),
      .NumRanks(NumRanks),
      .CodeWidth(CodeWidth)
    ) u_plant (
      .clk_i(clk),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_i(cmd),
      .cmd_wdata_i(cmd_wdata),
      .dly_valid_i(dly_valid),
      .dly_ready_i(dly_ready),
      .dly_write_i(dly_write),
      .rd_valid_o(rd_valid[s]),
      .rd_data_o(rd_data[s]),
      .wl_valid_o(wl_valid[s]),
      .wl_fb_o(wl_fb[s]),
      .gate_valid_o(gate_valid[s]),
      .gate_dqs_o(gate_dqs[s]),
      .pd_valid_o(pd_valid[s]),
      .pd_early_o(pd_early[s]),
      .pd_late_o(pd_late[s])
    );

    coc_mc_model #(
      .SubchIndex(s)
    ) u_mc (
      .clk_i(clk),
      .mstr_req_i(phymstr_req[s]),
      .mstr_ack_o(phymstr_ack[s]),
      .upd_req_i(phyupd_req[s]),
      .upd_ack_o(phyupd_ack[s])
    );
  end

  // Backpressure
  always @(posedge clk) begin
    cmd_ready <= ($urandom % 100) < cmd_ready_pct;
    dly_ready <= ($urandom % 100) < dly_ready_pct;
  end

  coc_tlm #(
    .NumSubch(NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks(NumRanks),
    .CodeWidth(CodeWidth)
  ) u_tlm (
    .clk_i(clk),
    .rst_ni(rst_n),
    .cmd_valid_i(cmd_valid),
    .cmd_ready_i(cmd_ready),
    .cmd_i(cmd),
    .dly_valid_i(dly_valid),
    .dly_ready_i(dly_ready),
    .dly_write_i(dly_write),
    .rd_valid_i(rd_valid),
    .rd_data_i(rd_data)
  );

  coc_top_sva #(
    .NumSubch(NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks(NumRanks),
    .CodeWidth(CodeWidth)
  ) u_sva (
    .clk_i(clk),
    .rst_ni(rst_n),
    .dfi_phymstr_req_i(phymstr_req),
    .dfi_phymstr_ack_i(phymstr_ack),
    .dfi_phyupd_req_i(phyupd_req),
    .dfi_phyupd_ack_i(phyupd_ack),
    .cmd_valid_i(cmd_valid),
    .cmd_ready_i(cmd_ready),
    .cmd_i(cmd),
    .cmd_wdata_i(cmd_wdata),
    .dly_valid_i(dly_valid),
    .dly_ready_i(dly_ready),
    .dly_write_i(dly_write),
    .pready_i(pready),
    .pslverr_i(pslverr),
    .fenced_i(fenced),
    .busy_i(busy),
    .trained_i(trained),
    .tracking_i(tracking),
    .irq_i(irq)
  );

  // Port monitor
  int unsigned slices[NumSubch];
  int unsigned upd_windows[NumSubch];
  int unsigned commands_to[NumSubch];
  int unsigned writes_to[NumSubch];
  bit busy_seen[NumSubch];
  bit expect_window[NumSubch];
  bit check_fields[NumSubch];
  logic [NumRanks-1:0] expect_cs_state[NumSubch];
  logic [1:0] expect_type[NumSubch];
  int unsigned window_mismatches;
  string first_window_mismatch;
  logic [NumSubch-1:0] phymstr_req_q;
  logic [NumSubch-1:0] phyupd_req_q;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumSubch; s++) begin
        if (phymstr_req[s] && !phymstr_req_q[s]) begin
          slices[s]++;
          if (!expect_window[s]) begin
            window_mismatches++;
            if (first_window_mismatch == "")
              first_window_mismatch = $sformatf("PHY-master request of subch %0d at cycle %0d",
                                                s, cycle);
          end else if (check_fields[s] && (phymstr_cs_state[s] != expect_cs_state[s] ||
                                           phymstr_type[s] != expect_type[s])) begin
            window_mismatches++;
            if (first_window_mismatch == "")
              first_window_mismatch = $sformatf(
                  "subch %0d request with cs_state %b type %0d, expected %b and %0d", s,
                  phymstr_cs_state[s], phymstr_type[s], expect_cs_state[s], expect_type[s]);
          end
        end
        if (phyupd_req[s] && !phyupd_req_q[s]) upd_windows[s]++;
        if (busy[s]) busy_seen[s] = 1'b1;
      end
      if (cmd_valid && cmd_ready && cmd.subch < NumSubch) commands_to[cmd.subch]++;
      if (dly_valid && dly_ready && dly_write.subch < NumSubch) writes_to[dly_write.subch]++;
    end
    phymstr_req_q <= phymstr_req;
    phyupd_req_q <= phyupd_req;
  end

  task automatic clear_monitor();
    for (int s = 0; s < NumSubch; s++) begin
      slices[s] = 0;
      upd_windows[s] = 0;
      commands_to[s] = 0;
      writes_to[s] = 0;
      busy_seen[s] = 1'b0;
    end
  endtask

  // APB driver
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output bit error);
    int unsigned waited;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= strb;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (pready)
      tb_fail($sformatf("APB access to 0x%04h completed without a wait state", addr));
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > ApbTimeout)
        tb_fail($sformatf("APB access to 0x%04h not ready after %0d cycles", addr, waited));
    end while (!pready);
    rdata = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, addr, data, 4'hF, unused, error);
    if (error) tb_fail($sformatf("pslverr on write of 0x%08h to 0x%04h", data, addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, error);
    if (error) tb_fail($sformatf("pslverr on read of 0x%04h", addr));
  endtask

  task automatic apb_expect_error(input bit write, input logic [15:0] addr,
                                  input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] unused;
    bit error;
    apb_access(write, addr, data, strb, unused, error);
    if (!error)
      tb_fail($sformatf("no pslverr on %s of 0x%04h", write ? "write" : "read", addr));
  endtask

  task automatic apb_check(input logic [15:0] addr, input logic [31:0] mask,
                           input logic [31:0] expected, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) != (expected & mask))
      tb_fail($sformatf("%s: read 0x%08h at 0x%04h, expected 0x%08h under mask 0x%08h", what,
                        data, addr, expected, mask));
  endtask

  task automatic write_step(int unsigned kind, int unsigned entry, logic [63:0] value);
    apb_write(step_addr(kind, entry), value[31:0]);
    apb_write(step_addr(kind, entry) + 16'd4, value[63:32]);
  endtask

  // Reset and initialization
  task automatic reset_dut();
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= '0;
    pwdata <= '0;
    pstrb <= '0;
    rst_n <= 1'b0;
    repeat (urange(4, 12)) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_init_done();
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    do begin
      apb_read(GlbStatus, data);
      if (cycle - start > 20000) tb_fail("initialization not done after 20000 cycles");
    end while (!data[0]);
  endtask

  // Read-centering setup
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

  rd_setup_t setup;

  // Pick mode-register addresses and sweep parameters, and tell the plants and the TLM
  task automatic choose_rd_setup();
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
    for (int s = 0; s < NumSubch; s++) begin
      plants[s].rtm_addr = rtm;
      plants[s].rtm_mask = 8'h01;
      plants[s].pattern_low_addr = low;
      plants[s].pattern_high_addr = high;
      plants[s].settle_cycles = setup.settle;
      plants[s].trcd_cycles = setup.trcd;
    end
    u_tlm.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
  endtask

  task automatic program_rd_tables();
    int unsigned entry;
    byte unsigned rtm;
    rtm = plants[0].rtm_addr;

    // mode-register table
    apb_write(mr_addr(setup.rtm_index), {16'h0, 8'h01, rtm});
    apb_write(mr_addr(setup.pattern_low_index), {16'h0, setup.pattern[7:0],
                                                 plants[0].pattern_low_addr});
    apb_write(mr_addr(setup.pattern_high_index), {16'h0, setup.pattern[15:8],
                                                  plants[0].pattern_high_addr});
    apb_write(mr_addr(setup.exit_index), {16'h0, 8'h00, rtm});

    // every kind ends at once, read centering gets the real table
    for (int kind = 0; kind < NumKinds; kind++) write_step(kind, 0, step_end());
    entry = 0;
    write_step(KIND_RD_CENTER, entry++, step_mrw(setup.rtm_index, setup.tmrd));
    write_step(KIND_RD_CENTER, entry++, step_mrw(setup.pattern_low_index, setup.tmrd));
    write_step(KIND_RD_CENTER, entry++, step_mrw(setup.pattern_high_index, setup.tmrd));
    write_step(KIND_RD_CENTER, entry++, step_cmd(CMD_ACT, 1'b0, setup.bank, setup.row,
                                                 setup.trcd));
    write_step(KIND_RD_CENTER, entry++, step_sweep(DLY_RD_DQ, 1'b0, 1'b0, setup.hyst,
                                                   setup.threshold, setup.bursts,
                                                   setup.burst_gap, setup.settle,
                                                   setup.pattern));
    write_step(KIND_RD_CENTER, entry++, step_epilogue());
    write_step(KIND_RD_CENTER, entry++, step_cmd(CMD_PRE, 1'b1, 0, 0, setup.trp));
    write_step(KIND_RD_CENTER, entry++, step_mrw(setup.exit_index, setup.tmrd));
    write_step(KIND_RD_CENTER, entry++, step_end());
  endtask

  // Eyes of one rank and DQ
  task automatic set_eye(int unsigned subch, int unsigned rank, int unsigned dq, int center,
                         int half, bit jitter);
    plants[subch].eye_center[rank][dq] = ((center % int'(NumCodes)) + int'(NumCodes)) %
                                         int'(NumCodes);
    plants[subch].eye_half[rank][dq] = half;
    plants[subch].eye_jitter[rank][dq] = jitter;
  endtask

  function automatic int min_half();
    return (UiCodes * 3 / 10) / 2;
  endfunction

  function automatic int max_half();
    return ((UiCodes * 6 / 10) - 1) / 2;
  endfunction

  // Centers inside the circle, skewed per bit by up to 1 UI
  task automatic make_plain_eyes(int unsigned subch);
    for (int r = 0; r < NumRanks; r++) begin
      int base;
      base = int'(urange(max_half() + 2, NumCodes - 3 - max_half() - UiCodes));
      for (int d = 0; d < NumBits; d++)
        set_eye(subch, r, d, base + int'(urange(0, UiCodes)), int'(urange(min_half(),
                max_half())), 1'b1);
    end
  endtask

  // Centers within half a UI of code zero, a third of them cut 1 to H-1 codes past it
  task automatic make_wrapped_eyes(int unsigned subch);
    for (int r = 0; r < NumRanks; r++) begin
      for (int d = 0; d < NumBits; d++) begin
        int half;
        int part;
        half = int'(urange(min_half(), max_half()));
        part = int'(urange(1, setup.hyst - 1));
        case ((d + r) % 3)
          0: set_eye(subch, r, d, int'(urange(0, UiCodes)) - int'(UiCodes / 2), half, 1'b1);
          1: set_eye(subch, r, d, part - 1 - half, half, 1'b0);
          default: set_eye(subch, r, d, int'(NumCodes) - part + half, half, 1'b0);
        endcase
      end
    end
  endtask

  // Failure list of one check
  string misses[$];

  task automatic note_miss(string what);
    misses.push_back(what);
  endtask

  task automatic report_misses(string what);
    if (misses.size() != 0) begin
      $display("%s: %0d misses", what, misses.size());
      foreach (misses[i]) if (i < 40) $display("  %s", misses[i]);
      tb_fail($sformatf("%s: %0d misses, first: %s", what, misses.size(), misses[0]));
    end
  endtask

  // Run one read-centering job on subchannel 0 and check every center
  task automatic run_rd_job(int unsigned subch, logic [NumRanks-1:0] ranks);
    logic [31:0] jobs_before;
    logic [31:0] jobs_after;
    logic [31:0] data;
    longint unsigned start;
    int unsigned truth_misses;
    int unsigned checked;

    clear_monitor();
    u_tlm.job_begin(subch);
    expect_window[subch] = 1'b1;
    check_fields[subch] = 1'b1;
    expect_cs_state[subch] = ranks;
    apb_read(page_addr(subch, PageJobCount), jobs_before);
    start = cycle;
    apb_write(page_addr(subch, PageJobInitial), {20'h0, 4'(ranks), 1'b0, 7'(1 << KIND_RD_CENTER)});

    // a table write inside a slice is refused and changes nothing
    while (!(phymstr_req[subch] && phymstr_ack[subch])) begin
      @(posedge clk);
      if (cycle - start > 100000) tb_fail("no PHY-master window within 100000 cycles of submit");
    end
    repeat (8) @(posedge clk);
    apb_expect_error(1'b1, mr_addr(setup.rtm_index), 32'h0000_5A5A, 4'hF);
    apb_check(mr_addr(setup.rtm_index), 32'h0000_FFFF, {16'h0, 8'h01, plants[0].rtm_addr},
              "MR table entry after a refused write");

    // wait for the job-done count to move
    do begin
      repeat (256) @(posedge clk);
      apb_read(page_addr(subch, PageJobCount), jobs_after);
    end while (jobs_after[15:0] == jobs_before[15:0]);
    $display("job ranks %b done after %0d cycles, %0d slices, %0d commands, %0d delay writes",
             ranks, cycle - start, slices[subch], commands_to[subch], writes_to[subch]);
    repeat (16) @(posedge clk);
    expect_window[subch] = 1'b0;
    check_fields[subch] = 1'b0;

    // job count, flags and interrupt
    if (jobs_after[15:0] != jobs_before[15:0] + 16'd1)
      tb_fail($sformatf("job count moved from %0d to %0d", jobs_before[15:0], jobs_after[15:0]));
    if (slices[subch] < 3)
      tb_fail($sformatf("job ran in %0d slices, the test needs at least 3", slices[subch]));
    if (!busy_seen[subch]) tb_fail("busy never seen during the job");
    if (busy[subch]) tb_fail("busy still set after the job");
    if (!trained[subch]) tb_fail("trained not set after the job");
    if (fenced != '0) tb_fail($sformatf("fenced %b after the job", fenced));
    apb_read(page_addr(subch, PageStatus), data);
    if (data[StFenced] || data[StBusy] || !data[StTrained] || data[StDirty])
      tb_fail($sformatf("page status 0x%08h after the job", data));
    apb_check(page_addr(subch, PageIrqStatus), 32'h2, 32'h2, "job-done interrupt status");
    if (!irq[subch]) tb_fail("job-done interrupt not raised");
    apb_write(page_addr(subch, PageIrqStatus), 32'h2);
    repeat (4) @(posedge clk);
    if (irq[subch]) tb_fail("interrupt still raised after the status was cleared");
    apb_check(page_addr(subch, PageError), 32'hFFFF_FFFF, 32'h0, "page error");

    // ports and plant
    if (window_mismatches != 0) tb_fail(first_window_mismatch);
    for (int s = 0; s < NumSubch; s++) begin
      if (s != subch && (slices[s] != 0 || commands_to[s] != 0 || writes_to[s] != 0))
        tb_fail($sformatf("disabled subch %0d saw %0d windows, %0d commands, %0d writes", s,
                          slices[s], commands_to[s], writes_to[s]));
      if (upd_windows[s] != 0)
        tb_fail($sformatf("subch %0d raised PHY-update with tracking off", s));
      if (plants[s].errors != 0)
        tb_fail($sformatf("plant of subch %0d: %0d protocol errors, first: %s", s,
                          plants[s].errors, plants[s].first_error));
    end
    if (u_tlm.stray_bursts != 0) tb_fail("read data with no command outstanding");

    // every center against the model, the port, the plant and the shadow
    misses.delete();
    truth_misses = 0;
    checked = 0;
    for (int r = 0; r < NumRanks; r++) begin
      if (ranks[r]) begin
        for (int d = 0; d < NumBits; d++) begin
          eye_t eye;
          string issue;
          int seen;
          int truth;
          int nibble;
          int bit_index;
          logic [31:0] shadow;
          nibble = d / BitsPerNibble;
          bit_index = d % BitsPerNibble;
          eye = u_tlm.predict(subch, r, d, issue);
          seen = u_tlm.get_last_write(subch, r, d);
          truth = plants[subch].eye_center[r][d];
          apb_read(shadow_addr(subch, r, nibble, bit_index), shadow);
          checked++;
          if (issue != "") begin
            note_miss($sformatf("rank %0d dq %0d: no prediction, %s", r, d, issue));
          end else if (eye.empty) begin
            note_miss($sformatf("rank %0d dq %0d: model eye empty, passes %s", r, d,
                                u_tlm.pass_string(subch, r, d)));
          end else begin
            if (seen != eye.center)
              note_miss($sformatf("rank %0d dq %0d: committed %0d, model %0d (start %0d width %0d) passes %s",
                                  r, d, seen, eye.center, eye.start, eye.width,
                                  u_tlm.pass_string(subch, r, d)));
            if (shadow[7:0] != 8'(eye.center) || !shadow[8])
              note_miss($sformatf("rank %0d dq %0d: shadow 0x%03h, model %0d", r, d,
                                  shadow[8:0], eye.center));
            if (plants[subch].code[r][nibble][bit_index][DLY_RD_DQ] != 8'(eye.center))
              note_miss($sformatf("rank %0d dq %0d: PHY holds %0d, model %0d", r, d,
                                  plants[subch].code[r][nibble][bit_index][DLY_RD_DQ],
                                  eye.center));
            if (circ_dist(eye.center, truth, NumCodes) > 1) begin
              truth_misses++;
              note_miss($sformatf("rank %0d dq %0d: center %0d, true center %0d", r, d,
                                  eye.center, truth));
            end
          end
        end
      end
    end
    $display("checked %0d centers, %0d off the true center by more than one step", checked,
             truth_misses);
    report_misses("read centering");
  endtask

  // Common bring-up for the read-centering tests
  task automatic rd_bring_up(bit wrapped);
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

    // every record is dirty after reset
    for (int s = 0; s < NumSubch; s++) begin
      apb_read(page_addr(s, PageStatus), data);
      if (!data[StDirty] || data[StTrained] || data[StBusy] || data[StFenced])
        tb_fail($sformatf("subch %0d status 0x%08h after reset", s, data));
    end

    program_rd_tables();
    apb_write(page_addr(0, PageSliceMax), 32'd1024);
    apb_write(page_addr(0, PageDataTimeout), 32'd192);
    expect_type[0] = 2'(urange(0, 3));
    apb_write(page_addr(0, PageMstrCfg), {26'h0, 2'b00, 2'b00, expect_type[0]});
    apb_write(page_addr(0, PageIrqEnable), 32'h2);
    apb_write(page_addr(0, PageCtrl), 32'h1);
    for (int s = 1; s < NumSubch; s++) apb_write(page_addr(s, PageCtrl), 32'h0);

    // first window is the cleanup
    clear_monitor();
    expect_window[0] = 1'b1;
    apb_write(GlbCtrl, 32'h1);
    start = cycle;
    do begin
      repeat (64) @(posedge clk);
      apb_read(page_addr(0, PageStatus), data);
      if (cycle - start > 50000) tb_fail("dirty record not cleaned within 50000 cycles");
    end while (data[StDirty]);
    repeat (64) @(posedge clk);
    if (slices[0] == 0) tb_fail("dirty record cleared without a PHY-master window");
    if (phymstr_req[0]) tb_fail("PHY-master request still high with no job");
    if (trained[0]) tb_fail("trained set by the cleanup");
    expect_window[0] = 1'b0;
    window_mismatches = 0;
    first_window_mismatch = "";
    $display("cleanup done after %0d cycles in %0d windows", cycle - start, slices[0]);
  endtask

  // Tests
  task automatic test_rd_center(bit wrapped);
    logic [NumRanks-1:0] all_ranks;
    all_ranks = '1;
    cycle_budget = cycle + 200000 + longint'(1 + NumRanks) * NumCodes * 2000;
    rd_bring_up(wrapped);
    run_rd_job(0, 1);
    run_rd_job(0, all_ranks);
  endtask

  task automatic test_apb_basic();
    logic [31:0] params;
    cycle_budget = cycle + 100000;
    reset_dut();

    // an access in the first cycle after reset completes, stretched while RAMs clear
    apb_check(GlbId, 32'hFFFF_FFFF, 32'h434F_4331, "ID");
    wait_init_done();
    params = {4'h0, 4'(CodeWidth), 4'h0, 4'(NumRanks), 4'h0, 4'(NumNibbles), 4'h0, 4'(NumSubch)};
    apb_check(GlbParams, 32'h0F0F_0F0F, params, "PARAMS");

    // global reset values
    apb_check(GlbCtrl, 32'h0000_0001, 32'h0, "CTRL");
    apb_check(GlbStatus, 32'h0000_0013, 32'h0000_0003, "STATUS");
    apb_check(GlbQuantum, 32'h0000_0FFF, 32'd256, "QUANTUM");
    apb_check(GlbBudgetWindow, 32'h000F_FFFF, 32'd65536, "BUDGET_WINDOW");
    apb_check(GlbSliceMin, 32'h0000_0FFF, 32'd256, "SLICE_MIN");
    apb_check(GlbReleaseAllow, 32'h0000_03FF, 32'd64, "RELEASE_ALLOW");
    apb_check(GlbIrqSummary, 32'h0000_00FF, 32'h0, "IRQ_SUMMARY");

    // page reset values on the first and last subchannel
    for (int i = 0; i < 2; i++) begin
      int unsigned s;
      s = (i == 0) ? 0 : NumSubch - 1;
      apb_check(page_addr(s, PageCtrl), 32'h0000_0103, 32'h0, "page CTRL");
      apb_check(page_addr(s, PageJobPeriodic), 32'h0000_0F7F, 32'h0, "JOB_PERIODIC");
      apb_check(page_addr(s, PageWeight), 32'h0000_00FF, 32'd4, "WEIGHT");
      apb_check(page_addr(s, PageBudget), 32'h000F_FFFF, 32'd65536, "BUDGET");
      apb_check(page_addr(s, PageSliceMax), 32'h0000_1FFF, 32'd4096, "SLICE_MAX");
      apb_check(page_addr(s, PageMstrTimeout), 32'h0FFF_0FFF, 32'h00C8_00C8, "MSTR_TIMEOUT");
      apb_check(page_addr(s, PageUpdTimeout), 32'hFFFF_0FFF, 32'h0820_00C8, "UPD_TIMEOUT");
      apb_check(page_addr(s, PageRecoverTime), 32'h0000_0FFF, 32'd64, "RECOVER_TIME");
      apb_check(page_addr(s, PageDataTimeout), 32'h0000_FFFF, 32'd256, "DATA_TIMEOUT");
      apb_check(page_addr(s, PagePeriodicTimer), 32'h00FF_FFFF, 32'h0, "PERIODIC_TIMER");
      apb_check(page_addr(s, PageMstrCfg), 32'h0000_0033, 32'h0, "MSTR_CFG");
      apb_check(page_addr(s, PageTrackGain), 32'h0000_FFFF, 32'h0000_0210, "TRACK_GAIN");
      apb_check(page_addr(s, PageTrackCtrl), 32'hFFFF_00FF, 32'h1000_0011, "TRACK_CTRL");
      apb_check(page_addr(s, PageWrDriftGain), 32'h0000_FFFF, 32'd256, "WR_DRIFT_GAIN");
      apb_check(page_addr(s, PageStatus), 32'h0000_3F3F, 32'h0000_0010, "page STATUS");
      apb_check(page_addr(s, PageError), 32'h0003_FFFF, 32'h0, "ERROR");
      apb_check(page_addr(s, PageIrqEnable), 32'h0000_0007, 32'h0, "IRQ_ENABLE");
      apb_check(page_addr(s, PageIrqStatus), 32'h0000_0007, 32'h0, "IRQ_STATUS");
      apb_check(page_addr(s, PageFenceCount), 32'h0000_FFFF, 32'h0, "FENCE_COUNT");
      apb_check(page_addr(s, PageJobCount), 32'h0000_FFFF, 32'h0, "JOB_COUNT");
    end

    // clamps
    apb_write(page_addr(0, PageSliceMax), 32'd5000);
    apb_check(page_addr(0, PageSliceMax), 32'h0000_1FFF, 32'd4096, "SLICE_MAX clamp");
    apb_write(page_addr(0, PageMstrTimeout), {4'h0, 12'd3000, 4'h0, 12'd2500});
    apb_check(page_addr(0, PageMstrTimeout), 32'h0FFF_0FFF, {4'h0, 12'd2000, 4'h0, 12'd2000},
              "MSTR_TIMEOUT clamp");

    // tables read back
    write_step(KIND_RD_CENTER, 3, step_sweep(DLY_RD_DQ, 1'b0, 1'b0, 3, 0, 4, 4, 4, 16'hA5C3));
    apb_check(step_addr(KIND_RD_CENTER, 3), 32'hFFFF_FFFF, 32'h0404_A5C3, "step entry low");
    apb_check(step_addr(KIND_RD_CENTER, 3) + 16'd4, 32'hFFFF_FFFF, 32'h5003_0004,
              "step entry high");
    apb_write(mr_addr(5), 32'h0000_3C19);
    apb_check(mr_addr(5), 32'h0000_FFFF, 32'h0000_3C19, "MR table entry");

    // unmapped addresses and partial strobes
    apb_expect_error(1'b0, 16'h0100, 32'h0, 4'h0);
    apb_expect_error(1'b0, 16'h0800, 32'h0, 4'h0);
    apb_expect_error(1'b1, 16'h0800, 32'h1, 4'hF);
    apb_expect_error(1'b0, 16'h3080, 32'h0, 4'h0);
    apb_expect_error(1'b0, 16'h8000, 32'h0, 4'h0);
    apb_expect_error(1'b0, 16'hF000, 32'h0, 4'h0);
    apb_expect_error(1'b0, shadow_addr(0, 0, 0, 13), 32'h0, 4'h0);
    if (NumSubch < MaxSubch) apb_expect_error(1'b0, page_addr(NumSubch, PageCtrl), 32'h0, 4'h0);
    if (NumRanks < MaxRanks) apb_expect_error(1'b0, shadow_addr(0, NumRanks, 0, 0), 32'h0, 4'h0);
    apb_expect_error(1'b1, GlbQuantum, 32'd512, 4'h3);
    apb_check(GlbQuantum, 32'h0000_0FFF, 32'd256, "QUANTUM after a partial-strobe write");
  endtask

  // Main
  initial begin
    string name;
    int unsigned seed;
    cycle = 0;
    cycle_budget = 1000000;
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    window_mismatches = 0;
    first_window_mismatch = "";
    phymstr_req_q = '0;
    phyupd_req_q = '0;
    for (int s = 0; s < NumSubch; s++) begin
      expect_window[s] = 1'b0;
      check_fields[s] = 1'b0;
      expect_cs_state[s] = '0;
      expect_type[s] = '0;
    end

    if (!$value$plusargs("test=%s", name)) name = "none";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_name = name;
    test_seed = seed;
    void'($urandom(seed));

    for (int s = 0; s < MaxSubch; s++) begin
      plants[s] = new(NumRanks, NumNibbles, NumCodes);
      mstr_mc[s] = new();
      upd_mc[s] = new();
    end
    clear_monitor();

    // reset is asserted with an edge so the asynchronous reset takes
    #1 rst_n = 1'b0;
    @(posedge clk);

    case (name)
      "apb_basic": test_apb_basic();
      "rd_center": test_rd_center(1'b0);
      "rd_center_wrap": test_rd_center(1'b1);
      default: tb_fail($sformatf("unknown test '%s'", name));
    endcase

    tb_pass();
    $finish;
  end

  final begin
    if (!verdict_given)
      $display("TEST FAILED: %s seed=%0d: ended without a verdict at cycle %0d", test_name,
               test_seed, cycle);
  end

endmodule
