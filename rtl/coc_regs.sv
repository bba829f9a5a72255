// APB register block of Cochin-PHY
//
// We decode each access in its setup phase and answer from flops at least one
// cycle later. Register accesses take one wait state, except writes to the
// registers the setting rules read, which wait for the checker's verdict.
// Step-table reads and writes wait for cycles in which the sequencer leaves
// the table RAM free, and shadow reads go out to coc_dly and come back. After reset the table RAM
// is swept to zero, and every access stretches until that sweep and the other
// units' sweeps are done.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_regs
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  parameter int unsigned ApbAddrWidth = 16
) (
  input  logic clk_i,
  input  logic rst_ni,

  // APB4 completer
  input  logic psel_i,
  input  logic penable_i,
  input  logic pwrite_i,
  input  logic [ApbAddrWidth-1:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [3:0] pstrb_i,
  input  logic [2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,

  // Configuration
  output glb_cfg_t glb_cfg_o,
  output page_cfg_t [NumSubch-1:0] page_cfg_o,
  output logic [NumSubch-1:0] job_submit_o,
  output job_t [NumSubch-1:0] job_o,
  output logic [NumSubch-1:0] recover_o,

  // Step table, read by the sequencer with one cycle of latency and priority over APB
  input  logic step_rd_req_i,
  input  logic [StepAddrWidth-1:0] step_rd_addr_i,
  output step_entry_t step_rd_data_o,

  // Mode-register table
  output mr_entry_t [MrTableDepth-1:0] mr_table_o,

  // Shadow readback through the lowest-priority read port of coc_dly
  output logic shadow_rd_req_o,
  output shadow_addr_t shadow_rd_addr_o,
  input  logic shadow_rd_gnt_i,
  input  logic shadow_rd_valid_i,
  input  shadow_word_t shadow_rd_data_i,

  // Initialization and engine state
  input  logic ram_init_done_i,
  output logic init_done_o,
  input  logic engine_idle_i,
  input  logic owner_valid_i,
  input  subch_id_t owner_i,

  // Status from the units
  input  sched_status_t [NumSubch-1:0] sched_status_i,
  input  dfi_status_t [NumSubch-1:0] dfi_status_i,
  input  seq_status_t [NumSubch-1:0] seq_status_i,
  input  track_status_t [NumSubch-1:0] track_status_i,

  output logic [NumSubch-1:0] irq_o
);

  localparam int unsigned WordWidth = 32;
  localparam int unsigned StrbWidth = WordWidth / 8;
  localparam int unsigned MapAddrWidth = 16;
  localparam int unsigned OffsetWidth = 6;
  localparam int unsigned SlotWidth = 4;
  localparam logic [31:0] BlockId = 32'h434F_4331;
  localparam logic [MaxCodeWidth-1:0] CodeMask = MaxCodeWidth'((1 << CodeWidth) - 1);

  // Address map, by address bits [15:12]. Every address with bit 15 set
  // belongs to the shadow readback window.
  localparam logic [3:0] MapGlobal = 4'h0;
  localparam logic [3:0] MapPage = 4'h1;
  localparam logic [3:0] MapStep = 4'h2;
  localparam logic [3:0] MapMr = 4'h3;

  // Page STATUS word and the bit that flags a page outside the fairness rule
  localparam logic [OffsetWidth-1:0] PageStatusOffset = 6'h10;
  localparam int unsigned PageUnfairBit = 7;

  typedef enum logic [2:0] {
    REGION_NONE   = 3'd0,
    REGION_GLOBAL = 3'd1,
    REGION_PAGE   = 3'd2,
    REGION_STEP   = 3'd3,
    REGION_MR     = 3'd4,
    REGION_SHADOW = 3'd5
  } region_e;

  // Global page, word offsets
  typedef enum logic [OffsetWidth-1:0] {
    GLB_ID            = 6'h00,
    GLB_PARAMS        = 6'h01,
    GLB_CTRL          = 6'h02,
    GLB_STATUS        = 6'h03,
    GLB_QUANTUM       = 6'h04,
    GLB_BUDGET_WINDOW = 6'h05,
    GLB_SLICE_MIN     = 6'h06,
    GLB_RELEASE_ALLOW = 6'h07,
    GLB_IRQ_SUMMARY   = 6'h08,
    GLB_PORT_STALL    = 6'h09
  } glb_reg_e;

  // Shadow readback slots
  typedef enum logic [SlotWidth-1:0] {
    SLOT_RD_DQ_0     = 4'd0,
    SLOT_RD_DQ_1     = 4'd1,
    SLOT_RD_DQ_2     = 4'd2,
    SLOT_RD_DQ_3     = 4'd3,
    SLOT_WR_DQ_0     = 4'd4,
    SLOT_WR_DQ_1     = 4'd5,
    SLOT_WR_DQ_2     = 4'd6,
    SLOT_WR_DQ_3     = 4'd7,
    SLOT_RD_DQS      = 4'd8,
    SLOT_GATE_COARSE = 4'd9,
    SLOT_GATE_FINE   = 4'd10,
    SLOT_WR_DQS      = 4'd11,
    SLOT_HOST_VREF   = 4'd12
  } slot_e;

  typedef enum logic [2:0] {
    APB_IDLE        = 3'd0,
    APB_ACCESS      = 3'd1,
    APB_TABLE_READ  = 3'd2,
    APB_SHADOW_REQ  = 3'd3,
    APB_SHADOW_WAIT = 3'd4,
    APB_RESP        = 3'd5
  } apb_state_e;

  typedef enum logic {
    SWEEP_RUN  = 1'b0,
    SWEEP_DONE = 1'b1
  } sweep_state_e;

  typedef struct packed {
    logic [3:0] reserved_31_28;
    logic [3:0] code_width;
    logic [3:0] reserved_23_20;
    logic [3:0] ranks;
    logic [3:0] reserved_15_12;
    logic [3:0] nibbles;
    logic [3:0] reserved_7_4;
    logic [3:0] subch;
  } params_reg_t;

  typedef struct packed {
    logic [20:0] reserved_31_11;
    subch_id_t owner;
    logic [2:0] reserved_7_5;
    logic owner_valid;
    logic [1:0] reserved_3_2;
    logic engine_idle;
    logic init_done;
  } glb_status_reg_t;

  // Views of the word address [15:2]
  typedef struct packed {
    logic [3:0] map;
    logic [3:0] zero;
    logic [OffsetWidth-1:0] offset;
  } glb_addr_t;

  typedef struct packed {
    logic [3:0] map;
    logic zero;
    subch_id_t subch;
    logic [OffsetWidth-1:0] offset;
  } page_addr_t;

  typedef struct packed {
    logic [3:0] map;
    logic zero;
    logic [StepAddrWidth-1:0] entry;
    logic high_word;
  } step_addr_t;

  typedef struct packed {
    logic [3:0] map;
    logic [4:0] zero;
    logic [MrIndexWidth-1:0] index;
  } mr_addr_t;

  typedef struct packed {
    logic shadow;
    subch_id_t subch;
    rank_id_t rank;
    nibble_id_t nibble;
    logic [SlotWidth-1:0] slot;
  } shadow_map_t;

  localparam glb_cfg_t GlbCfgReset = '{
      engine_enable: 1'b0,
      quantum_unit: 12'd135,
      budget_window: BudgetWidth'(65536),
      slice_min: 12'd444,
      release_allowance: 10'd64,
      port_stall: 10'd16
  };

  // Setup phase
  apb_state_e state_d, state_q;
  region_e region_d, region_q;
  logic [MapAddrWidth-1:2] addr_q;
  logic write_q;
  logic strobe_error_q;
  logic setup;

  // Access phase
  logic [OffsetWidth-1:0] offset;
  logic [StepAddrWidth-1:0] step_addr;
  logic step_high_word;
  logic [MrIndexWidth-1:0] mr_index;
  logic access;
  logic respond;
  logic respond_error;
  logic [WordWidth-1:0] respond_data;
  logic commit;
  logic pready_q;
  logic pslverr_q;
  logic [WordWidth-1:0] prdata_q;

  // Registers and tables
  glb_cfg_t glb_cfg_d, glb_cfg_q;
  mr_entry_t [MrTableDepth-1:0] mr_q;
  logic [WordWidth-1:0] mr_word;
  logic [WordWidth-1:0] step_low_q;
  logic [NumSubch-1:0] page_write;
  logic [NumSubch-1:0] page_select;
  logic [NumSubch-1:0] page_mapped;
  logic [NumSubch-1:0][WordWidth-1:0] page_rdata;
  page_cfg_t [NumSubch-1:0] page_cfg;
  logic [NumSubch-1:0][SliceWidth-1:0] quantum;
  logic [NumSubch-1:0] quantum_clamped;
  logic page_hit;
  logic [WordWidth-1:0] page_word;
  logic [WordWidth-1:0] glb_word;
  logic check_done;
  logic check_refused;
  logic [NumSubch-1:0] page_unfair;
  logic walk_start;
  logic walk_busy;
  logic walk_req;
  logic [StepAddrWidth-1:0] walk_addr;
  logic [NumKinds-1:0] kind_valid;
  logic [NumKinds-1:0][12:0] kind_fixed;
  logic [NumKinds-1:0][5:0] kind_count;

  // Step table RAM port
  sweep_state_e sweep_state_q;
  logic [StepAddrWidth-1:0] sweep_addr_q;
  logic sweep_write;
  logic init_done_q;
  logic table_free;
  logic table_read;
  logic table_write;
  logic ram_req;
  logic ram_we;
  logic [StepAddrWidth-1:0] ram_addr;
  logic [StepEntryWidth-1:0] ram_wdata;
  logic [StepEntryWidth-1:0] ram_rdata;

  // Shadow readback
  logic shadow_req_q;
  shadow_addr_t shadow_addr_q;
  slot_e slot;
  logic [MaxCodeWidth-1:0] shadow_code;
  logic shadow_committed;

  // Setup decode. Only the region and the static errors are kept, the fields
  // are taken from the held address in the access phase.
  logic [MapAddrWidth-1:2] setup_addr;
  logic upper_zero;
  logic [3:0] setup_map;
  // Each view of the address reads only its own fields
  // verilator lint_off UNUSEDSIGNAL
  glb_addr_t setup_glb;
  page_addr_t setup_page;
  step_addr_t setup_step;
  mr_addr_t setup_mr;
  shadow_map_t setup_shadow;
  // verilator lint_on UNUSEDSIGNAL

  // A transfer whose setup phase fell inside our reset is picked up in its
  // access phase, so that the requester is not left waiting for ever.
  assign setup = (state_q == APB_IDLE) && psel_i;
  assign setup_addr = paddr_i[MapAddrWidth-1:2];
  assign setup_map = setup_addr[MapAddrWidth-1-:4];
  assign setup_glb = glb_addr_t'(setup_addr);
  assign setup_page = page_addr_t'(setup_addr);
  assign setup_step = step_addr_t'(setup_addr);
  assign setup_mr = mr_addr_t'(setup_addr);
  assign setup_shadow = shadow_map_t'(setup_addr);

  if (ApbAddrWidth > MapAddrWidth) begin : g_upper
    assign upper_zero = (paddr_i[ApbAddrWidth-1:MapAddrWidth] == '0);
  end else begin : g_no_upper
    assign upper_zero = 1'b1;
  end

  always_comb begin
    region_d = REGION_NONE;
    if (upper_zero) begin
      if (setup_map == MapGlobal) begin
        if (setup_glb.zero == '0 && setup_glb.offset <= GLB_PORT_STALL) begin
          region_d = REGION_GLOBAL;
        end
      end else if (setup_map == MapPage) begin
        if (!setup_page.zero && 32'(setup_page.subch) < NumSubch) begin
          region_d = REGION_PAGE;
        end
      end else if (setup_map == MapStep) begin
        if (!setup_step.zero) begin
          region_d = REGION_STEP;
        end
      end else if (setup_map == MapMr) begin
        if (setup_mr.zero == '0) begin
          region_d = REGION_MR;
        end
      end else if (setup_shadow.shadow) begin
        if (32'(setup_shadow.subch) < NumSubch && 32'(setup_shadow.rank) < NumRanks &&
            32'(setup_shadow.nibble) < NumNibbles && setup_shadow.slot <= SLOT_HOST_VREF) begin
          region_d = REGION_SHADOW;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= REGION_NONE;
      addr_q <= '0;
      write_q <= 1'b0;
      strobe_error_q <= 1'b0;
    end else if (setup) begin
      region_q <= region_d;
      addr_q <= setup_addr;
      write_q <= pwrite_i;
      strobe_error_q <= pwrite_i && (pstrb_i != {StrbWidth{1'b1}});
    end
  end

  // Access fields
  // verilator lint_off UNUSEDSIGNAL
  glb_addr_t access_glb;
  page_addr_t access_page;
  step_addr_t access_step;
  mr_addr_t access_mr;
  shadow_map_t access_shadow;
  // verilator lint_on UNUSEDSIGNAL

  assign access_glb = glb_addr_t'(addr_q);
  assign access_page = page_addr_t'(addr_q);
  assign access_step = step_addr_t'(addr_q);
  assign access_mr = mr_addr_t'(addr_q);
  assign access_shadow = shadow_map_t'(addr_q);

  assign offset = access_page.offset;
  assign step_addr = access_step.entry;
  assign step_high_word = access_step.high_word;
  assign mr_index = access_mr.index;

  // Pages
  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      page_select[s] = (region_q == REGION_PAGE) && (access_page.subch == subch_id_t'(s));
    end
  end

  assign page_hit = |(page_select & page_mapped);

  always_comb begin
    page_word = '0;
    for (int s = 0; s < NumSubch; s++) begin
      page_word |= page_select[s] ? page_rdata[s] : '0;
    end
    if (offset == PageStatusOffset) begin
      page_word[PageUnfairBit] = |(page_select & page_unfair);
    end
  end

  // Setting rules, checked on every write before it commits. The checker
  // also keeps each page's clamped quantum, which goes to the scheduler with
  // the page settings.
  coc_regs_check #(
    .NumSubch(NumSubch)
  ) u_check (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .glb_cfg_i (glb_cfg_q),
    .page_cfg_i(page_cfg),
    .kind_valid_i(kind_valid),
    .kind_fixed_i(kind_fixed),
    .kind_count_i(kind_count),
    .walk_start_o(walk_start),
    .walk_busy_i(walk_busy),
    .start_i   (setup && pwrite_i),
    .global_i  (region_d == REGION_GLOBAL),
    .page_i    (region_d == REGION_PAGE),
    .subch_i   (setup_page.subch),
    .offset_i  (setup_page.offset),
    .wdata_i   (pwdata_i),
    .commit_i  (commit && write_q && (region_q == REGION_GLOBAL || region_q == REGION_PAGE)),
    .done_o    (check_done),
    .refuse_o  (check_refused),
    .quantum_o (quantum),
    .clamped_o (quantum_clamped),
    .unfair_o  (page_unfair)
  );

  // Cost summary of the step tables, from a walk at each engine enable. A
  // write set up during the initialization sweep starts its walk at once, so
  // the walk waits for the sweep to finish.
  coc_regs_cost #(
    .NumNibbles(NumNibbles)
  ) u_cost (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (walk_start),
    .busy_o      (walk_busy),
    .rd_req_o    (walk_req),
    .rd_addr_o   (walk_addr),
    .rd_gnt_i    (table_free && sweep_state_q == SWEEP_DONE),
    .rd_data_i   (step_entry_t'(ram_rdata)),
    .kind_valid_o(kind_valid),
    .fixed_o     (kind_fixed),
    .count_o     (kind_count)
  );

  always_comb begin
    for (int s = 0; s < NumSubch; s++) begin
      page_cfg_o[s] = page_cfg[s];
      page_cfg_o[s].quantum = quantum[s];
      page_cfg_o[s].quantum_clamped = quantum_clamped[s];
    end
  end

  assign page_write = (commit && write_q) ? page_select : '0;

  for (genvar s = 0; s < NumSubch; s++) begin : g_page
    coc_regs_page #(
      .NumRanks (NumRanks),
      .CodeWidth(CodeWidth)
    ) u_page (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .offset_i       (offset),
      .write_i        (page_write[s]),
      .wdata_i        (pwdata_i),
      .mapped_o       (page_mapped[s]),
      .rdata_o        (page_rdata[s]),
      .cfg_o          (page_cfg[s]),
      .job_submit_o   (job_submit_o[s]),
      .job_o          (job_o[s]),
      .recover_o      (recover_o[s]),
      .sched_status_i (sched_status_i[s]),
      .dfi_status_i   (dfi_status_i[s]),
      .seq_status_i   (seq_status_i[s]),
      .track_status_i (track_status_i[s]),
      .irq_o          (irq_o[s])
    );
  end

  // Global page
  params_reg_t rd_params;
  glb_status_reg_t rd_glb_status;

  always_comb begin
    rd_params = '0;
    rd_params.subch = 4'(NumSubch);
    rd_params.nibbles = 4'(NumNibbles);
    rd_params.ranks = 4'(NumRanks);
    rd_params.code_width = 4'(CodeWidth);

    rd_glb_status = '0;
    rd_glb_status.init_done = init_done_q;
    rd_glb_status.engine_idle = engine_idle_i;
    rd_glb_status.owner_valid = owner_valid_i;
    rd_glb_status.owner = owner_i;
  end

  always_comb begin
    glb_word = '0;
    unique case (access_glb.offset)
      GLB_ID: glb_word = BlockId;
      GLB_PARAMS: glb_word = rd_params;
      GLB_CTRL: glb_word[0] = glb_cfg_q.engine_enable;
      GLB_STATUS: glb_word = rd_glb_status;
      GLB_QUANTUM: glb_word[11:0] = glb_cfg_q.quantum_unit;
      GLB_BUDGET_WINDOW: glb_word[BudgetWidth-1:0] = glb_cfg_q.budget_window;
      GLB_SLICE_MIN: glb_word[11:0] = glb_cfg_q.slice_min;
      GLB_RELEASE_ALLOW: glb_word[9:0] = glb_cfg_q.release_allowance;
      GLB_IRQ_SUMMARY: glb_word[NumSubch-1:0] = irq_o;
      GLB_PORT_STALL: glb_word[9:0] = glb_cfg_q.port_stall;
      default: ;
    endcase
  end

  always_comb begin
    glb_cfg_d = glb_cfg_q;
    if (commit && write_q && region_q == REGION_GLOBAL) begin
      unique case (access_glb.offset)
        GLB_CTRL: glb_cfg_d.engine_enable = pwdata_i[0];
        GLB_QUANTUM: glb_cfg_d.quantum_unit = pwdata_i[11:0];
        GLB_BUDGET_WINDOW: glb_cfg_d.budget_window = pwdata_i[BudgetWidth-1:0];
        GLB_SLICE_MIN: glb_cfg_d.slice_min = pwdata_i[11:0];
        GLB_RELEASE_ALLOW: glb_cfg_d.release_allowance = pwdata_i[9:0];
        GLB_PORT_STALL: glb_cfg_d.port_stall = pwdata_i[9:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glb_cfg_q <= GlbCfgReset;
    end else begin
      glb_cfg_q <= glb_cfg_d;
    end
  end

  assign glb_cfg_o = glb_cfg_q;

  // Mode-register table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mr_q <= '0;
    end else if (commit && write_q && region_q == REGION_MR) begin
      mr_q[mr_index].mr_addr <= pwdata_i[7:0];
      mr_q[mr_index].mr_data <= pwdata_i[15:8];
    end
  end

  assign mr_table_o = mr_q;
  assign mr_word = {16'b0, mr_q[mr_index].mr_data, mr_q[mr_index].mr_addr};

  // Access phase. An access runs once the initialization is done. Register
  // and table-write decisions are taken in the first cycle that may commit,
  // and the response goes out from flops in the cycle after.
  assign access = (state_q == APB_ACCESS) && init_done_q;
  assign table_free = !step_rd_req_i;

  always_comb begin
    state_d = state_q;
    respond = 1'b0;
    respond_error = 1'b0;
    respond_data = '0;
    commit = 1'b0;
    table_read = 1'b0;
    table_write = 1'b0;

    unique case (state_q)
      APB_IDLE: begin
        if (setup) begin
          state_d = APB_ACCESS;
        end
      end

      APB_ACCESS: begin
        if (init_done_q && (check_done || !write_q)) begin
          unique case (region_q)
            REGION_GLOBAL: begin
              respond = 1'b1;
              respond_data = write_q ? '0 : glb_word;
              respond_error = write_q && (strobe_error_q || check_refused);
              commit = !respond_error;
            end
            // An unmapped page offset writes nothing in the page, so the
            // commit leaves out the page decode to keep it off this path.
            REGION_PAGE: begin
              respond = 1'b1;
              respond_data = write_q ? '0 : page_word;
              respond_error = !page_hit || (write_q && (strobe_error_q || check_refused));
              commit = !(write_q && (strobe_error_q || check_refused));
            end
            REGION_MR: begin
              respond = 1'b1;
              respond_data = write_q ? '0 : mr_word;
              respond_error = write_q && (strobe_error_q || !engine_idle_i);
              commit = !respond_error;
            end
            // Step-table writes wait for the engine to be disabled and idle,
            // because the setting checker holds a cost summary of the tables
            REGION_STEP: begin
              if (write_q && (strobe_error_q || !engine_idle_i || glb_cfg_q.engine_enable)) begin
                respond = 1'b1;
                respond_error = 1'b1;
              end else if (write_q && !step_high_word) begin
                respond = 1'b1;
                commit  = 1'b1;
              end else if (table_free) begin
                if (write_q) begin
                  respond = 1'b1;
                  commit = 1'b1;
                  table_write = 1'b1;
                end else begin
                  table_read = 1'b1;
                  state_d = APB_TABLE_READ;
                end
              end
            end
            REGION_SHADOW: begin
              if (write_q) begin
                respond = 1'b1;
                respond_error = 1'b1;
              end else begin
                state_d = APB_SHADOW_REQ;
              end
            end
            default: begin
              respond = 1'b1;
              respond_error = 1'b1;
            end
          endcase
        end
      end

      APB_TABLE_READ: begin
        respond = 1'b1;
        respond_data = step_high_word ? ram_rdata[2*WordWidth-1:WordWidth] :
                                        ram_rdata[WordWidth-1:0];
      end

      APB_SHADOW_REQ: begin
        if (shadow_rd_gnt_i) begin
          state_d = APB_SHADOW_WAIT;
        end
      end

      APB_SHADOW_WAIT: begin
        if (shadow_rd_valid_i) begin
          respond = 1'b1;
          respond_data = {23'b0, shadow_committed, shadow_code & CodeMask};
        end
      end

      APB_RESP: begin
        state_d = APB_IDLE;
      end

      default: state_d = APB_IDLE;
    endcase

    if (respond) begin
      state_d = APB_RESP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= APB_IDLE;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      state_q   <= state_d;
      pready_q  <= respond;
      pslverr_q <= respond && respond_error;
      prdata_q  <= (respond && !respond_error) ? respond_data : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // The low word of a step entry waits here for its high word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_low_q <= '0;
    end else if (commit && write_q && region_q == REGION_STEP && !step_high_word) begin
      step_low_q <= pwdata_i;
    end
  end

  // Initialization sweep, which yields to the sequencer like APB does
  assign sweep_write = (sweep_state_q == SWEEP_RUN) && table_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_state_q <= SWEEP_RUN;
      sweep_addr_q  <= '0;
    end else if (sweep_write) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == StepAddrWidth'(StepTableDepth - 1)) begin
        sweep_state_q <= SWEEP_DONE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= (sweep_state_q == SWEEP_DONE) && ram_init_done_i;
    end
  end

  assign init_done_o = init_done_q;

  // Step table RAM, the sequencer first
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = step_addr;
    ram_wdata = {pwdata_i, step_low_q};
    if (step_rd_req_i) begin
      ram_req  = 1'b1;
      ram_addr = step_rd_addr_i;
    end else if (sweep_write) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = sweep_addr_q;
      ram_wdata = '0;
    end else if (walk_req) begin
      ram_req  = 1'b1;
      ram_addr = walk_addr;
    end else if (table_read || table_write) begin
      ram_req = 1'b1;
      ram_we  = table_write;
    end
  end

  coc_ram_1p #(
    .Depth(StepTableDepth),
    .Width(StepEntryWidth)
  ) u_step_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  assign step_rd_data_o = step_entry_t'(ram_rdata);

  // Shadow readback
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_req_q  <= 1'b0;
      shadow_addr_q <= '0;
    end else if (access && region_q == REGION_SHADOW && !write_q) begin
      shadow_req_q <= 1'b1;
      shadow_addr_q.subch <= access_shadow.subch;
      shadow_addr_q.rank <= access_shadow.rank;
      shadow_addr_q.nibble <= access_shadow.nibble;
    end else if (shadow_rd_gnt_i) begin
      shadow_req_q <= 1'b0;
    end
  end

  assign shadow_rd_req_o = shadow_req_q;
  assign shadow_rd_addr_o = shadow_addr_q;
  assign slot = slot_e'(access_shadow.slot);

  always_comb begin
    shadow_code = '0;
    shadow_committed = 1'b0;
    unique case (slot)
      SLOT_RD_DQ_0, SLOT_RD_DQ_1, SLOT_RD_DQ_2, SLOT_RD_DQ_3: begin
        shadow_code = shadow_rd_data_i.rd_dq[slot[1:0]];
        shadow_committed = shadow_rd_data_i.committed[shadow_slot(DLY_RD_DQ, slot[1:0])];
      end
      SLOT_WR_DQ_0, SLOT_WR_DQ_1, SLOT_WR_DQ_2, SLOT_WR_DQ_3: begin
        shadow_code = shadow_rd_data_i.wr_dq[slot[1:0]];
        shadow_committed = shadow_rd_data_i.committed[shadow_slot(DLY_WR_DQ, slot[1:0])];
      end
      SLOT_RD_DQS: begin
        shadow_code = shadow_rd_data_i.rd_dqs;
        shadow_committed = shadow_rd_data_i.committed[ShadowSlotRdDqs];
      end
      SLOT_GATE_COARSE: begin
        shadow_code = shadow_rd_data_i.gate_coarse;
        shadow_committed = shadow_rd_data_i.committed[ShadowSlotGateCoarse];
      end
      SLOT_GATE_FINE: begin
        shadow_code = shadow_rd_data_i.gate_fine;
        shadow_committed = shadow_rd_data_i.committed[ShadowSlotGateFine];
      end
      SLOT_WR_DQS: begin
        shadow_code = shadow_rd_data_i.wr_dqs;
        shadow_committed = shadow_rd_data_i.committed[ShadowSlotWrDqs];
      end
      SLOT_HOST_VREF: begin
        shadow_code = shadow_rd_data_i.host_vref;
        shadow_committed = shadow_rd_data_i.committed[ShadowSlotHostVref];
      end
      default: ;
    endcase
  end

  // The protection bits carry no meaning for this block
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT_INIT(nibble_range_a, NumNibbles >= 2 && NumNibbles <= MaxNibbles)
  `COC_ASSERT_INIT(rank_range_a, NumRanks >= 1 && NumRanks <= MaxRanks)
  `COC_ASSERT_INIT(code_range_a, CodeWidth >= 4 && CodeWidth <= MaxCodeWidth)
  `COC_ASSERT_INIT(addr_width_a, ApbAddrWidth >= MapAddrWidth)
  `COC_ASSERT_INIT(table_depth_a, StepTableDepth == 2 ** StepAddrWidth)

  // APB4 requester rules: the transfer holds until pready
  logic transfer_open;
  assign transfer_open = (state_q != APB_IDLE) && !pready_o;

  `COC_ASSERT(apb_hold_a, transfer_open |=> psel_i && penable_i)
  `COC_ASSERT(apb_addr_stable_a, transfer_open |=> $stable(paddr_i) && $stable(pwrite_i))
  `COC_ASSERT(apb_data_stable_a, transfer_open |=> $stable(pwdata_i) && $stable(pstrb_i))
  `COC_ASSERT(apb_ready_in_access_a, pready_o |-> psel_i && penable_i)
  `COC_ASSERT(apb_error_with_ready_a, pslverr_o |-> pready_o)
  `COC_ASSERT(apb_access_a, setup |=> psel_i && penable_i && $stable(paddr_i))
  `COC_ASSERT(apb_wait_state_a, setup |=> !pready_o)
  `COC_ASSERT(apb_init_stretch_a, pready_o |-> init_done_q)
  `COC_ASSERT(apb_ready_pulse_a, pready_o |=> !pready_o)
  `COC_ASSERT(refused_no_commit_a,
              respond && respond_error && region_q != REGION_PAGE |-> !commit && !table_write)

  // The sequencer always gets the table RAM
  `COC_ASSERT(step_priority_a, step_rd_req_i |-> ram_req && !ram_we && ram_addr == step_rd_addr_i)
  `COC_ASSERT(table_write_idle_a, table_write |-> engine_idle_i && !glb_cfg_q.engine_enable)
  `COC_ASSERT(walk_alone_a, walk_req |-> !table_read && !table_write && !sweep_write)

  // Shadow read handshake with coc_dly
  `COC_ASSERT(shadow_req_hold_a, shadow_rd_req_o && !shadow_rd_gnt_i |=> shadow_rd_req_o)
  `COC_ASSERT(shadow_addr_hold_a, shadow_rd_req_o && !shadow_rd_gnt_i |=> $stable(shadow_rd_addr_o))
  `COC_ASSERT(shadow_gnt_with_req_a, shadow_rd_gnt_i |-> shadow_rd_req_o)
  `COC_ASSERT(shadow_valid_after_gnt_a, shadow_rd_req_o && shadow_rd_gnt_i |=> shadow_rd_valid_i)
  `COC_ASSERT(shadow_valid_expected_a, shadow_rd_valid_i |-> state_q == APB_SHADOW_WAIT)

`ifndef SYNTHESIS
  // coc_dly grants a readback at the latest in the 17th cycle of its request
  localparam int unsigned ShadowWaitLimit = 17;
  int unsigned shadow_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_wait_q <= 0;
    end else if (shadow_rd_req_o && !shadow_rd_gnt_i) begin
      shadow_wait_q <= shadow_wait_q + 1;
    end else begin
      shadow_wait_q <= 0;
    end
  end

  `COC_ASSERT(shadow_wait_bound_a, shadow_wait_q < ShadowWaitLimit)

  // The sequencer leaves the table RAM free after eight reads in a row
  localparam int unsigned TableWaitLimit = 8;
  int unsigned table_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wait_q <= 0;
    end else if (access && region_q == REGION_STEP && state_d == APB_ACCESS) begin
      table_wait_q <= table_wait_q + 1;
    end else begin
      table_wait_q <= 0;
    end
  end

  `COC_ASSERT(table_wait_bound_a, table_wait_q <= TableWaitLimit)
`endif

  // Cover points
  `COC_COVER(table_wait_full_c,
             access && region_q == REGION_STEP && !table_free && table_wait_q == TableWaitLimit - 1)
  `COC_COVER(setup_in_access_c, setup && penable_i)
  `COC_COVER(shadow_wait_c, shadow_rd_req_o && !shadow_rd_gnt_i)

  // Engine enable only after initialization and an accepted check
  `COC_ASSERT(init_done_stays_a, init_done_q |=> init_done_q)
  `COC_ASSERT(enable_after_init_a, glb_cfg_q.engine_enable |-> init_done_q)
  `COC_ASSERT(enable_checked_a, $rose(glb_cfg_q.engine_enable) |-> $past(check_done && !check_refused))

  `COC_ASSERT_KNOWN(pready_known_a, pready_o)
  `COC_ASSERT_KNOWN(shadow_req_known_a, shadow_rd_req_o)
  `COC_ASSERT_KNOWN(submit_known_a, job_submit_o)

endmodule
// verilator lint_on SYNCASYNCNET
