// Gate-level test of the synthesized coc_top netlist in Icarus, from X

`timescale 1ns / 10ps

module coc_gl_tb;

  // Build and the port widths of the flat netlist
  parameter int NumSubch = 1;
  parameter int NumNibbles = 5;
  parameter int NumRanks = 1;
  parameter int CodeWidth = 6;
  parameter int RdDataWidth = 1;
  parameter int PdWidth = 1;
  parameter int CmdWidth = 1;
  parameter int WdataWidth = 1;
  parameter int DlyWidth = 1;

  localparam real ClockPeriod = 3.0;
  localparam int ResetCycles = 20;
  localparam int ReadyTimeout = 20000;
  localparam int IdleCycles = 2000;

  // Register map
  localparam logic [15:0] GlobalPage = 16'h0000;
  localparam logic [15:0] SubchPage = 16'h1000;
  localparam logic [15:0] StepTable = 16'h2000;
  localparam logic [15:0] ModeTable = 16'h3000;
  localparam logic [15:0] Shadow = 16'h8000;
  localparam logic [31:0] BlockId = 32'h434F4331;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  wire [NumSubch-1:0] phymstr_req;
  wire [2*NumSubch-1:0] phymstr_type;
  wire [NumSubch*NumRanks-1:0] phymstr_cs_state;
  wire [NumSubch-1:0] phyupd_req;
  wire [2*NumSubch-1:0] phyupd_type;
  wire [NumSubch*NumRanks-1:0] phyupd_cs_state;
  wire cmd_valid;
  wire [CmdWidth-1:0] cmd;
  wire [WdataWidth-1:0] cmd_wdata;
  wire dly_valid;
  wire [DlyWidth-1:0] dly_write;
  wire [NumSubch-1:0] fenced;
  wire [NumSubch-1:0] busy;
  wire [NumSubch-1:0] trained;
  wire [NumSubch-1:0] tracking;
  wire [NumSubch-1:0] irq;

  int errors = 0;
  int checks = 0;
  logic checking_outputs = 1'b0;

  int cycle = 0;

  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) cycle++;

  // The flat netlist has no parameters, and COC_GL_RTL runs the bench on
  // the RTL instead, to check the bench itself.
`ifdef COC_GL_RTL
  coc_top #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth)
  ) u_dut (
`else
  coc_top u_dut (
`endif
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .psel_i                (psel),
    .penable_i             (penable),
    .pwrite_i              (pwrite),
    .paddr_i               (paddr),
    .pwdata_i              (pwdata),
    .pstrb_i               (pstrb),
    .pprot_i               (pprot),
    .prdata_o              (prdata),
    .pready_o              (pready),
    .pslverr_o             (pslverr),
    .dfi_phymstr_req_o     (phymstr_req),
    .dfi_phymstr_type_o    (phymstr_type),
    .dfi_phymstr_cs_state_o(phymstr_cs_state),
    .dfi_phymstr_ack_i     ({NumSubch{1'b0}}),
    .dfi_phyupd_req_o      (phyupd_req),
    .dfi_phyupd_type_o     (phyupd_type),
    .dfi_phyupd_cs_state_o (phyupd_cs_state),
    .dfi_phyupd_ack_i      ({NumSubch{1'b0}}),
    .rd_valid_i            ({NumSubch{1'b0}}),
    .rd_data_i             ({RdDataWidth{1'b0}}),
    .wl_valid_i            ({NumSubch{1'b0}}),
    .wl_fb_i               ({NumSubch * NumNibbles{1'b0}}),
    .gate_valid_i          ({NumSubch{1'b0}}),
    .gate_dqs_i            ({NumSubch * NumNibbles{1'b0}}),
    .pd_valid_i            ({NumSubch{1'b0}}),
    .pd_early_i            ({PdWidth{1'b0}}),
    .pd_late_i             ({PdWidth{1'b0}}),
    .cmd_valid_o           (cmd_valid),
    .cmd_ready_i           (1'b1),
    .cmd_o                 (cmd),
    .cmd_wdata_o           (cmd_wdata),
    .dly_valid_o           (dly_valid),
    .dly_ready_i           (1'b1),
    .dly_write_o           (dly_write),
    .fenced_o              (fenced),
    .busy_o                (busy),
    .trained_o             (trained),
    .tracking_o            (tracking),
    .irq_o                 (irq)
  );

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("gl: ERROR at cycle %0d: %s", cycle, message);
  endtask

  // Control outputs
  // Requests, valids, interrupts and status must be known in every cycle
  // once reset has been applied. With no acknowledge and no job they must
  // also stay low, because the engine is left idle.
  wire [NumSubch*(6+2*NumRanks)-1:0] handshake_outputs = {
    phymstr_req, phymstr_type, phymstr_cs_state, phyupd_req, phyupd_type, phyupd_cs_state
  };
  wire [5*NumSubch-1:0] status_outputs = {fenced, busy, trained, tracking, irq};
  wire [1:0] apb_outputs = {pready, pslverr};

  always @(negedge clk) begin
    if (checking_outputs) begin
      checks++;
      // Icarus 13 reports a concatenation of known nets as unknown in
      // $isunknown, so we test the XOR reduction instead.
      if ((^{handshake_outputs, status_outputs, apb_outputs, cmd_valid, dly_valid}) === 1'bx) begin
        fail($sformatf("control output unknown: handshake %b status %b apb %b cmd_valid %b dly_valid %b",
                       handshake_outputs, status_outputs, apb_outputs, cmd_valid, dly_valid));
      end
      if (phymstr_req !== '0 || phyupd_req !== '0 || cmd_valid !== 1'b0 || dly_valid !== 1'b0) begin
        fail("request or valid raised with the engine idle");
      end
      if (fenced !== '0 || busy !== '0 || trained !== '0 || tracking !== '0 || irq !== '0) begin
        fail($sformatf("status output not at its reset value: %b", status_outputs));
      end
    end
  end

  // APB
  // Inputs change on the falling edge, clear of the sampling edge.
  task automatic apb(input logic write, input logic [15:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output logic error, output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    while (pready !== 1'b1) begin
      if (pready !== 1'b0) fail($sformatf("pready unknown at 0x%04h", address));
      if (waits == ReadyTimeout) begin
        fail($sformatf("no pready within %0d cycles at 0x%04h", ReadyTimeout, address));
        break;
      end
      waits++;
      @(negedge clk);
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] expected,
                             input string name);
    logic [31:0] value;
    logic error;
    int waits;
    apb(1'b0, address, '0, value, error, waits);
    if (error !== 1'b0) fail($sformatf("%s: pslverr on read", name));
    if (value !== expected) begin
      fail($sformatf("%s at 0x%04h: read 0x%08h, expected 0x%08h", name, address, value, expected));
    end
    if (waits != 1) fail($sformatf("%s: %0d wait states, expected 1", name, waits));
  endtask

  task automatic expect_write(input logic [15:0] address, input logic [31:0] data,
                              input string name);
    logic [31:0] value;
    logic error;
    int waits;
    apb(1'b1, address, data, value, error, waits);
    if (error !== 1'b0) fail($sformatf("%s: pslverr on write", name));
    if (waits != 4) fail($sformatf("%s: %0d wait states, expected 4", name, waits));
  endtask

  task automatic expect_error(input logic write, input logic [15:0] address, input string name);
    logic [31:0] value;
    logic error;
    int waits;
    apb(write, address, '0, value, error, waits);
    if (error !== 1'b1) fail($sformatf("%s at 0x%04h: no pslverr", name, address));
  endtask

  task automatic check_page(input logic [15:0] page);
    expect_read(page + 16'h00, 32'h0, "CTRL");
    expect_read(page + 16'h04, 32'h0, "JOB_INITIAL");
    expect_read(page + 16'h08, 32'h0, "JOB_FIRMWARE");
    expect_read(page + 16'h0C, 32'h0, "JOB_PERIODIC");
    expect_read(page + 16'h10, 32'd4, "WEIGHT");
    expect_read(page + 16'h14, 32'd65536, "BUDGET");
    expect_read(page + 16'h18, 32'd4096, "SLICE_MAX");
    expect_read(page + 16'h1C, {16'd200, 16'd200}, "MSTR_TIMEOUT");
    expect_read(page + 16'h20, {8'd8, 8'd32, 16'd200}, "UPD_TIMEOUT");
    expect_read(page + 16'h24, 32'd64, "RECOVER_TIME");
    expect_read(page + 16'h28, 32'd256, "DATA_TIMEOUT");
    expect_read(page + 16'h2C, 32'h0, "PERIODIC_TIMER");
    expect_read(page + 16'h30, 32'h0, "MSTR_CFG");
    expect_read(page + 16'h34, {16'h0, 8'd2, 8'd16}, "TRACK_GAIN");
    expect_read(page + 16'h38, {16'd4096, 8'h0, 4'd1, 4'd1}, "TRACK_CTRL");
    expect_read(page + 16'h3C, 32'd256, "WR_DRIFT_GAIN");
    expect_read(page + 16'h40, 32'h10, "STATUS");
    expect_read(page + 16'h44, 32'h0, "ERROR");
    expect_read(page + 16'h48, 32'h0, "ERROR_INFO");
    expect_read(page + 16'h4C, 32'h0, "IRQ_ENABLE");
    expect_read(page + 16'h50, 32'h0, "IRQ_STATUS");
    expect_read(page + 16'h60, 32'h0, "FENCE_COUNT");
    expect_read(page + 16'h64, 32'h0, "REFUSAL_COUNT");
    expect_read(page + 16'h68, 32'h0, "UPDATE_COUNT");
    expect_read(page + 16'h6C, 32'h0, "JOB_COUNT");
    expect_read(page + 16'h70, 32'h0, "MISSED_COUNT");
    expect_read(page + 16'h74, 32'h0, "DROPPED_COUNT");

    // One write and its readback
    expect_write(page + 16'h4C, 32'hFFFF_FFFF, "IRQ_ENABLE");
    expect_read(page + 16'h4C, 32'hF, "IRQ_ENABLE");
    expect_write(page + 16'h4C, 32'h0, "IRQ_ENABLE");
    expect_read(page + 16'h4C, 32'h0, "IRQ_ENABLE");
    expect_error(1'b1, page + 16'h54, "unmapped page offset");
  endtask

  logic [31:0] params;
  logic [31:0] first_read;
  logic first_error;
  int first_waits;

  initial begin
    params = {4'b0, 4'(CodeWidth), 4'b0, 4'(NumRanks), 4'b0, 4'(NumNibbles), 4'b0, 4'(NumSubch)};

    // Reset from X
    // Every flop and RAM word starts unknown. The inputs are quiet from the
    // start, and the checks begin once the asynchronous reset has acted.
    repeat (2) @(negedge clk);
    checking_outputs = 1'b1;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    // First access waits for the initialization sweep
    apb(1'b0, GlobalPage + 16'h00, '0, first_read, first_error, first_waits);
    if (first_error !== 1'b0 || first_read !== BlockId) begin
      fail($sformatf("first ID read 0x%08h pslverr %b", first_read, first_error));
    end
    $display("gl: first access after reset done after %0d wait states", first_waits);

    // Global page
    expect_read(GlobalPage + 16'h00, BlockId, "ID");
    expect_read(GlobalPage + 16'h04, params, "PARAMS");
    expect_read(GlobalPage + 16'h08, 32'h0, "CTRL");
    expect_read(GlobalPage + 16'h0C, 32'h3, "STATUS");
    expect_read(GlobalPage + 16'h10, 32'd128, "QUANTUM");
    expect_read(GlobalPage + 16'h14, 32'd65536, "BUDGET_WINDOW");
    expect_read(GlobalPage + 16'h18, 32'd128, "SLICE_MIN");
    expect_read(GlobalPage + 16'h1C, 32'd64, "RELEASE_ALLOW");
    expect_read(GlobalPage + 16'h20, 32'h0, "IRQ_SUMMARY");
    expect_error(1'b0, GlobalPage + 16'h24, "unmapped global offset");

    // Pages of the first and last subchannel
    check_page(SubchPage);
    if (NumSubch > 1) check_page(SubchPage + 16'((NumSubch - 1) * 16'h100));

    // Tables and shadow after the sweep
    begin
      logic [31:0] value;
      logic error;
      int waits;
      apb(1'b0, StepTable, '0, value, error, waits);
      if (error !== 1'b0 || value !== 32'h0) fail($sformatf("step table word 0x%08h", value));
      apb(1'b0, StepTable + 16'h0704, '0, value, error, waits);
      if (error !== 1'b0 || value !== 32'h0) fail($sformatf("last step table word 0x%08h", value));
      apb(1'b0, ModeTable + 16'h007C, '0, value, error, waits);
      if (error !== 1'b0 || value !== 32'h0) fail($sformatf("mode-register entry 0x%08h", value));
      apb(1'b0, Shadow + 16'h0030, '0, value, error, waits);
      if (error !== 1'b0 || value !== 32'h0) fail($sformatf("shadow slot 0x%08h", value));
    end
    expect_error(1'b1, Shadow, "shadow write");

    // Engine left idle
    repeat (IdleCycles) @(negedge clk);
    expect_read(GlobalPage + 16'h0C, 32'h3, "STATUS after idle");

    if (errors == 0 && checks > IdleCycles) begin
      $display("gl: PASS, %0d cycles of output checks", checks);
    end else begin
      $display("gl: FAIL, %0d errors, %0d cycles of output checks", errors, checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(ClockPeriod * 200000);
    $display("gl: FAIL, watchdog");
    $finish;
  end

endmodule
