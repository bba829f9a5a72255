// Shared types of Cochin-PHY

package coc_pkg;

  // Build limits
  localparam int unsigned MaxSubch = 8;
  localparam int unsigned MaxNibbles = 10;
  localparam int unsigned MaxRanks = 4;
  localparam int unsigned MaxCodeWidth = 8;
  localparam int unsigned BitsPerNibble = 4;
  localparam int unsigned BeatsPerBurst = 16;
  localparam int unsigned MaxBits = BitsPerNibble * MaxNibbles;

  // Identifier widths
  localparam int unsigned SubchIdWidth = 3;
  localparam int unsigned RankIdWidth = 2;
  localparam int unsigned NibbleIdWidth = 4;
  localparam int unsigned BitIdWidth = 2;

  // DRAM address widths
  localparam int unsigned BankWidth = 5;
  localparam int unsigned RowWidth = 18;
  localparam int unsigned ColumnWidth = 11;
  localparam int unsigned MrAddrWidth = 8;
  localparam int unsigned MrDataWidth = 8;

  // Sample and counter widths
  localparam int unsigned PdCountWidth = 4;
  localparam int unsigned ErrCountWidth = 5;
  localparam int unsigned SliceWidth = 13;
  localparam int unsigned SliceMaxCycles = 4096;
  localparam int unsigned TimeoutWidth = 12;
  localparam int unsigned CycleCountWidth = 16;
  localparam int unsigned BudgetWidth = 20;
  localparam int unsigned WaitWidth = 16;
  localparam int unsigned PatternWidth = 16;
  localparam int unsigned EventCountWidth = 16;

  // Tables
  localparam int unsigned NumKinds = 7;
  localparam int unsigned StepsPerKind = 32;
  localparam int unsigned StepIndexWidth = 5;
  localparam int unsigned StepAddrWidth = 8;
  localparam int unsigned StepTableDepth = 256;
  localparam int unsigned StepEntryWidth = 64;
  localparam int unsigned MrTableDepth = 32;
  localparam int unsigned MrIndexWidth = 5;
  localparam int unsigned MaxVrefRows = 32;
  localparam int unsigned VrefRowWidth = 5;

  typedef logic [MaxCodeWidth-1:0] code_t;
  typedef logic [SubchIdWidth-1:0] subch_id_t;
  typedef logic [RankIdWidth-1:0] rank_id_t;
  typedef logic [NibbleIdWidth-1:0] nibble_id_t;
  typedef logic [BitIdWidth-1:0] bit_id_t;

  // Command port
  typedef enum logic [2:0] {
    CMD_ACT = 3'd0,
    CMD_RD  = 3'd1,
    CMD_WR  = 3'd2,
    CMD_PRE = 3'd3,
    CMD_REF = 3'd4,
    CMD_MRW = 3'd5,
    CMD_MRR = 3'd6
  } cmd_kind_e;

  typedef struct packed {
    subch_id_t subch;
    cmd_kind_e kind;
    rank_id_t rank;
    logic all_banks;
    logic [BankWidth-1:0] bank;
    logic [RowWidth-1:0] row;
    logic [ColumnWidth-1:0] column;
    logic [MrAddrWidth-1:0] mr_addr;
    logic [MrDataWidth-1:0] mr_data;
  } cmd_t;

  // Delay port
  typedef enum logic [2:0] {
    DLY_RD_DQ       = 3'd0,
    DLY_RD_DQS      = 3'd1,
    DLY_GATE_COARSE = 3'd2,
    DLY_GATE_FINE   = 3'd3,
    DLY_WR_DQS      = 3'd4,
    DLY_WR_DQ       = 3'd5,
    DLY_HOST_VREF   = 3'd6
  } dly_field_e;

  localparam int unsigned NumFields = 7;

  typedef struct packed {
    subch_id_t subch;
    rank_id_t rank;
    nibble_id_t nibble;
    bit_id_t bit_sel;
    dly_field_e field;
    code_t code;
  } dly_write_t;

  // How coc_dly forms the code and whether the shadow follows
  typedef enum logic [1:0] {
    DLY_OP_SCRATCH = 2'd0,
    DLY_OP_COMMIT  = 2'd1,
    DLY_OP_DELTA   = 2'd2,
    DLY_OP_RESTORE = 2'd3
  } dly_op_e;

  typedef struct packed {
    dly_op_e op;
    dly_write_t write;
  } dly_req_t;

  typedef struct packed {
    subch_id_t subch;
    rank_id_t rank;
    nibble_id_t nibble;
    dly_field_e field;
    dly_op_e op;
  } dly_event_t;

  // Shadow slots in the order of the shadow readback window. Read DQ and
  // write DQ have a slot per bit, the other fields one per nibble.
  localparam int unsigned NumShadowSlots = 2 * BitsPerNibble + 5;
  localparam int unsigned ShadowSlotWidth = $clog2(NumShadowSlots);

  typedef logic [ShadowSlotWidth-1:0] shadow_slot_t;

  localparam shadow_slot_t ShadowSlotRdDq = shadow_slot_t'(0);
  localparam shadow_slot_t ShadowSlotWrDq = shadow_slot_t'(BitsPerNibble);
  localparam shadow_slot_t ShadowSlotRdDqs = shadow_slot_t'(2 * BitsPerNibble);
  localparam shadow_slot_t ShadowSlotGateCoarse = shadow_slot_t'(2 * BitsPerNibble + 1);
  localparam shadow_slot_t ShadowSlotGateFine = shadow_slot_t'(2 * BitsPerNibble + 2);
  localparam shadow_slot_t ShadowSlotWrDqs = shadow_slot_t'(2 * BitsPerNibble + 3);
  localparam shadow_slot_t ShadowSlotHostVref = shadow_slot_t'(2 * BitsPerNibble + 4);

  function automatic shadow_slot_t shadow_slot(input dly_field_e field, input bit_id_t bit_sel);
    case (field)
      DLY_RD_DQ: return ShadowSlotRdDq + shadow_slot_t'(bit_sel);
      DLY_WR_DQ: return ShadowSlotWrDq + shadow_slot_t'(bit_sel);
      DLY_RD_DQS: return ShadowSlotRdDqs;
      DLY_GATE_COARSE: return ShadowSlotGateCoarse;
      DLY_GATE_FINE: return ShadowSlotGateFine;
      DLY_WR_DQS: return ShadowSlotWrDqs;
      DLY_HOST_VREF: return ShadowSlotHostVref;
      default: return ShadowSlotRdDq;
    endcase
  endfunction

  // Shadow word, one per subchannel, rank and nibble, with a committed flag
  // per slot
  typedef struct packed {
    logic [NumShadowSlots-1:0] committed;
    code_t host_vref;
    code_t wr_dqs;
    code_t gate_fine;
    code_t gate_coarse;
    code_t rd_dqs;
    code_t [BitsPerNibble-1:0] wr_dq;
    code_t [BitsPerNibble-1:0] rd_dq;
  } shadow_word_t;

  typedef struct packed {
    subch_id_t  subch;
    rank_id_t   rank;
    nibble_id_t nibble;
  } shadow_addr_t;

  // Jobs
  typedef enum logic [1:0] {
    JOB_INITIAL  = 2'd0,
    JOB_FIRMWARE = 2'd1,
    JOB_PERIODIC = 2'd2
  } job_class_e;

  localparam int unsigned NumClasses = 3;

  typedef enum logic [2:0] {
    KIND_WR_LEVEL  = 3'd0,
    KIND_RD_GATE   = 3'd1,
    KIND_RD_CENTER = 3'd2,
    KIND_WR_CENTER = 3'd3,
    KIND_RD_VREF   = 3'd4,
    KIND_WR_VREF   = 3'd5,
    KIND_WR_DRIFT  = 3'd6
  } train_kind_e;

  typedef struct packed {
    job_class_e job_class;
    logic [NumKinds-1:0] kinds;
    logic [MaxRanks-1:0] ranks;
  } job_t;

  // Step tables
  typedef enum logic [3:0] {
    OP_END      = 4'd0,
    OP_MRW      = 4'd1,
    OP_MRR      = 4'd2,
    OP_CMD      = 4'd3,
    OP_WAIT     = 4'd4,
    OP_SWEEP    = 4'd5,
    OP_VREF     = 4'd6,
    OP_EPILOGUE = 4'd7
  } step_op_e;

  typedef enum logic [0:0] {
    PAT_FIXED = 1'b0,
    PAT_PRBS  = 1'b1
  } pattern_e;

  typedef enum logic [1:0] {
    MRR_TO_NONE    = 2'd0,
    MRR_TO_OSC_LOW = 2'd1,
    MRR_TO_OSC_HIGH = 2'd2
  } mrr_dest_e;

  typedef enum logic [0:0] {
    VREF_HOST = 1'b0,
    VREF_DRAM = 1'b1
  } vref_target_e;

  localparam int unsigned StepArgWidth = StepEntryWidth - 4;

  typedef struct packed {
    step_op_e op;
    logic [StepArgWidth-1:0] args;
  } step_entry_t;

  // OP_MRW and OP_MRR
  typedef struct packed {
    logic [StepArgWidth-24:0] reserved;
    mrr_dest_e mrr_dest;
    logic [MrIndexWidth-1:0] mr_index;
    logic [WaitWidth-1:0] wait_cycles;
  } step_mr_t;

  // OP_CMD
  typedef struct packed {
    logic [StepArgWidth-44:0] reserved;
    cmd_kind_e kind;
    logic all_banks;
    logic [BankWidth-1:0] bank;
    logic [RowWidth-1:0] row;
    logic [WaitWidth-1:0] wait_cycles;
  } step_cmd_t;

  // OP_WAIT
  typedef struct packed {
    logic [StepArgWidth-WaitWidth-1:0] reserved;
    logic [WaitWidth-1:0] wait_cycles;
  } step_wait_t;

  // OP_SWEEP
  typedef struct packed {
    logic [3:0] reserved;
    dly_field_e field;
    pattern_e pattern_kind;
    logic write_first;
    logic [2:0] hysteresis;
    logic [7:0] threshold;
    logic [7:0] bursts;
    logic [7:0] burst_gap;
    logic [7:0] settle;
    logic [PatternWidth-1:0] pattern;
  } step_sweep_t;

  // OP_VREF
  typedef struct packed {
    logic [StepArgWidth-51:0] reserved;
    vref_target_e target;
    logic [MrIndexWidth-1:0] mr_index;
    logic [7:0] first_row;
    logic [7:0] row_count;
    logic [3:0] row_step;
    logic [7:0] codes_per_row;
    logic [WaitWidth-1:0] wait_cycles;
  } step_vref_t;

  typedef struct packed {
    logic [MrAddrWidth-1:0] mr_addr;
    logic [MrDataWidth-1:0] mr_data;
  } mr_entry_t;

  // Error causes, in the order of the page's error bits
  typedef enum logic [3:0] {
    ERR_NONE             = 4'd0,
    ERR_MSTR_ACK_TIMEOUT = 4'd1,
    ERR_MSTR_ACK_STUCK   = 4'd2,
    ERR_MSTR_ACK_DROP    = 4'd3,
    ERR_ACK_UNEXPECTED   = 4'd4,
    ERR_UPD_ACK_DROP     = 4'd5,
    ERR_UPD_ACK_STUCK    = 4'd6,
    ERR_WATCHDOG         = 4'd7,
    ERR_DATA_TIMEOUT     = 4'd8,
    ERR_EMPTY_EYE        = 4'd9,
    ERR_DEAD_LANE        = 4'd10,
    ERR_PORT_STALL       = 4'd11
  } err_cause_e;

  localparam int unsigned NumErrCauses = 12;

  typedef struct packed {
    err_cause_e cause;
    train_kind_e kind;
    rank_id_t rank;
    nibble_id_t nibble;
    bit_id_t bit_sel;
  } err_info_t;

  // Scheduler to engine
  typedef struct packed {
    subch_id_t subch;
    job_t job;
    logic new_job;
    logic cleanup;
    logic [SliceWidth-1:0] limit;
  } slice_grant_t;

  // Engine to scheduler at slice end
  typedef struct packed {
    subch_id_t subch;
    logic job_done;
    logic job_failed;
    logic window_lost;
    logic cleanup_done;
    err_info_t err;
  } slice_result_t;

  // Compare unit
  typedef enum logic [1:0] {
    CMP_SRC_READ = 2'd0,
    CMP_SRC_WLFB = 2'd1,
    CMP_SRC_GATE = 2'd2
  } cmp_src_e;

  typedef struct packed {
    subch_id_t subch;
    cmp_src_e source;
    pattern_e pattern_kind;
    logic [PatternWidth-1:0] pattern;
    logic [7:0] bursts;
    logic [7:0] threshold;
  } cmp_step_t;

  // Eye unit
  typedef enum logic [1:0] {
    EYE_OP_START  = 2'd0,
    EYE_OP_CODE   = 2'd1,
    EYE_OP_ROW    = 2'd2,
    EYE_OP_FINISH = 2'd3
  } eye_op_e;

  typedef struct packed {
    eye_op_e op;
    subch_id_t subch;
    code_t code;
    logic [2:0] hysteresis;
    logic edge_search;
    logic [7:0] row;
    logic [7:0] codes_per_row;
    logic vref_shared;
    logic fold;
  } eye_cmd_t;

  typedef struct packed {
    nibble_id_t nibble;
    code_t [BitsPerNibble-1:0] center;
    logic [BitsPerNibble-1:0] empty;
    code_t [BitsPerNibble-1:0] width;
    logic [7:0] best_row;
  } eye_result_t;

  // Register pages
  typedef struct packed {
    logic engine_enable;
    logic [11:0] quantum_unit;
    logic [BudgetWidth-1:0] budget_window;
    logic [11:0] slice_min;
    logic [9:0] release_allowance;
    logic [9:0] port_stall;
  } glb_cfg_t;

  typedef struct packed {
    logic enable;
    logic track_enable;
    logic [7:0] weight;
    logic [BudgetWidth-1:0] budget;
    logic [SliceWidth-1:0] slice_max;
    logic [TimeoutWidth-1:0] mstr_ack_timeout;
    logic [TimeoutWidth-1:0] release_timeout;
    logic [TimeoutWidth-1:0] upd_ack_timeout;
    logic [7:0] upd_backoff;
    logic [7:0] response_window;
    logic [TimeoutWidth-1:0] recover_time;
    logic [CycleCountWidth-1:0] data_timeout;
    logic [1:0] mstr_type;
    logic [1:0] upd_type;
    logic [23:0] periodic_interval;
    job_t periodic_job;
    logic [7:0] track_kp;
    logic [7:0] track_ki;
    logic [3:0] track_dead_band;
    logic [3:0] track_step;
    logic [15:0] track_interval;
    logic [15:0] wr_drift_gain;
    logic [7:0] host_vref;
    // Not a register: the quantum clamped at the slice maximum, as the
    // setting checker computes it for the scheduler
    logic [SliceWidth-1:0] quantum;
    logic quantum_clamped;
  } page_cfg_t;

  // Steps of the fairness rule in the setting checker, one product each
  typedef enum logic [2:0] {
    FAIR_ROUND,
    FAIR_OWN,
    FAIR_REST,
    FAIR_FLOOR_LOW,
    FAIR_FLOOR_HIGH,
    FAIR_ERROR_LOW,
    FAIR_ERROR_HIGH
  } fair_step_e;

  typedef struct packed {
    logic job_active;
    logic [NumClasses-1:0][1:0] queue_level;
    logic quantum_clamped;
    logic submit_dropped;
    logic periodic_missed;
    logic [2:0] jobs_flushed;
    logic job_done;
  } sched_status_t;

  typedef struct packed {
    logic fenced;
    logic fence_event;
    err_cause_e cause;
    logic upd_refused;
    logic recovered;
  } dfi_status_t;

  typedef struct packed {
    logic dirty;
    logic trained;
    logic fail_event;
    err_info_t err;
  } seq_status_t;

  typedef struct packed {
    logic tracking;
    logic update_applied;
  } track_status_t;

  // Oscillator counts read by MRR, one byte per nibble and read
  typedef struct packed {
    subch_id_t subch;
    rank_id_t rank;
    logic high_byte;
    logic baseline;
  } osc_tag_t;

  // Sequencer slice states
  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOAD,
    ST_CLEAN_BEGIN,
    ST_CLEAN_SCAN,
    ST_CLEAN_CHECK,
    ST_CLEAN_PAIR,
    ST_CLEAN_RUN,
    ST_PASS_BEGIN,
    ST_PASS_SCAN,
    ST_PRO_CHECK,
    ST_PRO_RUN,
    ST_BODY_FETCH,
    ST_BODY_DECODE,
    ST_BODY_CHECK,
    ST_BODY_RUN,
    ST_SWEEP,
    ST_PASS_EPI,
    ST_END,
    ST_END_RUN,
    ST_DRAIN,
    ST_ABANDON,
    ST_END_VREF,
    ST_CLEAN_VREF,
    ST_JOB_END,
    ST_CHAIN
  } seq_state_e;

  // Paired commit of one nibble (read gate coarse and fine, or write DQS and
  // its write DQ), kept until every write of it has landed
  localparam int unsigned PairLanes = 1 + BitsPerNibble;

  typedef struct packed {
    rank_id_t rank;
    nibble_id_t nibble;
    logic gate;
    dly_field_e first_field;
    logic [PairLanes-1:0] lanes;
    code_t [PairLanes-1:0] code;
  } seq_pair_t;

endpackage
