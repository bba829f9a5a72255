// Register page of one subchannel
//
// The page holds the subchannel's configuration, its job submits and recover
// pulse, and its own error, interrupt and counter state. Nothing in it is
// shared with another page. Writes arrive already checked by coc_regs, and the
// read word is a plain select on the word offset.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_regs_page
  import coc_pkg::*;
#(
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned OffsetWidth = 6,
  localparam int unsigned WordWidth = 32
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Register access
  input  logic [OffsetWidth-1:0] offset_i,
  input  logic write_i,
  input  logic [WordWidth-1:0] wdata_i,
  output logic mapped_o,
  output logic [WordWidth-1:0] rdata_o,

  // Configuration and requests
  output page_cfg_t cfg_o,
  output logic job_submit_o,
  output job_t job_o,
  output logic recover_o,

  // Unit status
  input  sched_status_t sched_status_i,
  input  dfi_status_t dfi_status_i,
  input  seq_status_t seq_status_i,
  input  track_status_t track_status_i,

  output logic irq_o
);

  // Word offsets
  typedef enum logic [OffsetWidth-1:0] {
    REG_CTRL           = 6'h00,
    REG_JOB_INITIAL    = 6'h01,
    REG_JOB_FIRMWARE   = 6'h02,
    REG_JOB_PERIODIC   = 6'h03,
    REG_WEIGHT         = 6'h04,
    REG_BUDGET         = 6'h05,
    REG_SLICE_MAX      = 6'h06,
    REG_MSTR_TIMEOUT   = 6'h07,
    REG_UPD_TIMEOUT    = 6'h08,
    REG_RECOVER_TIME   = 6'h09,
    REG_DATA_TIMEOUT   = 6'h0A,
    REG_PERIODIC_TIMER = 6'h0B,
    REG_MSTR_CFG       = 6'h0C,
    REG_TRACK_GAIN     = 6'h0D,
    REG_TRACK_CTRL     = 6'h0E,
    REG_WR_DRIFT_GAIN  = 6'h0F,
    REG_STATUS         = 6'h10,
    REG_ERROR          = 6'h11,
    REG_ERROR_INFO     = 6'h12,
    REG_IRQ_ENABLE     = 6'h13,
    REG_IRQ_STATUS     = 6'h14,
    REG_HOST_VREF      = 6'h15,
    REG_FENCE_COUNT    = 6'h18,
    REG_REFUSAL_COUNT  = 6'h19,
    REG_UPDATE_COUNT   = 6'h1A,
    REG_JOB_COUNT      = 6'h1B,
    REG_MISSED_COUNT   = 6'h1C,
    REG_DROPPED_COUNT  = 6'h1D
  } page_reg_e;

  // Register layouts
  typedef struct packed {
    logic [22:0] reserved_31_9;
    logic recover;
    logic [5:0] reserved_7_2;
    logic track_enable;
    logic enable;
  } ctrl_reg_t;

  typedef struct packed {
    logic [19:0] reserved_31_12;
    logic [MaxRanks-1:0] ranks;
    logic reserved_7;
    logic [NumKinds-1:0] kinds;
  } job_reg_t;

  typedef struct packed {
    logic [3:0] reserved_31_28;
    logic [TimeoutWidth-1:0] release_timeout;
    logic [3:0] reserved_15_12;
    logic [TimeoutWidth-1:0] ack_timeout;
  } mstr_timeout_reg_t;

  typedef struct packed {
    logic [7:0] response_window;
    logic [7:0] backoff;
    logic [3:0] reserved_15_12;
    logic [TimeoutWidth-1:0] ack_timeout;
  } upd_timeout_reg_t;

  typedef struct packed {
    logic [25:0] reserved_31_6;
    logic [1:0]  upd_type;
    logic [1:0]  reserved_3_2;
    logic [1:0]  mstr_type;
  } mstr_cfg_reg_t;

  typedef struct packed {
    logic [15:0] reserved_31_16;
    logic [7:0]  ki;
    logic [7:0]  kp;
  } track_gain_reg_t;

  typedef struct packed {
    logic [15:0] interval;
    logic [7:0]  reserved_15_8;
    logic [3:0]  step;
    logic [3:0]  dead_band;
  } track_ctrl_reg_t;

  typedef struct packed {
    logic [17:0] reserved_31_14;
    logic [1:0] periodic_level;
    logic [1:0] firmware_level;
    logic [1:0] initial_level;
    logic reserved_7;
    logic recovering;
    logic quantum_clamped;
    logic dirty;
    logic tracking;
    logic trained;
    logic busy;
    logic fenced;
  } status_reg_t;

  typedef struct packed {
    logic periodic_missed;
    logic submit_dropped;
    logic [NumErrCauses-1:0] causes;
  } error_t;

  typedef struct packed {
    logic [13:0] reserved_31_18;
    logic periodic_missed;
    logic submit_dropped;
    logic [15-NumErrCauses:0] reserved_15_12;
    logic [NumErrCauses-1:0] causes;
  } error_reg_t;

  typedef struct packed {
    logic [13:0] reserved_31_18;
    bit_id_t bit_sel;
    nibble_id_t nibble;
    logic [1:0] reserved_11_10;
    rank_id_t rank;
    logic reserved_7;
    train_kind_e kind;
    err_cause_e cause;
  } error_info_reg_t;

  typedef struct packed {
    logic recovered;
    logic error;
    logic job_done;
    logic fence;
  } irq_t;

  // Counters
  typedef enum logic [2:0] {
    CNT_FENCE   = 3'd0,
    CNT_REFUSAL = 3'd1,
    CNT_UPDATE  = 3'd2,
    CNT_JOB     = 3'd3,
    CNT_MISSED  = 3'd4,
    CNT_DROPPED = 3'd5
  } counter_e;

  localparam int unsigned NumCounters = 6;
  localparam int unsigned IrqWidth = $bits(irq_t);
  localparam int unsigned IncrementWidth = 3;

  // Limits
  localparam logic [SliceWidth-1:0] SliceMaxLimit = SliceWidth'(SliceMaxCycles);
  localparam logic [TimeoutWidth-1:0] TimeoutLimit = TimeoutWidth'(2000);
  localparam logic [MaxRanks-1:0] RankMask = MaxRanks'((1 << NumRanks) - 1);
  localparam logic [NumErrCauses-1:0] CauseMask = ~NumErrCauses'(1);

  localparam page_cfg_t CfgReset = '{
      enable: 1'b0,
      track_enable: 1'b0,
      weight: 8'd4,
      budget: BudgetWidth'(65536),
      slice_max: SliceWidth'(4096),
      mstr_ack_timeout: TimeoutWidth'(64),
      release_timeout: TimeoutWidth'(32),
      upd_ack_timeout: TimeoutWidth'(200),
      upd_backoff: 8'd32,
      response_window: 8'd8,
      recover_time: TimeoutWidth'(64),
      data_timeout: CycleCountWidth'(32),
      mstr_type: 2'd0,
      upd_type: 2'd0,
      periodic_interval: 24'd0,
      periodic_job: '{job_class: JOB_PERIODIC, kinds: '0, ranks: '0},
      track_kp: 8'd16,
      track_ki: 8'd2,
      track_dead_band: 4'd1,
      track_step: 4'd1,
      track_interval: 16'd4096,
      wr_drift_gain: 16'd256,
      host_vref: 8'(1 << (CodeWidth - 1)),
      quantum: '0,
      quantum_clamped: 1'b0
  };

  page_cfg_t cfg_d, cfg_q;
  logic job_submit_d, job_submit_q;
  job_t job_d, job_q;
  logic recover_d, recover_q;
  error_t error_d, error_q;
  error_t error_set;
  error_t error_clear;
  err_info_t error_info_d, error_info_q;
  logic error_info_load;
  irq_t irq_enable_d, irq_enable_q;
  irq_t irq_status_d, irq_status_q;
  irq_t irq_set;
  irq_t irq_clear;
  logic irq_q;
  logic recovering_d, recovering_q;
  logic recovery_done;
  logic [NumCounters-1:0][EventCountWidth-1:0] count_q;
  logic [NumCounters-1:0][IncrementWidth-1:0] count_increment;

  function automatic logic [TimeoutWidth-1:0] clamp_timeout(logic [TimeoutWidth-1:0] value);
    return (value > TimeoutLimit) ? TimeoutLimit : value;
  endfunction

  function automatic logic [NumErrCauses-1:0] cause_bit(err_cause_e cause);
    return NumErrCauses'(1) << cause;
  endfunction

  // Register writes. Reserved bits of the written word are dropped.
  // verilator lint_off UNUSEDSIGNAL
  ctrl_reg_t wr_ctrl;
  job_reg_t wr_job;
  mstr_timeout_reg_t wr_mstr_timeout;
  upd_timeout_reg_t wr_upd_timeout;
  mstr_cfg_reg_t wr_mstr_cfg;
  track_gain_reg_t wr_track_gain;
  track_ctrl_reg_t wr_track_ctrl;
  logic [SliceWidth-1:0] wr_slice_max;
  // verilator lint_on UNUSEDSIGNAL

  assign wr_ctrl = ctrl_reg_t'(wdata_i);
  assign wr_job = job_reg_t'(wdata_i);
  assign wr_mstr_timeout = mstr_timeout_reg_t'(wdata_i);
  assign wr_upd_timeout = upd_timeout_reg_t'(wdata_i);
  assign wr_mstr_cfg = mstr_cfg_reg_t'(wdata_i);
  assign wr_track_gain = track_gain_reg_t'(wdata_i);
  assign wr_track_ctrl = track_ctrl_reg_t'(wdata_i);
  assign wr_slice_max = wdata_i[SliceWidth-1:0];

  always_comb begin
    cfg_d = cfg_q;
    job_submit_d = 1'b0;
    job_d = job_q;
    recover_d = 1'b0;
    irq_enable_d = irq_enable_q;

    if (write_i) begin
      unique case (offset_i)
        REG_CTRL: begin
          cfg_d.enable = wr_ctrl.enable;
          cfg_d.track_enable = wr_ctrl.track_enable;
          recover_d = wr_ctrl.recover;
        end
        REG_JOB_INITIAL, REG_JOB_FIRMWARE, REG_JOB_PERIODIC: begin
          job_submit_d = 1'b1;
          job_d.kinds  = wr_job.kinds;
          job_d.ranks  = wr_job.ranks & RankMask;
          unique case (offset_i)
            REG_JOB_INITIAL:  job_d.job_class = JOB_INITIAL;
            REG_JOB_FIRMWARE: job_d.job_class = JOB_FIRMWARE;
            default: begin
              job_d.job_class = JOB_PERIODIC;
              cfg_d.periodic_job.kinds = wr_job.kinds;
              cfg_d.periodic_job.ranks = wr_job.ranks & RankMask;
            end
          endcase
        end
        REG_WEIGHT: cfg_d.weight = wdata_i[7:0];
        REG_BUDGET: cfg_d.budget = wdata_i[BudgetWidth-1:0];
        REG_SLICE_MAX: begin
          cfg_d.slice_max = (wr_slice_max > SliceMaxLimit) ? SliceMaxLimit : wr_slice_max;
        end
        REG_MSTR_TIMEOUT: begin
          cfg_d.mstr_ack_timeout = clamp_timeout(wr_mstr_timeout.ack_timeout);
          cfg_d.release_timeout  = clamp_timeout(wr_mstr_timeout.release_timeout);
        end
        REG_UPD_TIMEOUT: begin
          cfg_d.upd_ack_timeout = clamp_timeout(wr_upd_timeout.ack_timeout);
          cfg_d.upd_backoff = wr_upd_timeout.backoff;
          cfg_d.response_window = wr_upd_timeout.response_window;
        end
        REG_RECOVER_TIME: cfg_d.recover_time = wdata_i[TimeoutWidth-1:0];
        REG_DATA_TIMEOUT: cfg_d.data_timeout = wdata_i[CycleCountWidth-1:0];
        REG_PERIODIC_TIMER: cfg_d.periodic_interval = wdata_i[23:0];
        REG_MSTR_CFG: begin
          cfg_d.mstr_type = wr_mstr_cfg.mstr_type;
          cfg_d.upd_type  = wr_mstr_cfg.upd_type;
        end
        REG_TRACK_GAIN: begin
          cfg_d.track_kp = wr_track_gain.kp;
          cfg_d.track_ki = wr_track_gain.ki;
        end
        REG_TRACK_CTRL: begin
          cfg_d.track_dead_band = wr_track_ctrl.dead_band;
          cfg_d.track_step = wr_track_ctrl.step;
          cfg_d.track_interval = wr_track_ctrl.interval;
        end
        REG_WR_DRIFT_GAIN: cfg_d.wr_drift_gain = wdata_i[15:0];
        REG_HOST_VREF: cfg_d.host_vref = wdata_i[7:0];
        REG_IRQ_ENABLE: irq_enable_d = irq_t'(wdata_i[IrqWidth-1:0]);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
      job_submit_q <= 1'b0;
      job_q <= '{job_class: JOB_INITIAL, kinds: '0, ranks: '0};
      recover_q <= 1'b0;
      irq_enable_q <= '0;
    end else begin
      cfg_q <= cfg_d;
      job_submit_q <= job_submit_d;
      job_q <= job_d;
      recover_q <= recover_d;
      irq_enable_q <= irq_enable_d;
    end
  end

  assign cfg_o = cfg_q;
  assign job_submit_o = job_submit_q;
  assign job_o = job_q;
  assign recover_o = recover_q;

  // Error state
  always_comb begin
    error_set = '0;
    if (dfi_status_i.fence_event) begin
      error_set.causes |= cause_bit(dfi_status_i.cause);
    end
    if (seq_status_i.fail_event) begin
      error_set.causes |= cause_bit(seq_status_i.err.cause);
    end
    error_set.causes &= CauseMask;
    error_set.submit_dropped = sched_status_i.submit_dropped;
    error_set.periodic_missed = sched_status_i.periodic_missed;

    error_clear = '0;
    if (write_i && offset_i == REG_ERROR) begin
      error_clear.causes = wdata_i[NumErrCauses-1:0];
      error_clear.submit_dropped = wdata_i[16];
      error_clear.periodic_missed = wdata_i[17];
    end

    // A same-cycle event wins over the clear
    error_d = (error_q & ~error_clear) | error_set;
  end

  // The first cause since the cause bits were last all clear. The sequencer's
  // record carries the failing lane, so it goes first when both arrive.
  always_comb begin
    error_info_load = (error_set.causes != '0) && ((error_q.causes & ~error_clear.causes) == '0);
    if (seq_status_i.fail_event && seq_status_i.err.cause != ERR_NONE) begin
      error_info_d = seq_status_i.err;
    end else begin
      error_info_d = '{
          cause: dfi_status_i.cause,
          kind: KIND_WR_LEVEL,
          rank: '0,
          nibble: '0,
          bit_sel: '0
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      error_info_q <= '{
          cause: ERR_NONE,
          kind: KIND_WR_LEVEL,
          rank: '0,
          nibble: '0,
          bit_sel: '0
      };
    end else begin
      error_q <= error_d;
      if (error_info_load) begin
        error_info_q <= error_info_d;
      end
    end
  end

  // Recovery. The fence clears with the dirty record kept, so a recovery that
  // starts dirty completes only when the cleanup window clears the record.
  assign recovery_done = !seq_status_i.dirty && !dfi_status_i.fenced &&
                         (dfi_status_i.recovered || recovering_q);

  always_comb begin
    recovering_d = recovering_q;
    if (dfi_status_i.recovered && seq_status_i.dirty) begin
      recovering_d = 1'b1;
    end
    if (recovery_done || dfi_status_i.fenced) begin
      recovering_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovering_q <= 1'b0;
    end else begin
      recovering_q <= recovering_d;
    end
  end

  // Interrupts
  always_comb begin
    irq_set.fence = dfi_status_i.fence_event;
    irq_set.job_done = sched_status_i.job_done;
    irq_set.error = error_set != '0;
    irq_set.recovered = recovery_done;

    irq_clear = '0;
    if (write_i && offset_i == REG_IRQ_STATUS) begin
      irq_clear = irq_t'(wdata_i[IrqWidth-1:0]);
    end

    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  end

  // The level follows the status register in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Event counters
  always_comb begin
    count_increment = '0;
    count_increment[CNT_FENCE] = IncrementWidth'(dfi_status_i.fence_event);
    count_increment[CNT_REFUSAL] = IncrementWidth'(dfi_status_i.upd_refused);
    count_increment[CNT_UPDATE] = IncrementWidth'(track_status_i.update_applied);
    count_increment[CNT_JOB] = IncrementWidth'(sched_status_i.job_done);
    count_increment[CNT_MISSED] = IncrementWidth'(sched_status_i.periodic_missed);
    count_increment[CNT_DROPPED] = sched_status_i.jobs_flushed;
  end

  for (genvar c = 0; c < NumCounters; c++) begin : g_count
    logic [EventCountWidth:0] sum;
    assign sum = {1'b0, count_q[c]} + (EventCountWidth + 1)'(count_increment[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[c] <= '0;
      end else if (sum[EventCountWidth]) begin
        count_q[c] <= '1;
      end else begin
        count_q[c] <= sum[EventCountWidth-1:0];
      end
    end

    `COC_ASSERT(count_saturates_a, count_q[c] == '1 |=> count_q[c] == '1)
  end

  // Read select
  status_reg_t rd_status;
  error_reg_t rd_error;
  error_info_reg_t rd_error_info;

  always_comb begin
    rd_status = '0;
    rd_status.fenced = dfi_status_i.fenced;
    rd_status.busy = sched_status_i.job_active;
    rd_status.trained = seq_status_i.trained;
    rd_status.tracking = track_status_i.tracking;
    rd_status.dirty = seq_status_i.dirty;
    rd_status.quantum_clamped = sched_status_i.quantum_clamped;
    rd_status.recovering = recovering_q;
    rd_status.initial_level = sched_status_i.queue_level[JOB_INITIAL];
    rd_status.firmware_level = sched_status_i.queue_level[JOB_FIRMWARE];
    rd_status.periodic_level = sched_status_i.queue_level[JOB_PERIODIC];

    rd_error = '0;
    rd_error.causes = error_q.causes;
    rd_error.submit_dropped = error_q.submit_dropped;
    rd_error.periodic_missed = error_q.periodic_missed;

    rd_error_info = '0;
    rd_error_info.cause = error_info_q.cause;
    rd_error_info.kind = error_info_q.kind;
    rd_error_info.rank = error_info_q.rank;
    rd_error_info.nibble = error_info_q.nibble;
    rd_error_info.bit_sel = error_info_q.bit_sel;
  end

  always_comb begin
    mapped_o = 1'b1;
    rdata_o  = '0;
    unique case (offset_i)
      REG_CTRL: begin
        rdata_o[0] = cfg_q.enable;
        rdata_o[1] = cfg_q.track_enable;
      end
      REG_JOB_INITIAL, REG_JOB_FIRMWARE: ;
      REG_JOB_PERIODIC: begin
        rdata_o[NumKinds-1:0] = cfg_q.periodic_job.kinds;
        rdata_o[8+:MaxRanks]  = cfg_q.periodic_job.ranks;
      end
      REG_WEIGHT: rdata_o[7:0] = cfg_q.weight;
      REG_BUDGET: rdata_o[BudgetWidth-1:0] = cfg_q.budget;
      REG_SLICE_MAX: rdata_o[SliceWidth-1:0] = cfg_q.slice_max;
      REG_MSTR_TIMEOUT: begin
        rdata_o[TimeoutWidth-1:0] = cfg_q.mstr_ack_timeout;
        rdata_o[16+:TimeoutWidth] = cfg_q.release_timeout;
      end
      REG_UPD_TIMEOUT: begin
        rdata_o[TimeoutWidth-1:0] = cfg_q.upd_ack_timeout;
        rdata_o[23:16] = cfg_q.upd_backoff;
        rdata_o[31:24] = cfg_q.response_window;
      end
      REG_RECOVER_TIME: rdata_o[TimeoutWidth-1:0] = cfg_q.recover_time;
      REG_DATA_TIMEOUT: rdata_o[CycleCountWidth-1:0] = cfg_q.data_timeout;
      REG_PERIODIC_TIMER: rdata_o[23:0] = cfg_q.periodic_interval;
      REG_MSTR_CFG: begin
        rdata_o[1:0] = cfg_q.mstr_type;
        rdata_o[5:4] = cfg_q.upd_type;
      end
      REG_TRACK_GAIN: begin
        rdata_o[7:0]  = cfg_q.track_kp;
        rdata_o[15:8] = cfg_q.track_ki;
      end
      REG_TRACK_CTRL: begin
        rdata_o[3:0]   = cfg_q.track_dead_band;
        rdata_o[7:4]   = cfg_q.track_step;
        rdata_o[31:16] = cfg_q.track_interval;
      end
      REG_WR_DRIFT_GAIN: rdata_o[15:0] = cfg_q.wr_drift_gain;
      REG_STATUS: rdata_o = rd_status;
      REG_ERROR: rdata_o = rd_error;
      REG_ERROR_INFO: rdata_o = rd_error_info;
      REG_IRQ_ENABLE: rdata_o[IrqWidth-1:0] = irq_enable_q;
      REG_IRQ_STATUS: rdata_o[IrqWidth-1:0] = irq_status_q;
      REG_HOST_VREF: rdata_o[7:0] = cfg_q.host_vref;
      REG_FENCE_COUNT: rdata_o[EventCountWidth-1:0] = count_q[CNT_FENCE];
      REG_REFUSAL_COUNT: rdata_o[EventCountWidth-1:0] = count_q[CNT_REFUSAL];
      REG_UPDATE_COUNT: rdata_o[EventCountWidth-1:0] = count_q[CNT_UPDATE];
      REG_JOB_COUNT: rdata_o[EventCountWidth-1:0] = count_q[CNT_JOB];
      REG_MISSED_COUNT: rdata_o[EventCountWidth-1:0] = count_q[CNT_MISSED];
      REG_DROPPED_COUNT: rdata_o[EventCountWidth-1:0] = count_q[CNT_DROPPED];
      default: mapped_o = 1'b0;
    endcase
  end

  `COC_ASSERT_INIT(rank_range_a, NumRanks >= 1 && NumRanks <= MaxRanks)

  // Clamped fields never exceed their limits
  `COC_ASSERT(slice_max_limit_a, cfg_q.slice_max <= SliceMaxLimit)
  `COC_ASSERT(mstr_timeout_limit_a,
              cfg_q.mstr_ack_timeout <= TimeoutLimit && cfg_q.release_timeout <= TimeoutLimit)
  `COC_ASSERT(upd_timeout_limit_a, cfg_q.upd_ack_timeout <= TimeoutLimit)

  // Submits and recovers are single-cycle pulses
  `COC_ASSERT(submit_pulse_a, job_submit_q |=> !job_submit_q)
  `COC_ASSERT(recover_pulse_a, recover_q |=> !recover_q)
  `COC_ASSERT(submit_ranks_a, job_submit_q |-> (job_q.ranks & ~RankMask) == '0)

  // An event is never lost to a clear in the same cycle
  `COC_ASSERT(error_set_wins_a, (error_set != '0) |=> (~error_q & $past(error_set)) == '0)
  `COC_ASSERT(irq_set_wins_a, (irq_set != '0) |=> (~irq_status_q & $past(irq_set)) == '0)
  `COC_ASSERT(no_cause_zero_a, !error_q.causes[ERR_NONE])

  `COC_ASSERT(irq_level_a, irq_q == |(irq_status_q & irq_enable_q))

  // Recovery completes on a clean record only
  `COC_ASSERT(recovered_clean_a, irq_set.recovered |-> !seq_status_i.dirty)
  `COC_ASSERT(recovering_unfenced_a, recovering_q |-> !$past(dfi_status_i.fenced))

  // Cover points
  `COC_COVER(error_clear_meets_set_c, (error_set & error_clear) != '0)
  `COC_COVER(irq_clear_meets_set_c, (irq_set & irq_clear) != '0)
  `COC_COVER(error_info_both_c, seq_status_i.fail_event && dfi_status_i.fence_event)
  `COC_COVER(count_saturated_c, count_q[CNT_REFUSAL] == '1)

  // A write to an unmapped offset changes nothing
  `COC_ASSERT(unmapped_write_inert_a, write_i && !mapped_o |=> cfg_q == $past(cfg_q)
                                      && irq_enable_q == $past(irq_enable_q))
  `COC_ASSERT(unmapped_write_no_pulse_a, write_i && !mapped_o |=> !job_submit_q && !recover_q)
  `COC_ASSERT(unmapped_write_no_clear_a,
              write_i && !mapped_o |-> error_clear == '0 && irq_clear == '0)

endmodule
// verilator lint_on SYNCASYNCNET
