// Gate-level test of the synthesized coc_top netlist in Icarus, from X

`timescale 1ns / 10ps

module coc_gl_tb;
  import coc_pkg::*;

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

  // Wait states of a write to a register that no setting rule reads
  parameter int PlainWriteWaits = 1;

  localparam int NumBits = BitsPerNibble * NumNibbles;
  localparam int DataWidth = BeatsPerBurst * NumBits;
  localparam int NumCodes = 1 << CodeWidth;
  localparam int UiCodes = NumCodes / 2;

  localparam real ClockPeriod = 3.0;
  localparam int ResetCycles = 20;
  localparam int ReadyTimeout = 20000;
  localparam int IdleCycles = 2000;
  localparam int JobTimeout = 200000;

  // Register map
  localparam logic [15:0] GlobalPage = 16'h0000;
  localparam logic [15:0] SubchPage = 16'h1000;
  localparam logic [15:0] StepTable = 16'h2000;
  localparam logic [15:0] ModeTable = 16'h3000;
  localparam logic [15:0] Shadow = 16'h8000;
  localparam logic [31:0] BlockId = 32'h434F4331;

  // Read centering set-up
  // The mode-register addresses are the plant's own choice, told to the
  // block only through the mode-register table.
  localparam logic [7:0] TrainingModeAddr = 8'd25;
  localparam logic [7:0] PatternLowAddr = 8'd26;
  localparam logic [7:0] PatternHighAddr = 8'd27;
  localparam logic [15:0] Pattern = 16'hA5C3;
  localparam int Hysteresis = 3;
  localparam int Bursts = 2;
  localparam int BurstGap = 3;
  localparam int Settle = 4;
  localparam int Trcd = 12;
  localparam int Trp = 8;
  localparam int Tmrd = 6;
  localparam int Bank = 5;
  localparam int Row = 291;
  localparam int ReadLatency = 24;
  localparam int AckDelay = 5;
  localparam int ReleaseDelay = 3;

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

  // Plant and memory-controller side, driven on the falling edge
  logic [NumSubch-1:0] phymstr_ack = '0;
  logic [NumSubch-1:0] phyupd_ack = '0;
  logic [NumSubch-1:0] rd_valid = '0;
  logic [RdDataWidth-1:0] rd_data = '0;
  logic cmd_ready = 1'b0;
  logic dly_ready = 1'b0;

  int errors = 0;
  int checks = 0;
  logic checking_outputs = 1'b0;
  logic expect_quiet = 1'b0;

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
    .dfi_phymstr_ack_i     (phymstr_ack),
    .dfi_phyupd_req_o      (phyupd_req),
    .dfi_phyupd_type_o     (phyupd_type),
    .dfi_phyupd_cs_state_o (phyupd_cs_state),
    .dfi_phyupd_ack_i      (phyupd_ack),
    .rd_valid_i            (rd_valid),
    .rd_data_i             (rd_data),
    .wl_valid_i            ({NumSubch{1'b0}}),
    .wl_fb_i               ({NumSubch * NumNibbles{1'b0}}),
    .gate_valid_i          ({NumSubch{1'b0}}),
    .gate_dqs_i            ({NumSubch * NumNibbles{1'b0}}),
    .pd_valid_i            ({NumSubch{1'b0}}),
    .pd_early_i            ({PdWidth{1'b0}}),
    .pd_late_i             ({PdWidth{1'b0}}),
    .cmd_valid_o           (cmd_valid),
    .cmd_ready_i           (cmd_ready),
    .cmd_o                 (cmd),
    .cmd_wdata_o           (cmd_wdata),
    .dly_valid_o           (dly_valid),
    .dly_ready_i           (dly_ready),
    .dly_write_o           (dly_write),
    .fenced_o              (fenced),
    .busy_o                (busy),
    .trained_o             (trained),
    .tracking_o            (tracking),
    .irq_o                 (irq)
  );

  cmd_t cmd_fields;
  dly_write_t write_fields;
  assign cmd_fields = cmd;
  assign write_fields = dly_write;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("gl: ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic int circ_diff(input int a, input int b);
    int d;
    d = ((a - b) % NumCodes + NumCodes) % NumCodes;
    if (d >= NumCodes / 2) d -= NumCodes;
    return d;
  endfunction

  // Control outputs
  // Requests, valids, interrupts and status must be known in every cycle
  // once reset has been applied. While the engine is left idle they must
  // also stay low.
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
      if (expect_quiet) begin
        if (phymstr_req !== '0 || phyupd_req !== '0 || cmd_valid !== 1'b0 || dly_valid !== 1'b0) begin
          fail("request or valid raised with the engine idle");
        end
        if (fenced !== '0 || busy !== '0 || tracking !== '0) begin
          fail($sformatf("status output raised with the engine idle: %b", status_outputs));
        end
      end
    end
  end

  // Plant of subchannel 0
  // Each DQ passes a read when its DQ plus DQS code lies within eye_half
  // codes of eye_center on the circle. There is no jitter, so the passing
  // codes of a bit are exactly its eye.
  int eye_center[NumBits];
  int eye_half[NumBits];
  int rd_dq_code[NumBits];
  int rd_dq_writes[NumBits];
  int rd_dqs_code[NumNibbles];
  logic [7:0] mode_reg[256];
  bit bank_open[32];
  int last_rd_dq_write;
  int plant_cycle = 0;
  int reads_in_training = 0;
  int commands = 0;
  int delay_writes = 0;
  int windows = 0;
  int upd_requests = 0;

  // Reads in flight, in issue order
  localparam int ReadSlots = 64;
  int read_due[ReadSlots];
  logic [DataWidth-1:0] read_burst[ReadSlots];
  int read_head = 0;
  int read_tail = 0;

  // Memory controller
  int ack_count = 0;
  int release_count = 0;

  function automatic bit read_passes(input int dq, input int dq_code, input int dqs_code);
    int delta;
    delta = circ_diff(dq_code + dqs_code, eye_center[dq]);
    return (delta >= -eye_half[dq]) && (delta <= eye_half[dq]);
  endfunction

  function automatic logic [DataWidth-1:0] make_read_burst();
    logic [DataWidth-1:0] data;
    logic [15:0] pattern;
    bit training;
    training = mode_reg[TrainingModeAddr][0];
    pattern = {mode_reg[PatternHighAddr], mode_reg[PatternLowAddr]};
    data = '0;
    if (training) begin
      for (int d = 0; d < NumBits; d++) begin
        bit good;
        good = read_passes(d, rd_dq_code[d], rd_dqs_code[d / BitsPerNibble]);
        for (int b = 0; b < BeatsPerBurst; b++) begin
          data[b * NumBits + d] = pattern[b] ^ d[0] ^ !good;
        end
      end
    end
    return data;
  endfunction

  function automatic logic [DataWidth-1:0] make_mrr_burst(input logic [7:0] address);
    logic [DataWidth-1:0] data;
    data = '0;
    for (int n = 0; n < NumNibbles; n++) begin
      for (int i = 0; i < 8; i++) data[i * NumBits + n * BitsPerNibble] = mode_reg[address][i];
    end
    return data;
  endfunction

  task automatic queue_read(input logic [DataWidth-1:0] data);
    if (read_tail - read_head == ReadSlots) begin
      fail("more reads in flight than the plant holds");
    end else begin
      read_due[read_tail % ReadSlots] = plant_cycle + ReadLatency;
      read_burst[read_tail % ReadSlots] = data;
      read_tail++;
    end
  endtask

  task automatic take_command();
    commands++;
    if (cmd_fields.subch != '0 || cmd_fields.rank != '0) begin
      fail($sformatf("command to subch %0d rank %0d", cmd_fields.subch, cmd_fields.rank));
    end
    case (cmd_fields.kind)
      CMD_ACT: begin
        if (bank_open[cmd_fields.bank]) fail($sformatf("ACT to open bank %0d", cmd_fields.bank));
        bank_open[cmd_fields.bank] = 1'b1;
      end
      CMD_PRE: begin
        if (cmd_fields.all_banks) begin
          for (int b = 0; b < 32; b++) bank_open[b] = 1'b0;
        end else begin
          bank_open[cmd_fields.bank] = 1'b0;
        end
      end
      CMD_RD: begin
        if (!bank_open[cmd_fields.bank]) fail($sformatf("RD to closed bank %0d", cmd_fields.bank));
        if (plant_cycle - last_rd_dq_write < Settle) begin
          fail($sformatf("RD %0d cycles after a read DQ write", plant_cycle - last_rd_dq_write));
        end
        if (mode_reg[TrainingModeAddr][0]) reads_in_training++;
        queue_read(make_read_burst());
      end
      CMD_MRW: mode_reg[cmd_fields.mr_addr] = cmd_fields.mr_data;
      CMD_MRR: queue_read(make_mrr_burst(cmd_fields.mr_addr));
      default: fail($sformatf("unexpected command kind %0d", cmd_fields.kind));
    endcase
  endtask

  task automatic take_write();
    int dq;
    delay_writes++;
    if (write_fields.subch != '0 || write_fields.rank != '0 ||
        write_fields.nibble >= NumNibbles) begin
      fail($sformatf("delay write to subch %0d rank %0d nibble %0d", write_fields.subch,
                     write_fields.rank, write_fields.nibble));
    end else begin
      dq = write_fields.nibble * BitsPerNibble + write_fields.bit_sel;
      case (write_fields.field)
        DLY_RD_DQ: begin
          rd_dq_code[dq] = write_fields.code;
          rd_dq_writes[dq]++;
          last_rd_dq_write = plant_cycle;
        end
        DLY_RD_DQS: rd_dqs_code[write_fields.nibble] = write_fields.code;
        default: ;
      endcase
    end
  endtask

  // Inputs change a quarter period after the falling edge is passed, and
  // transfers are sampled a quarter period before the rising edge, once the
  // outputs have settled on the new inputs.
  always @(negedge clk) begin
    plant_cycle++;

    // PHY-master acknowledge after AckDelay cycles, release after ReleaseDelay
    if (!phymstr_ack[0]) begin
      ack_count = phymstr_req[0] ? ack_count + 1 : 0;
      if (ack_count > AckDelay) begin
        phymstr_ack[0] = 1'b1;
        ack_count = 0;
        windows++;
      end
    end else begin
      release_count = phymstr_req[0] ? 0 : release_count + 1;
      if (release_count > ReleaseDelay) begin
        phymstr_ack[0] = 1'b0;
        release_count = 0;
      end
    end
    if (phyupd_req !== '0 && checking_outputs && rst_n) upd_requests++;

    // Ready one cycle in seven low on the command port, one in five on the delay port
    cmd_ready = (plant_cycle % 7) != 3;
    dly_ready = (plant_cycle % 5) != 1;

    // Read data due in this cycle
    rd_valid = '0;
    if (read_tail != read_head && read_due[read_head % ReadSlots] <= plant_cycle) begin
      rd_valid[0] = 1'b1;
      rd_data[DataWidth-1:0] = read_burst[read_head % ReadSlots];
      read_head++;
    end

    #(ClockPeriod / 4);
    if (rst_n) begin
      if (cmd_valid === 1'b1 && !(phymstr_req[0] && phymstr_ack[0])) begin
        fail("command valid outside a granted PHY-master window");
      end
      if (dly_valid === 1'b1 && !(phymstr_req[0] && phymstr_ack[0])) begin
        fail("delay write valid outside a granted PHY-master window");
      end
      if (cmd_valid === 1'b1 && cmd_ready) take_command();
      if (dly_valid === 1'b1 && dly_ready) take_write();
    end
  end

  // Eyes
  // Widths 2*half+1 from 0.3 to 0.6 UI and centers skewed by up to 1 UI.
  // Every fifth bit is centered within two codes of zero, so its eye wraps.
  int unsigned eye_seed = 32'h1F2E_3D4C;

  function automatic int unsigned next_draw();
    eye_seed ^= eye_seed << 13;
    eye_seed ^= eye_seed >> 17;
    eye_seed ^= eye_seed << 5;
    return eye_seed;
  endfunction

  task automatic make_eyes();
    int min_half;
    int max_half;
    int base;
    min_half = (3 * UiCodes + 9) / 20;
    max_half = (6 * UiCodes - 10) / 20;
    base = max_half + 2 + int'(next_draw() % 8);
    for (int d = 0; d < NumBits; d++) begin
      eye_half[d] = min_half + int'(next_draw() % (max_half - min_half + 1));
      if (d % 5 == 0) begin
        eye_center[d] = (NumCodes - 2 + int'(next_draw() % 5)) % NumCodes;
      end else begin
        eye_center[d] = base + int'(next_draw() % (UiCodes + 1));
      end
      rd_dq_code[d] = 0;
      rd_dq_writes[d] = 0;
    end
    for (int n = 0; n < NumNibbles; n++) rd_dqs_code[n] = 0;
    for (int a = 0; a < 256; a++) mode_reg[a] = 8'h00;
    for (int b = 0; b < 32; b++) bank_open[b] = 1'b0;
    last_rd_dq_write = -Settle;
  endtask

  // Expected centers
  // The eye rule of the design specification on the plant's own passing
  // codes: the longest run of passing codes on the circle wins, and its
  // center is the midpoint, rounded down from the run's first code.
  int expected_center[NumBits];
  bit pass_map[NumCodes];

  task automatic expect_centers();
    for (int d = 0; d < NumBits; d++) begin
      int best_start;
      int best_length;
      best_start = -1;
      best_length = 0;
      for (int c = 0; c < NumCodes; c++) begin
        pass_map[c] = read_passes(d, c, rd_dqs_code[d / BitsPerNibble]);
      end
      for (int c = 0; c < NumCodes; c++) begin
        if (pass_map[c] && !pass_map[(c + NumCodes - 1) % NumCodes]) begin
          int length;
          length = 0;
          while (length < NumCodes && pass_map[(c + length) % NumCodes]) length++;
          if (length > best_length) begin
            best_start = c;
            best_length = length;
          end
        end
      end
      expected_center[d] = (best_length == 0) ? -1 :
                           (best_start + (best_length - 1) / 2) % NumCodes;
    end
  endtask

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

  task automatic read_word(input logic [15:0] address, output logic [31:0] value);
    logic error;
    int waits;
    apb(1'b0, address, '0, value, error, waits);
    if (error !== 1'b0) fail($sformatf("pslverr on read at 0x%04h", address));
  endtask

  task automatic expect_write(input logic [15:0] address, input logic [31:0] data,
                              input string name);
    logic [31:0] value;
    logic error;
    int waits;
    apb(1'b1, address, data, value, error, waits);
    if (error !== 1'b0) fail($sformatf("%s: pslverr on write", name));
    if (waits != PlainWriteWaits) begin
      fail($sformatf("%s: %0d wait states, expected %0d", name, waits, PlainWriteWaits));
    end
  endtask

  task automatic write_word(input logic [15:0] address, input logic [31:0] data);
    logic [31:0] value;
    logic error;
    int waits;
    apb(1'b1, address, data, value, error, waits);
    if (error !== 1'b0) fail($sformatf("pslverr on write of 0x%08h at 0x%04h", data, address));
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
    expect_read(page + 16'h1C, {16'd32, 16'd64}, "MSTR_TIMEOUT");
    expect_read(page + 16'h20, {8'd8, 8'd32, 16'd200}, "UPD_TIMEOUT");
    expect_read(page + 16'h24, 32'd64, "RECOVER_TIME");
    expect_read(page + 16'h28, 32'd32, "DATA_TIMEOUT");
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
    expect_read(page + 16'h54, 32'(1 << (CodeWidth - 1)), "HOST_VREF");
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
    expect_error(1'b1, page + 16'h58, "unmapped page offset");
  endtask

  // Step-table entries, laid out by the interface specification
  task automatic write_step(input int kind, input int entry, input logic [63:0] value);
    logic [15:0] address;
    address = StepTable + 16'(kind * 16'h100 + entry * 8);
    write_word(address, value[31:0]);
    write_word(address + 16'd4, value[63:32]);
  endtask

  function automatic logic [63:0] step_mrw(input int index, input int wait_cycles);
    logic [63:0] entry;
    entry = '0;
    entry[63:60] = OP_MRW;
    entry[20:16] = 5'(index);
    entry[15:0] = 16'(wait_cycles);
    return entry;
  endfunction

  function automatic logic [63:0] step_cmd(input cmd_kind_e kind, input bit all_banks,
                                           input int bank, input int row,
                                           input int wait_cycles);
    logic [63:0] entry;
    entry = '0;
    entry[63:60] = OP_CMD;
    entry[42:40] = kind;
    entry[39] = all_banks;
    entry[38:34] = 5'(bank);
    entry[33:16] = 18'(row);
    entry[15:0] = 16'(wait_cycles);
    return entry;
  endfunction

  function automatic logic [63:0] step_sweep();
    logic [63:0] entry;
    entry = '0;
    entry[63:60] = OP_SWEEP;
    entry[55:53] = DLY_RD_DQ;
    entry[50:48] = 3'(Hysteresis);
    entry[39:32] = 8'(Bursts);
    entry[31:24] = 8'(BurstGap);
    entry[23:16] = 8'(Settle);
    entry[15:0] = Pattern;
    return entry;
  endfunction

  // Tables of one read centering job. Every other kind ends at once.
  task automatic program_tables();
    write_word(ModeTable + 16'h00, {16'h0, 8'h01, TrainingModeAddr});
    write_word(ModeTable + 16'h04, {16'h0, Pattern[7:0], PatternLowAddr});
    write_word(ModeTable + 16'h08, {16'h0, Pattern[15:8], PatternHighAddr});
    write_word(ModeTable + 16'h0C, {16'h0, 8'h00, TrainingModeAddr});
    for (int kind = 0; kind < NumKinds; kind++) write_step(kind, 0, 64'd0);
    write_step(KIND_RD_CENTER, 0, step_mrw(0, Tmrd));
    write_step(KIND_RD_CENTER, 1, step_mrw(1, Tmrd));
    write_step(KIND_RD_CENTER, 2, step_mrw(2, Tmrd));
    write_step(KIND_RD_CENTER, 3, step_cmd(CMD_ACT, 1'b0, Bank, Row, Trcd));
    write_step(KIND_RD_CENTER, 4, step_sweep());
    write_step(KIND_RD_CENTER, 5, {OP_EPILOGUE, 60'd0});
    write_step(KIND_RD_CENTER, 6, step_cmd(CMD_PRE, 1'b1, 0, 0, Trp));
    write_step(KIND_RD_CENTER, 7, step_mrw(3, Tmrd));
    write_step(KIND_RD_CENTER, 8, 64'd0);
  endtask

  // One read centering job of subchannel 0, rank 0
  task automatic read_centering();
    logic [31:0] value;
    int start;
    int misses;
    int wrapped;

    // The command port drops its ready one cycle in seven, which a 2,048-cycle
    // slice counts as port stalls, so the limit and the quantum are raised to
    // settings inside the setting rules
    program_tables();
    write_word(GlobalPage + 16'h24, 32'd1023);
    write_word(GlobalPage + 16'h10, 32'd400);
    write_word(SubchPage + 16'h18, 32'd2048);
    write_word(SubchPage + 16'h28, 32'd48);
    write_word(SubchPage + 16'h4C, 32'h2);
    write_word(SubchPage + 16'h00, 32'h1);
    expect_quiet = 1'b0;
    write_word(GlobalPage + 16'h08, 32'h1);

    // After reset the record is dirty, so the first window is the cleanup
    start = cycle;
    do begin
      repeat (64) @(negedge clk);
      read_word(SubchPage + 16'h40, value);
      if (cycle - start > JobTimeout) begin
        fail("dirty record not cleaned");
        break;
      end
    end while (value[4] === 1'b1);
    $display("gl: cleanup done after %0d cycles in %0d windows", cycle - start, windows);
    if (windows == 0) fail("dirty record cleared without a PHY-master window");

    // The job
    start = cycle;
    write_word(SubchPage + 16'h04, {20'h0, 4'b0001, 1'b0, 7'(1 << KIND_RD_CENTER)});
    do begin
      repeat (200) @(negedge clk);
      read_word(SubchPage + 16'h6C, value);
      if (cycle - start > JobTimeout) begin
        fail("read centering job not done");
        break;
      end
    end while (value[15:0] === 16'd0);
    $display("gl: job done after %0d cycles, %0d windows in all, %0d commands, %0d delay writes, %0d training reads",
             cycle - start, windows, commands, delay_writes, reads_in_training);
    repeat (16) @(negedge clk);

    // Status and interrupt
    if (value[15:0] !== 16'd1) fail($sformatf("JOB_COUNT %0d after one job", value[15:0]));
    if (trained[0] !== 1'b1 || busy[0] !== 1'b0 || fenced[0] !== 1'b0) begin
      fail($sformatf("trained %b busy %b fenced %b after the job", trained[0], busy[0], fenced[0]));
    end
    if (irq[0] !== 1'b1) fail("job-done interrupt not raised");
    read_word(SubchPage + 16'h40, value);
    if (value[4:0] !== 5'b00100) fail($sformatf("page STATUS 0x%08h after the job", value));
    expect_read(SubchPage + 16'h44, 32'h0, "ERROR after the job");
    expect_read(SubchPage + 16'h50, 32'h2, "IRQ_STATUS after the job");
    if (reads_in_training < NumCodes * Bursts) begin
      fail($sformatf("%0d training reads, a sweep of %0d codes needs %0d", reads_in_training,
                     NumCodes, NumCodes * Bursts));
    end
    if (upd_requests != 0) fail("PHY-update requested with tracking off");

    // Every center against the model, at the port and in the shadow
    expect_centers();
    misses = 0;
    wrapped = 0;
    for (int d = 0; d < NumBits; d++) begin
      logic [15:0] address;
      address = Shadow + 16'((d / BitsPerNibble) * 16'h40 + (d % BitsPerNibble) * 4);
      read_word(address, value);
      if (circ_diff(eye_center[d], 0) <= eye_half[d] && circ_diff(eye_center[d], 0) >= -eye_half[d]) begin
        wrapped++;
      end
      if (expected_center[d] < 0 || rd_dq_writes[d] == 0 || rd_dq_code[d] != expected_center[d] ||
          value[8:0] !== {1'b1, 8'(expected_center[d])} ||
          circ_diff(expected_center[d], eye_center[d]) > 1 ||
          circ_diff(expected_center[d], eye_center[d]) < -1) begin
        misses++;
        fail($sformatf("dq %0d: committed %0d after %0d writes, shadow 0x%03h, expected %0d, true center %0d half %0d",
                       d, rd_dq_code[d], rd_dq_writes[d], value[8:0], expected_center[d],
                       eye_center[d], eye_half[d]));
      end
    end
    $display("gl: %0d centers checked, %0d misses, %0d eyes wrapped past code zero", NumBits,
             misses, wrapped);

    // Quiet again once the status is cleared
    write_word(SubchPage + 16'h50, 32'h2);
    repeat (4) @(negedge clk);
    if (irq[0] !== 1'b0) fail("interrupt still raised after the status was cleared");
    expect_quiet = 1'b1;
    repeat (500) @(negedge clk);
  endtask

  logic [31:0] params;
  logic [31:0] first_read;
  logic first_error;
  int first_waits;

  initial begin
    params = {4'b0, 4'(CodeWidth), 4'b0, 4'(NumRanks), 4'b0, 4'(NumNibbles), 4'b0, 4'(NumSubch)};
    make_eyes();

    // Reset from X
    // Every flop and RAM word starts unknown. The inputs are quiet from the
    // start, and the checks begin after the second rising edge with rst_n
    // low, at which the block takes its reset.
    repeat (2) @(negedge clk);
    checking_outputs = 1'b1;
    expect_quiet = 1'b1;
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
    expect_read(GlobalPage + 16'h10, 32'd135, "QUANTUM");
    expect_read(GlobalPage + 16'h14, 32'd65536, "BUDGET_WINDOW");
    expect_read(GlobalPage + 16'h18, 32'd444, "SLICE_MIN");
    expect_read(GlobalPage + 16'h1C, 32'd64, "RELEASE_ALLOW");
    expect_read(GlobalPage + 16'h20, 32'h0, "IRQ_SUMMARY");
    expect_read(GlobalPage + 16'h24, 32'd16, "PORT_STALL");
    expect_error(1'b0, GlobalPage + 16'h28, "unmapped global offset");

    // Pages of the first and last subchannel
    check_page(SubchPage);
    if (NumSubch > 1) check_page(SubchPage + 16'((NumSubch - 1) * 16'h100));

    // Tables and shadow after the sweep
    begin
      logic [31:0] value;
      read_word(StepTable, value);
      if (value !== 32'h0) fail($sformatf("step table word 0x%08h", value));
      read_word(StepTable + 16'h0704, value);
      if (value !== 32'h0) fail($sformatf("last step table word 0x%08h", value));
      read_word(ModeTable + 16'h007C, value);
      if (value !== 32'h0) fail($sformatf("mode-register entry 0x%08h", value));
      read_word(Shadow + 16'h0030, value);
      if (value !== 32'h0) fail($sformatf("shadow slot 0x%08h", value));
    end
    expect_error(1'b1, Shadow, "shadow write");

    // Engine left idle
    repeat (IdleCycles) @(negedge clk);
    expect_read(GlobalPage + 16'h0C, 32'h3, "STATUS after idle");

    // Read centering against the plant
    read_centering();

    if (errors == 0 && checks > IdleCycles) begin
      $display("gl: PASS, %0d cycles of output checks", checks);
    end else begin
      $display("gl: FAIL, %0d errors, %0d cycles of output checks", errors, checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(ClockPeriod * 600000);
    $display("gl: FAIL, watchdog");
    $finish;
  end

endmodule
