// Unit testbench of coc_track against a model of the tracking loop

module coc_track_tb;
  import coc_pkg::*;

  parameter int unsigned NumSubch = 8;
  parameter int unsigned NumNibbles = 10;
  parameter int unsigned NumRanks = 2;
  parameter int unsigned CodeWidth = 7;

  localparam int NumCodes = 1 << CodeWidth;
  localparam int MoveMax = (1 << (CodeWidth - 1)) - 1;
  localparam longint HalfStep = 64'sd131072;
  localparam longint IntegBound = 64'sd4194304;
  localparam int MaxMismatchPrints = 20;

  // Assumptions where the specification is open
  //
  // A tracking write is a DELTA request whose code field holds the signed move
  // in CodeWidth-bit two's complement, and it is issued only while upd_win_i of its
  // subchannel is high. The unit raises upd_done_o once every write of the
  // window has landed or been dropped, also for a window with nothing to send,
  // and upd_want_o is a level that is low while dirty_i, fenced_i or a
  // disabled page holds (after ReactCycles). dly_done_i retires each accepted
  // write in order, with dly_drop_i also high for a dropped one, and a landed
  // write has its DELTA event in the same cycle, LandLatency after acceptance.
  //
  // Every cycle in which a subchannel is enabled, unfenced and not busy counts
  // towards its interval, whatever pd_valid_i is, dirty or not. Restart points
  // (read DQS landings and commits, fence edges) and the
  // expiry may sit a few cycles away from where this model puts them, so the
  // bench drives zero net counts for Guard cycles on both sides of each one.
  //
  // A read DQS move is written only to the ranks whose read DQS has been
  // committed since reset, and a read DQS commit of a rank drops the nibble's
  // pending read DQS move for that rank only. A write DQ commit does not restart the
  // interval. Fence and disable clear integrators, counts and the pending moves
  // whose first write was never offered, and keep committed flags, baselines
  // and applied corrections. A read DQS move whose first write was offered is
  // cut: it keeps its missing ranks if it landed somewhere and is dropped once
  // its writes are gone otherwise. An oscillator
  // count is its low byte then its high byte, taken when the high byte comes,
  // and the wanted correction is rounded half away from zero.
  localparam int LandLatency = 2;
  localparam int Guard = 8;
  localparam int GrantAfterExpiry = 120;
  localparam int GrantBeforeExpiry = 200;
  localparam int ReactCycles = 3;
  localparam int WantLatencyMax = 300;
  localparam int WindowMax = 3000;
  localparam bit CommitPerRank = 1'b1;

  // The next interval starts in the cycle after an expiry. A run can set
  // +expiry_gap=N to model a pass of N cycles that neither counts nor
  // accumulates, which is only for looking past that one difference.
  int expiry_gap = 0;

  // Clock, reset and DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  page_cfg_t [NumSubch-1:0] page_cfg;
  logic [NumSubch-1:0] pd_valid;
  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_early;
  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_late;
  logic [NumSubch-1:0] mstr_busy;
  logic [NumSubch-1:0] fenced;
  logic [NumSubch-1:0] dirty;
  logic [NumSubch-1:0] upd_win;
  logic [NumSubch-1:0] upd_want;
  logic [NumSubch-1:0] upd_defer;
  logic [NumSubch-1:0] upd_done;
  logic dly_valid;
  dly_req_t dly_req;
  logic dly_ready;
  logic dly_done;
  logic dly_drop;
  logic dly_event_valid;
  dly_event_t dly_event;
  logic osc_valid;
  osc_tag_t osc_tag;
  logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data;
  track_status_t [NumSubch-1:0] status;

  // Landings come from the delay port stand-in, commits from the test
  logic land_valid;
  dly_event_t land_event;
  logic inject_valid;
  dly_event_t inject_event;
  assign dly_event_valid = land_valid | inject_valid;
  assign dly_event = land_valid ? land_event : inject_event;

  coc_track #(
      .NumSubch  (NumSubch),
      .NumNibbles(NumNibbles),
      .NumRanks  (NumRanks),
      .CodeWidth (CodeWidth)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .page_cfg_i(page_cfg),
      .pd_valid_i(pd_valid),
      .pd_early_i(pd_early),
      .pd_late_i(pd_late),
      .mstr_busy_i(mstr_busy),
      .fenced_i(fenced),
      .dirty_i(dirty),
      .upd_win_i(upd_win),
      .upd_stop_i('0),
      .upd_want_o(upd_want),
      .upd_defer_o(upd_defer),
      .upd_done_o(upd_done),
      .overdue_o(),
      .dly_valid_o(dly_valid),
      .dly_req_o(dly_req),
      .dly_ready_i(dly_ready),
      .dly_done_i(dly_done),
      .dly_drop_i(dly_drop),
      .dly_event_valid_i(dly_event_valid),
      .dly_event_i(dly_event),
      .osc_valid_i(osc_valid),
      .osc_tag_i(osc_tag),
      .osc_data_i(osc_data),
      .status_o(status)
  );

  // Test state

  string test_name = "pi_numpy";
  int unsigned seed = 1;
  string log_dir = ".";
  string model_script = "dv/unit/pi_model.py";
  longint cycle = 0;
  longint cycle_budget = 2_000_000;
  int unsigned mismatches = 0;
  string first_failure = "";
  int log_fd = 0;
  bit debug = 1'b0;

  function automatic void fail(string reason);
    if (first_failure == "") first_failure = reason;
    if (mismatches < MaxMismatchPrints) $display("MISMATCH cycle %0d: %s", cycle, reason);
    mismatches++;
  endfunction

  function automatic int pick(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Knobs set by the test sequence

  typedef enum int {
    PD_OFF,
    PD_FIXED,
    PD_PLANT
  } pd_mode_e;

  pd_mode_e pd_mode[NumSubch];
  int fix_late[NumSubch][NumNibbles];
  int fix_early[NumSubch][NumNibbles];
  bit quiet[NumSubch];
  bit dirty_counts[NumSubch];
  bit refuse[NumSubch];
  bit hold_grants = 1'b0;
  bit manual_grant = 1'b0;
  bit grant_anytime = 1'b0;
  bit [NumSubch-1:0] grant_mask = '0;
  int grant_request = 0;
  int grant_latency_min = 10;
  int grant_latency_max = 40;
  int release_latency = 2;
  int ready_mode = 0;

  // Plant for the phase-detector sequence
  real plant_start[NumSubch][NumNibbles];
  real plant_rate[NumSubch];
  real plant_jitter = 1.0;
  int plant_samples = 8;

  // Delay port stand-in and shadow

  typedef struct {
    dly_req_t req;
    longint land_cycle;
    int low;
    int limit;
  } flight_t;

  flight_t flight[$];
  int shadow_rd[NumSubch][NumRanks][NumNibbles];
  int shadow_wr[NumSubch][NumRanks][NumNibbles];

  // Update windows of the handshake stand-in

  typedef enum int {
    WIN_IDLE,
    WIN_WAIT,
    WIN_OPEN,
    WIN_CLOSE
  } win_state_e;

  win_state_e win_state[NumSubch];
  longint win_at[NumSubch];
  longint win_opened[NumSubch];
  longint win_closed[NumSubch];
  int win_seq[NumSubch];
  int win_writes[NumSubch];
  int win_last_key[NumSubch];
  bit win_had_rd[NumSubch][NumNibbles];
  bit [NumRanks-1:0] win_rd_ranks[NumSubch][NumNibbles];
  bit win_had_wr[NumSubch][NumRanks][NumNibbles];
  int grant_count = 0;
  int last_write_seq = 0;
  int grant_seen = 0;
  int empty_run[NumSubch];
  int want_wait[NumSubch];
  int react_fence[NumSubch];
  int react_dirty[NumSubch];
  int react_disable[NumSubch];

  // Loop model

  longint acc[NumSubch][NumNibbles];
  longint integ[NumSubch][NumNibbles];
  int interval_count[NumSubch];
  int gap_left[NumSubch];
  int pend_rd[NumSubch][NumNibbles];
  bit [NumRanks-1:0] pend_rd_rank[NumSubch][NumNibbles];
  longint pend_rd_since[NumSubch][NumNibbles];
  int pend_wr[NumSubch][NumRanks][NumNibbles];
  int pend_rd_limit[NumSubch][NumNibbles];
  bit pend_rd_started[NumSubch][NumNibbles];
  bit pend_rd_landed[NumSubch][NumNibbles];
  bit pend_rd_cut[NumSubch][NumNibbles];
  bit win_carry[NumSubch];
  int idle_disabled[NumSubch];
  int issued_wr[NumSubch][NumRanks][NumNibbles];
  bit committed_rd[NumSubch][NumRanks][NumNibbles];
  bit committed_wr[NumSubch][NumRanks][NumNibbles];
  int applied[NumSubch][NumRanks][NumNibbles];
  int baseline[NumSubch][NumRanks][NumNibbles];
  bit has_baseline[NumSubch][NumRanks];
  int osc_low[NumSubch][NumRanks][NumNibbles];
  longint last_expiry[NumSubch];
  longint last_restart[NumSubch];
  bit was_fenced[NumSubch];
  bit was_enabled[NumSubch];

  // Figures
  int moves_rd = 0;
  int moves_wr = 0;
  int expiries = 0;
  int held_in_dead_band = 0;
  int limited = 0;
  int integ_held = 0;
  int largest_integ = 0;
  int skipped_pending = 0;
  int drops_seen = 0;
  int rd_moves_of[NumSubch][NumNibbles];
  int wr_moves_of[NumSubch][NumRanks][NumNibbles];
  longint batch_end[NumSubch];
  longint batch_grant[NumSubch];

  longint last_land[NumSubch];

  // Accepted tracking writes, kept while a test asks for them
  typedef struct {
    longint cycle;
    int subch;
    int rank;
    int nibble;
    dly_field_e field;
    int move;
    int window;
  } write_record_t;

  bit keep_writes = 1'b0;
  write_record_t write_log[$];

  bit catch_up = 1'b0;
  int catch_up_sign[NumSubch][NumNibbles];
  int catch_up_windows = 0;

  // Tracking accuracy
  bit measure_accuracy = 1'b0;
  longint lock_cycle[NumSubch][NumNibbles];
  real worst_after_lock = 0.0;
  real worst_with_jitter = 0.0;
  longint accuracy_start = 0;

  function automatic int interval_len(int s);
    int v = int'(page_cfg[s].track_interval);
    return (v < 256) ? 256 : v;
  endfunction

  function automatic int shape_move(longint magnitude, bit negative, int s);
    longint m = magnitude;
    if (m <= longint'(page_cfg[s].track_dead_band)) return 0;
    if (m > longint'(page_cfg[s].track_step)) m = longint'(page_cfg[s].track_step);
    if (m > MoveMax) m = MoveMax;
    return negative ? -int'(m) : int'(m);
  endfunction

  function automatic int step_limit(int s);
    int step = int'(page_cfg[s].track_step);
    return (step > MoveMax) ? MoveMax : step;
  endfunction

  // The dead band sees the exact output. A move cut by the step limit keeps
  // the old integrator.
  function automatic int pi_update(int s, int n, longint d);
    longint kp = longint'(page_cfg[s].track_kp);
    longint ki = longint'(page_cfg[s].track_ki);
    longint i = integ[s][n] + ki * d;
    longint u = kp * d + i;
    longint magnitude = (u < 0) ? -u : u;
    longint rounded = (magnitude + HalfStep) >>> 18;
    int limit = step_limit(s);
    if (magnitude <= (longint'(page_cfg[s].track_dead_band) <<< 18)) begin
      integ[s][n] = i;
      if (magnitude > 0) held_in_dead_band++;
      return 0;
    end
    if (rounded > longint'(limit)) begin
      limited++;
      if (i != integ[s][n]) integ_held++;
      return (u < 0) ? -limit : limit;
    end
    integ[s][n] = i;
    if ((i < 0 ? -i : i) > longint'(largest_integ)) largest_integ = int'(i < 0 ? -i : i);
    if (i >= IntegBound || i <= -IntegBound)
      fail($sformatf("subchannel %0d nibble %0d integrator %0d past 16 steps", s, n, i));
    return (u < 0) ? -int'(rounded) : int'(rounded);
  endfunction

  function automatic void restart(int s);
    interval_count[s] = 0;
    gap_left[s] = 0;
    last_restart[s] = cycle;
    for (int n = 0; n < NumNibbles; n++) acc[s][n] = 0;
  endfunction

  function automatic void drop_rd(int s, int n);
    pend_rd[s][n] = 0;
    pend_rd_limit[s][n] = 0;
    pend_rd_started[s][n] = 1'b0;
    pend_rd_landed[s][n] = 1'b0;
    pend_rd_cut[s][n] = 1'b0;
    for (int r = 0; r < NumRanks; r++) pend_rd_rank[s][n][r] = 1'b0;
  endfunction

  // A move whose first write was offered is cut, not dropped
  function automatic void clear_loop(int s);
    restart(s);
    for (int n = 0; n < NumNibbles; n++) begin
      integ[s][n] = 0;
      if (pend_rd[s][n] != 0 && pend_rd_started[s][n]) pend_rd_cut[s][n] = 1'b1;
      else drop_rd(s, n);
      for (int r = 0; r < NumRanks; r++) pend_wr[s][r][n] = 0;
    end
  endfunction

  function automatic bit has_cut(int s);
    for (int n = 0; n < NumNibbles; n++) if (pend_rd[s][n] != 0 && pend_rd_cut[s][n]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit in_flight(int s);
    foreach (flight[i]) if (int'(flight[i].req.write.subch) == s) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit pending_any(int s);
    for (int n = 0; n < NumNibbles; n++) begin
      if (pend_rd[s][n] != 0) return 1'b1;
      for (int r = 0; r < NumRanks; r++) if (pend_wr[s][r][n] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit loop_active(int s);
    return page_cfg[s].track_enable && !fenced[s] && !mstr_busy[s] && !dirty[s];
  endfunction

  function automatic void expire(int s);
    string line;
    expiries++;
    last_expiry[s] = cycle;
    if (log_fd != 0 || debug) begin
      line = $sformatf("E %0d %0d %0d %0d %0d %0d", cycle, s, page_cfg[s].track_kp,
                       page_cfg[s].track_ki, page_cfg[s].track_dead_band, page_cfg[s].track_step);
      for (int n = 0; n < NumNibbles; n++) line = {line, $sformatf(" %0d", acc[s][n])};
      if (log_fd != 0) $fdisplay(log_fd, "%s", line);
      if (debug) $display("%s", line);
    end
    for (int n = 0; n < NumNibbles; n++) begin
      int move;
      bit any = 1'b0;
      if (pend_rd[s][n] != 0) begin
        skipped_pending++;
        continue;
      end
      move = pi_update(s, n, acc[s][n]);
      if (debug) $display("  nibble %0d integrator %0d move %0d", n, integ[s][n], move);
      if (move == 0) continue;
      for (int r = 0; r < NumRanks; r++) begin
        bit take = CommitPerRank ? committed_rd[s][r][n] : 1'b1;
        for (int q = 0; q < NumRanks; q++) if (committed_rd[s][q][n]) any = 1'b1;
        pend_rd_rank[s][n][r] = take && any;
      end
      if (any) begin
        pend_rd[s][n] = move;
        pend_rd_limit[s][n] = 0;
        pend_rd_started[s][n] = 1'b0;
        pend_rd_landed[s][n] = 1'b0;
        pend_rd_cut[s][n] = 1'b0;
        pend_rd_since[s][n] = cycle;
      end
    end
    restart(s);
    gap_left[s] = expiry_gap;
  endfunction

  function automatic int wanted_correction(int s, int r, int n, int count);
    longint gain = longint'($signed(page_cfg[s].wr_drift_gain));
    longint product = gain * longint'(count - baseline[s][r][n]);
    longint magnitude = ((product < 0 ? -product : product) + 128) >>> 8;
    if (magnitude > 511) magnitude = 511;
    return product < 0 ? -int'(magnitude) : int'(magnitude);
  endfunction

  function automatic void oscillator_count(int s, int r, bit is_baseline, int count[NumNibbles]);
    if (is_baseline) begin
      has_baseline[s][r] = 1'b1;
      for (int n = 0; n < NumNibbles; n++) begin
        baseline[s][r][n] = count[n];
        applied[s][r][n] = 0;
        pend_wr[s][r][n] = 0;
        issued_wr[s][r][n] = 0;
      end
      return;
    end
    if (!has_baseline[s][r]) return;
    for (int n = 0; n < NumNibbles; n++) begin
      int difference = wanted_correction(s, r, n, count[n]) - applied[s][r][n];
      int move = shape_move(longint'(difference < 0 ? -difference : difference), difference < 0, s);
      if (move != 0 && committed_wr[s][r][n]) pend_wr[s][r][n] = move;
    end
  endfunction

  // Model step for one observed cycle, in the order events, counts, expiry
  task automatic model_cycle();
    int count[NumNibbles];
    // An offered read DQS write starts its move, also in the cycle of a cut
    if (dly_valid && dly_req.write.field == DLY_RD_DQS && int'(dly_req.write.subch) < NumSubch &&
        int'(dly_req.write.nibble) < NumNibbles &&
        pend_rd[int'(dly_req.write.subch)][int'(dly_req.write.nibble)] != 0)
      pend_rd_started[int'(dly_req.write.subch)][int'(dly_req.write.nibble)] = 1'b1;
    if (dly_event_valid) begin
      int s = int'(dly_event.subch);
      int r = int'(dly_event.rank);
      int n = int'(dly_event.nibble);
      if (dly_event.op == DLY_OP_DELTA) begin
        if (dly_event.field == DLY_RD_DQS) begin
          pend_rd_rank[s][n][r] = 1'b0;
          pend_rd_landed[s][n] = 1'b1;
          if (pend_rd_rank[s][n] == '0) drop_rd(s, n);
        end else if (dly_event.field == DLY_WR_DQS) begin
          // The move as issued, even when a disable or fence has since
          // cleared what was pending
          applied[s][r][n] += issued_wr[s][r][n];
          issued_wr[s][r][n] = 0;
          pend_wr[s][r][n] = 0;
        end
        if (dly_event.field == DLY_RD_DQS) restart(s);
      end else if (dly_event.op == DLY_OP_COMMIT) begin
        if (log_fd != 0)
          $fdisplay(log_fd, "C %0d %0d %0d %0d %0d", cycle, s, r, n, int'(dly_event.field));
        case (dly_event.field)
          DLY_RD_DQS: begin
            committed_rd[s][r][n] = 1'b1;
            pend_rd_rank[s][n][r] = 1'b0;
            if (pend_rd_rank[s][n] == '0) drop_rd(s, n);
            restart(s);
          end
          DLY_WR_DQS, DLY_WR_DQ: begin
            if (dly_event.field == DLY_WR_DQS) committed_wr[s][r][n] = 1'b1;
            for (int q = 0; q < NumNibbles; q++) begin
              applied[s][r][q] = 0;
              pend_wr[s][r][q] = 0;
              issued_wr[s][r][q] = 0;
            end
          end
          default: ;
        endcase
      end
    end

    if (osc_valid) begin
      int s = int'(osc_tag.subch);
      int r = int'(osc_tag.rank);
      if (!osc_tag.high_byte) begin
        for (int n = 0; n < NumNibbles; n++) osc_low[s][r][n] = int'(osc_data[n]);
      end else begin
        for (int n = 0; n < NumNibbles; n++) count[n] = int'(osc_data[n]) * 256 + osc_low[s][r][n];
        oscillator_count(s, r, osc_tag.baseline, count);
      end
    end

    for (int s = 0; s < NumSubch; s++) begin
      bit enabled = page_cfg[s].track_enable && !fenced[s];
      if (!enabled) begin
        if (was_enabled[s] && log_fd != 0) $fdisplay(log_fd, "F %0d %0d", cycle, s);
        clear_loop(s);
      end else if (!was_enabled[s]) begin
        restart(s);
      end
      was_enabled[s] = enabled;
      // A cut move that reached no rank goes once its writes are gone
      if (!enabled && win_state[s] == WIN_IDLE && !in_flight(s))
        for (int n = 0; n < NumNibbles; n++)
          if (pend_rd[s][n] != 0 && pend_rd_cut[s][n] && !pend_rd_landed[s][n]) drop_rd(s, n);
      // A dirty record takes no counts, and one seen outside a busy window
      // restarts the interval
      if (enabled && dirty[s] && !mstr_busy[s]) restart(s);
      if (!loop_active(s)) continue;
      if (gap_left[s] > 0) begin
        gap_left[s]--;
        continue;
      end
      interval_count[s]++;
      if (pd_valid[s])
        for (int n = 0; n < NumNibbles; n++)
          acc[s][n] += longint'(pd_late[s][n]) - longint'(pd_early[s][n]);
      if (interval_count[s] >= interval_len(s)) expire(s);
    end
  endtask

  // Checks on the unit's outputs in the observed cycle

  // A move is a CodeWidth-bit two's complement value, the upper code bits zero
  function automatic int move_of(code_t code);
    int value = int'(code) % NumCodes;
    return (value >= NumCodes / 2) ? value - NumCodes : value;
  endfunction

  function automatic int write_key(dly_req_t req);
    return int'(req.write.rank) * 64 + ((req.write.field == DLY_WR_DQS) ? 32 : 0) +
        int'(req.write.nibble);
  endfunction

  logic [NumSubch-1:0] want_before = '0;

  // Step limits seen at the last edge, and the limit of the offered write
  int limit_before[NumSubch];
  bit offer_held = 1'b0;
  int offer_limit = 0;

  function automatic int limit_move(int move, int limit);
    if (move > limit) return limit;
    if (move < -limit) return -limit;
    return move;
  endfunction

  task automatic check_outputs();
    if (debug)
      for (int s = 0; s < NumSubch; s++)
        if (upd_want[s] != want_before[s])
          $display("cycle %0d subchannel %0d want %0d, interval count %0d", cycle, s, upd_want[s],
                   interval_count[s]);
    want_before = upd_want;
    for (int s = 0; s < NumSubch; s++) begin
      react_fence[s] = fenced[s] ? react_fence[s] + 1 : 0;
      react_dirty[s] = dirty[s] ? react_dirty[s] + 1 : 0;
      react_disable[s] = page_cfg[s].track_enable ? 0 : react_disable[s] + 1;
      idle_disabled[s] = (page_cfg[s].track_enable || has_cut(s) || win_state[s] != WIN_IDLE) ?
          0 : idle_disabled[s] + 1;
      if (upd_want[s] && react_fence[s] > ReactCycles)
        fail($sformatf("subchannel %0d wants an update window while fenced", s));
      if (upd_want[s] && react_dirty[s] > ReactCycles)
        fail($sformatf("subchannel %0d wants an update window while dirty (H4)", s));
      if (upd_want[s] && react_disable[s] > ReactCycles && idle_disabled[s] > ReactCycles)
        fail($sformatf("subchannel %0d wants an update window with tracking disabled and no cut move",
                       s));
      if (pending_any(s) && !upd_want[s] && !fenced[s] && !dirty[s] && !mstr_busy[s] &&
          (page_cfg[s].track_enable || has_cut(s)) && win_state[s] != WIN_OPEN &&
          win_state[s] != WIN_CLOSE)
        want_wait[s]++;
      else want_wait[s] = 0;
      if (want_wait[s] == WantLatencyMax)
        fail($sformatf("subchannel %0d has pending moves and no update request for %0d cycles",
                       s, WantLatencyMax));
      if (upd_done[s] && win_state[s] == WIN_OPEN) begin
        foreach (flight[i])
          if (int'(flight[i].req.write.subch) == s)
            fail($sformatf("subchannel %0d ends its window with writes still in flight", s));
      end
    end

    // A write is issued in the cycle before it is first offered, and it keeps
    // the limit of that cycle while the port holds it
    if (dly_valid && !offer_held && int'(dly_req.write.subch) < NumSubch)
      offer_limit = limit_before[int'(dly_req.write.subch)];
    offer_held = dly_valid && !dly_ready;
    for (int s = 0; s < NumSubch; s++) limit_before[s] = step_limit(s);

    if (dly_valid && dly_ready) begin
      dly_req_t req = dly_req;
      int s = int'(req.write.subch);
      int r = int'(req.write.rank);
      int n = int'(req.write.nibble);
      int move = move_of(req.write.code);
      int move_limit = offer_limit;
      if (s < NumSubch && n < NumNibbles && req.write.field == DLY_RD_DQS &&
          pend_rd_limit[s][n] != 0)
        move_limit = pend_rd_limit[s][n];
      if (s >= NumSubch || r >= NumRanks || n >= NumNibbles) begin
        fail($sformatf("write outside the build: subchannel %0d rank %0d nibble %0d", s, r, n));
      end else begin
        if (int'(req.write.code) >= NumCodes)
          fail($sformatf("subchannel %0d move code 0x%0h has bits set above the code width", s,
                         req.write.code));
        if (req.op != DLY_OP_DELTA)
          fail($sformatf("tracking write with op %0d, not a delta", int'(req.op)));
        if (!upd_win[s] || win_state[s] != WIN_OPEN)
          fail($sformatf("subchannel %0d tracking write outside its update window", s));
        if (move == 0 || move > move_limit || -move > move_limit)
          fail($sformatf("subchannel %0d move %0d outside 1 to the step limit %0d of its move", s,
                         move, move_limit));
        if (win_seq[s] < last_write_seq)
          fail($sformatf("subchannel %0d writes after a later-granted window (grant order)", s));
        last_write_seq = win_seq[s];
        if (write_key(req) <= win_last_key[s])
          fail($sformatf("subchannel %0d batch order: rank %0d nibble %0d field %0d after key %0d",
                         s, r, n, int'(req.write.field), win_last_key[s]));
        win_last_key[s] = write_key(req);
        win_writes[s]++;
        if (win_writes[s] > 2 * NumNibbles * NumRanks)
          fail($sformatf("subchannel %0d batch longer than %0d writes", s, 2 * NumNibbles * NumRanks));
        if (req.write.field == DLY_RD_DQS && !committed_rd[s][r][n])
          fail($sformatf("subchannel %0d rank %0d nibble %0d read DQS moved before any commit", s,
                         r, n));
        if (req.write.field == DLY_WR_DQS && !committed_wr[s][r][n])
          fail($sformatf("subchannel %0d rank %0d nibble %0d write DQS moved before any commit", s,
                         r, n));
        if (req.write.field == DLY_RD_DQS && catch_up && catch_up_sign[s][n] != 0 &&
            (move > 0) != (catch_up_sign[s][n] > 0))
          fail($sformatf("subchannel %0d nibble %0d catch-up move %0d away from the true phase", s,
                         n, move));
        if (win_carry[s] && (req.write.field != DLY_RD_DQS || !pend_rd_cut[s][n]))
          fail($sformatf("subchannel %0d rank %0d nibble %0d field %0d written in the window that lands the rest of a cut move",
                         s, r, n, int'(req.write.field)));
        if (req.write.field == DLY_RD_DQS) begin
          if (pend_rd[s][n] == 0 || !pend_rd_rank[s][n][r])
            fail($sformatf("subchannel %0d rank %0d nibble %0d unexpected read DQS move %0d", s, r,
                           n, move));
          else if (move != limit_move(pend_rd[s][n], move_limit))
            fail($sformatf("subchannel %0d rank %0d nibble %0d read DQS move %0d, expected %0d", s,
                           r, n, move, limit_move(pend_rd[s][n], move_limit)));
          else begin
            // Later ranks keep the step of the first issue
            pend_rd[s][n] = move;
            pend_rd_limit[s][n] = move_limit;
          end
          if (win_had_rd[s][n] && r == 0)
            fail($sformatf("subchannel %0d nibble %0d two read DQS moves in one window", s, n));
          win_had_rd[s][n] = 1'b1;
          // Every lower rank that still owes the move goes first, in this window
          for (int q = 0; q < r; q++)
            if (pend_rd[s][n] != 0 && pend_rd_rank[s][n][q] && !win_rd_ranks[s][n][q])
              fail($sformatf("subchannel %0d nibble %0d read DQS move written on rank %0d before rank %0d",
                             s, n, r, q));
          win_rd_ranks[s][n][r] = 1'b1;
          moves_rd++;
          rd_moves_of[s][n]++;
        end else if (req.write.field == DLY_WR_DQS) begin
          if (pend_wr[s][r][n] == 0)
            fail($sformatf("subchannel %0d rank %0d nibble %0d unexpected write DQS move %0d", s, r,
                           n, move));
          else if (move != limit_move(pend_wr[s][r][n], offer_limit))
            fail($sformatf("subchannel %0d rank %0d nibble %0d write DQS move %0d, expected %0d", s,
                           r, n, move, limit_move(pend_wr[s][r][n], offer_limit)));
          else begin
            pend_wr[s][r][n] = move;
            issued_wr[s][r][n] = move;
          end
          if (win_had_wr[s][r][n])
            fail($sformatf("subchannel %0d rank %0d nibble %0d two write DQS moves in one window",
                           s, r, n));
          win_had_wr[s][r][n] = 1'b1;
          moves_wr++;
          wr_moves_of[s][r][n]++;
        end else begin
          fail($sformatf("tracking write to field %0d", int'(req.write.field)));
        end
        flight.push_back('{req: req, land_cycle: cycle + LandLatency - 1, low: 0,
                           limit: move_limit});
        if (keep_writes)
          write_log.push_back('{cycle: cycle, subch: s, rank: r, nibble: n, field: req.write.field,
                                move: move, window: win_seq[s]});
      end
    end
  endtask

  // Handshake stand-in: grants after a latency, refuses on request

  function automatic bit grantable(int s);
    int count = interval_count[s];
    if (refuse[s] || hold_grants || mstr_busy[s] || fenced[s] || dirty[s]) return 1'b0;
    if (manual_grant) return 1'b0;
    // Nothing counts with tracking disabled, so no guard is needed
    if (!page_cfg[s].track_enable || grant_anytime) return 1'b1;
    if (count < GrantAfterExpiry || interval_len(s) - count < GrantBeforeExpiry) return 1'b0;
    return 1'b1;
  endfunction

  task automatic open_window(int s);
    win_state[s] = WIN_OPEN;
    win_opened[s] = cycle;
    win_seq[s] = ++grant_count;
    win_writes[s] = 0;
    win_last_key[s] = -1;
    win_carry[s] = has_cut(s);
    batch_grant[s] = cycle;
    for (int n = 0; n < NumNibbles; n++) begin
      real lag = plant_center(s, n) - real'(shadow_rd[s][0][n]);
      win_had_rd[s][n] = 1'b0;
      win_rd_ranks[s][n] = '0;
      for (int r = 0; r < NumRanks; r++) win_had_wr[s][r][n] = 1'b0;
      catch_up_sign[s][n] = (lag >= 3.0) ? 1 : (lag <= -3.0) ? -1 : 0;
    end
  endtask

  task automatic close_window(int s);
    win_state[s] = WIN_IDLE;
    win_closed[s] = cycle;
    if (win_writes[s] == 0) empty_run[s]++;
    else empty_run[s] = 0;
    if (empty_run[s] == 6)
      fail($sformatf("subchannel %0d asked for six windows in a row and sent nothing", s));
    for (int n = 0; n < NumNibbles; n++) begin
      if (catch_up && catch_up_sign[s][n] != 0 && !win_had_rd[s][n] && !fenced[s]) begin
        fail($sformatf("subchannel %0d nibble %0d lags 3 steps or more and its window moved nothing",
                       s, n));
      end
      if (catch_up && catch_up_sign[s][n] != 0) catch_up_windows++;
      if (pend_rd[s][n] != 0 && pend_rd_since[s][n] < win_opened[s] && !fenced[s] &&
          (pend_rd_cut[s][n] || !win_carry[s]))
        fail($sformatf("subchannel %0d nibble %0d read DQS move %0d pending at the grant was not sent",
                       s, n, pend_rd[s][n]));
    end
  endtask

  task automatic drive_windows(output logic [NumSubch-1:0] next_win);
    bit manual_now = manual_grant && (grant_request != grant_seen);
    if (manual_now) grant_seen = grant_request;
    for (int s = 0; s < NumSubch; s++) begin
      case (win_state[s])
        WIN_IDLE: begin
          // As coc_dfi, a new request waits while tracking defers it
          if (manual_now && grant_mask[s] && upd_want[s] && !upd_defer[s] && !fenced[s] &&
              !dirty[s] && !mstr_busy[s])
            open_window(s);
          else if (upd_want[s] && !upd_defer[s] && grantable(s)) begin
            win_state[s] = WIN_WAIT;
            win_at[s] = cycle + pick(grant_latency_min, grant_latency_max);
            if (win_at[s] == cycle) open_window(s);
          end
        end
        WIN_WAIT: begin
          if (!upd_want[s] || fenced[s] || mstr_busy[s]) win_state[s] = WIN_IDLE;
          else if (cycle >= win_at[s] && grantable(s)) open_window(s);
        end
        WIN_OPEN: begin
          if (fenced[s]) close_window(s);
          else if (upd_done[s]) begin
            win_state[s] = WIN_CLOSE;
            win_at[s] = cycle + release_latency;
            batch_end[s] = cycle;
          end else if (cycle - win_opened[s] > WindowMax) begin
            fail($sformatf("subchannel %0d update window open for %0d cycles", s, WindowMax));
            close_window(s);
          end
        end
        WIN_CLOSE: begin
          if (fenced[s] || cycle >= win_at[s]) close_window(s);
        end
        default: win_state[s] = WIN_IDLE;
      endcase
      next_win[s] = (win_state[s] == WIN_OPEN || win_state[s] == WIN_CLOSE);
    end
  endtask

  // Delay port stand-in: lands or drops the oldest write, one a cycle

  task automatic drive_port(logic [NumSubch-1:0] next_win);
    land_valid <= 1'b0;
    dly_done <= 1'b0;
    dly_drop <= 1'b0;
    if (flight.size() > 0 && flight[0].land_cycle <= cycle) begin
      dly_req_t req = flight[0].req;
      int s = int'(req.write.subch);
      int r = int'(req.write.rank);
      int n = int'(req.write.nibble);
      int move = move_of(req.write.code);
      if (next_win[s]) begin
        dly_event_t ev;
        ev.subch = req.write.subch;
        ev.rank = req.write.rank;
        ev.nibble = req.write.nibble;
        ev.field = req.write.field;
        ev.op = DLY_OP_DELTA;
        land_valid <= 1'b1;
        land_event <= ev;
        dly_done <= 1'b1;
        last_land[s] = cycle;
        if (req.write.field == DLY_RD_DQS)
          shadow_rd[s][r][n] = (shadow_rd[s][r][n] + move + NumCodes) % NumCodes;
        else shadow_wr[s][r][n] = (shadow_wr[s][r][n] + move + NumCodes) % NumCodes;
        if (log_fd != 0)
          $fdisplay(log_fd, "M %0d %0d %0d %0d %0d %0d %0d", cycle, s, r, n, int'(req.write.field),
                    move, flight[0].limit);
        void'(flight.pop_front());
      end else begin
        flight[0].low++;
        if (flight[0].low >= 2) begin
          dly_done <= 1'b1;
          dly_drop <= 1'b1;
          drops_seen++;
          void'(flight.pop_front());
        end
      end
    end
    case (ready_mode)
      0: dly_ready <= 1'b1;
      1: dly_ready <= cycle[0];
      2: dly_ready <= ($urandom % 2) == 0;
      4: dly_ready <= 1'b0;
      5: dly_ready <= cycle[1:0] == 2'b00;
      default: dly_ready <= ($urandom % 4) != 0;
    endcase
  endtask

  // Phase-detector counts of the coming cycle

  function automatic bit in_guard(int s);
    int count = interval_count[s];
    if (quiet[s] || gap_left[s] > 0) return 1'b1;
    if (dirty_counts[s] && dirty[s]) return 1'b0;
    if (count < Guard || interval_len(s) - count <= Guard) return 1'b1;
    if (win_state[s] != WIN_IDLE) return 1'b1;
    if (cycle - win_closed[s] < Guard) return 1'b1;
    return 1'b0;
  endfunction

  function automatic real plant_center(int s, int n);
    return plant_start[s][n] + plant_rate[s] * real'(cycle);
  endfunction

  task automatic drive_phase_detector();
    for (int s = 0; s < NumSubch; s++) begin
      bit zero = in_guard(s);
      pd_valid[s] <= (pd_mode[s] != PD_OFF);
      for (int n = 0; n < NumNibbles; n++) begin
        int late = 0;
        int early = 0;
        if (pd_mode[s] == PD_FIXED && !zero) begin
          late = fix_late[s][n];
          early = fix_early[s][n];
        end else if (pd_mode[s] == PD_PLANT) begin
          if (zero) begin
            late = plant_samples / 2;
            early = plant_samples / 2;
          end else begin
            real jitter = plant_jitter * (real'($urandom % 65536) / 32768.0 - 1.0);
            real error = real'(shadow_rd[s][0][n]) - plant_center(s, n) - jitter;
            real p_late = 0.5 - 0.25 * error;
            int threshold;
            if (p_late < 0.0) p_late = 0.0;
            if (p_late > 1.0) p_late = 1.0;
            threshold = int'(p_late * 65536.0);
            for (int k = 0; k < plant_samples; k++) if (int'($urandom % 65536) < threshold) late++;
            early = plant_samples - late;
          end
        end
        pd_late[s][n] <= PdCountWidth'(late);
        pd_early[s][n] <= PdCountWidth'(early);
      end
    end
  endtask

  task automatic measure();
    for (int s = 0; s < NumSubch; s++)
    for (int n = 0; n < NumNibbles; n++) begin
      real distance = real'(shadow_rd[s][0][n]) - plant_center(s, n);
      if (distance < 0.0) distance = -distance;
      if (lock_cycle[s][n] < 0 && distance <= 1.0) lock_cycle[s][n] = cycle;
      if (lock_cycle[s][n] >= 0 && distance > worst_after_lock) worst_after_lock = distance;
      if (lock_cycle[s][n] >= 0 && distance + plant_jitter > worst_with_jitter)
        worst_with_jitter = distance + plant_jitter;
      if (win_state[s] == WIN_IDLE && cycle - win_closed[s] > 4)
        for (int r = 1; r < NumRanks; r++)
          if (committed_rd[s][r][n] && shadow_rd[s][r][n] != shadow_rd[s][0][n])
          fail($sformatf("subchannel %0d nibble %0d read DQS of rank %0d differs from rank 0", s, n,
                         r));
    end
  endtask

  // Environment, one step per clock edge

  always @(posedge clk) begin
    logic [NumSubch-1:0] next_win;
    if (!rst_n) begin
      upd_win <= '0;
      dly_ready <= 1'b0;
      dly_done <= 1'b0;
      dly_drop <= 1'b0;
      land_valid <= 1'b0;
      pd_valid <= '0;
      pd_late <= '0;
      pd_early <= '0;
      if (upd_want != '0 || dly_valid)
        if (cycle > 2) fail("want or valid high in reset");
    end else begin
      cycle <= cycle + 1;
      if (cycle > cycle_budget) begin
        $display("TEST FAILED: %s seed=%0d: watchdog, %0d cycles used", test_name, seed, cycle);
        $fatal(1);
      end
      if (land_valid && inject_valid) fail("bench collision of a landing and an injected commit");
      model_cycle();
      check_outputs();
      drive_windows(next_win);
      upd_win <= next_win;
      drive_port(next_win);
      drive_phase_detector();
      if (measure_accuracy && cycle % 16 == 0) measure();
    end
  end

  // Test sequence helpers, all driven at the falling edge

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_gains(int s, int kp, int ki, int dead_band, int step, int interval);
    page_cfg[s].track_kp = 8'(kp);
    page_cfg[s].track_ki = 8'(ki);
    page_cfg[s].track_dead_band = 4'(dead_band);
    page_cfg[s].track_step = 4'(step);
    page_cfg[s].track_interval = 16'(interval);
  endtask

  task automatic set_fixed(int s, int n, int net);
    fix_late[s][n] = net > 0 ? net : 0;
    fix_early[s][n] = net < 0 ? -net : 0;
  endtask

  task automatic set_fixed_all(int s, int net);
    for (int n = 0; n < NumNibbles; n++) set_fixed(s, n, net);
  endtask

  // Waits deadline no window is open and the port is empty, then holds grants
  task automatic quiesce();
    bit busy_port;
    hold_grants = 1'b1;
    do begin
      @(negedge clk);
      busy_port = flight.size() != 0 || land_valid;
      for (int s = 0; s < NumSubch; s++)
        if (win_state[s] == WIN_OPEN || win_state[s] == WIN_CLOSE) busy_port = 1'b1;
    end while (busy_port);
  endtask

  task automatic commit(int s, int r, int n, dly_field_e field, int code);
    dly_event_t ev;
    ev.subch = subch_id_t'(s);
    ev.rank = rank_id_t'(r);
    ev.nibble = nibble_id_t'(n);
    ev.field = field;
    ev.op = DLY_OP_COMMIT;
    inject_event = ev;
    inject_valid = 1'b1;
    if (field == DLY_RD_DQS) shadow_rd[s][r][n] = code;
    if (field == DLY_WR_DQS) shadow_wr[s][r][n] = code;
    @(negedge clk);
    inject_valid = 1'b0;
  endtask

  // Commits a field of every nibble and rank of a subchannel, quiet around it
  task automatic commit_all(int s, dly_field_e field, int code);
    quiet[s] = 1'b1;
    quiesce();
    wait_cycles(Guard);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) commit(s, r, n, field, code);
    wait_cycles(Guard);
    quiet[s] = 1'b0;
    hold_grants = 1'b0;
  endtask

  task automatic commit_nibble(int s, int n, dly_field_e field);
    quiesce();
    for (int r = 0; r < NumRanks; r++) commit(s, r, n, field, 64);
    hold_grants = 1'b0;
  endtask

  // A job end leaves the interval running, so the bench only keeps the
  // counts quiet around it
  task automatic end_job(int s);
    quiet[s] = 1'b1;
    wait_cycles(2 * Guard + 1);
    quiet[s] = 1'b0;
  endtask

  task automatic send_count(int s, int r, bit is_baseline, int count[NumNibbles]);
    quiesce();
    osc_tag.subch = subch_id_t'(s);
    osc_tag.rank = rank_id_t'(r);
    osc_tag.baseline = is_baseline;
    osc_tag.high_byte = 1'b0;
    for (int n = 0; n < NumNibbles; n++) osc_data[n] = MrDataWidth'(count[n] % 256);
    osc_valid = 1'b1;
    @(negedge clk);
    osc_tag.high_byte = 1'b1;
    for (int n = 0; n < NumNibbles; n++) osc_data[n] = MrDataWidth'(count[n] / 256);
    @(negedge clk);
    osc_valid = 1'b0;
    wait_cycles(20);
    hold_grants = 1'b0;
  endtask

  task automatic busy_on(int s);
    quiet[s] = 1'b1;
    wait_cycles(Guard);
    refuse[s] = 1'b1;
    while (win_state[s] != WIN_IDLE) @(negedge clk);
    mstr_busy[s] = 1'b1;
    wait_cycles(Guard);
    quiet[s] = 1'b0;
  endtask

  task automatic busy_off(int s);
    quiet[s] = 1'b1;
    wait_cycles(Guard);
    mstr_busy[s] = 1'b0;
    refuse[s] = 1'b0;
    wait_cycles(Guard);
    quiet[s] = 1'b0;
  endtask

  task automatic wait_expiry(int s);
    longint seen = last_expiry[s];
    while (last_expiry[s] == seen) @(negedge clk);
  endtask

  // Waits deadline the model's interval of s has counted the given cycles
  task automatic wait_count(int s, int count);
    while (interval_count[s] != count) @(negedge clk);
  endtask

  // Stops stimulus, lets every pending move land and checks that it did
  task automatic drain(int max_cycles);
    longint deadline;
    for (int s = 0; s < NumSubch; s++) begin
      refuse[s] = 1'b0;
      if (pd_mode[s] == PD_FIXED) set_fixed_all(s, 0);
    end
    hold_grants = 1'b0;
    manual_grant = 1'b0;
    deadline = cycle + max_cycles;
    while (cycle < deadline) begin
      bit any = 1'b0;
      @(negedge clk);
      for (int s = 0; s < NumSubch; s++)
        if ((pending_any(s) && !fenced[s] && !dirty[s] && page_cfg[s].track_enable) ||
            win_state[s] != WIN_IDLE)
          any = 1'b1;
      if (!any && flight.size() == 0) break;
    end
    for (int s = 0; s < NumSubch; s++)
      if (pending_any(s) && !fenced[s] && !dirty[s] && page_cfg[s].track_enable)
        fail($sformatf("subchannel %0d still has expected moves that never landed", s));
  endtask

  task automatic finish_test();
    if (first_failure == "" && expiries == 0) first_failure = "no interval expired, nothing checked";
    $display("figures: %0d expiries, %0d read DQS and %0d write DQS moves, %0d held in the dead band, %0d limited, %0d integrator holds, largest integrator %0d, %0d skipped while pending, %0d drops, %0d cycles",
             expiries, moves_rd, moves_wr, held_in_dead_band, limited, integ_held, largest_integ, skipped_pending,
             drops_seen, cycle);
    if (first_failure == "") begin
      $display("TEST PASSED: %s seed=%0d", test_name, seed);
      $finish;
    end else begin
      $display("TEST FAILED: %s seed=%0d: %s (%0d mismatches)", test_name, seed, first_failure,
               mismatches);
      $fatal(1);
    end
  endtask

  // Configuration

  task automatic default_config();
    for (int s = 0; s < NumSubch; s++) begin
      page_cfg[s] = '0;
      page_cfg[s].enable = 1'b1;
      page_cfg[s].track_enable = 1'b1;
      page_cfg[s].weight = 8'd4;
      page_cfg[s].slice_max = 13'd4096;
      page_cfg[s].upd_ack_timeout = 12'd200;
      page_cfg[s].upd_backoff = 8'd32;
      page_cfg[s].response_window = 8'd8;
      page_cfg[s].wr_drift_gain = 16'd256;
      set_gains(s, 16, 2, 1, 1, 4096);
      pd_mode[s] = PD_FIXED;
      set_fixed_all(s, 0);
      quiet[s] = 1'b0;
      dirty_counts[s] = 1'b0;
      refuse[s] = 1'b0;
      plant_rate[s] = 0.0;
      last_expiry[s] = -1;
      win_state[s] = WIN_IDLE;
      win_closed[s] = -1000;
      win_carry[s] = 1'b0;
      idle_disabled[s] = 0;
      was_enabled[s] = 1'b0;
      for (int n = 0; n < NumNibbles; n++) begin
        lock_cycle[s][n] = -1;
        rd_moves_of[s][n] = 0;
        for (int r = 0; r < NumRanks; r++) begin
          shadow_rd[s][r][n] = 64;
          shadow_wr[s][r][n] = 64;
          wr_moves_of[s][r][n] = 0;
        end
      end
    end
    mstr_busy = '0;
    fenced = '0;
    dirty = '0;
    osc_valid = 1'b0;
    osc_tag = '0;
    osc_data = '0;
    inject_valid = 1'b0;
    inject_event = '0;
  endtask

  // Tests

  // Ramp and jitter on every nibble, moves checked here and by the NumPy model
  task automatic test_pi_numpy();
    string path = $sformatf("%s/pi_numpy_s%0d.txt", log_dir, seed);
    longint start;
    longint latest_lock = 0;
    int status_code;
    cycle_budget = 600_000;
    log_fd = $fopen(path, "w");
    if (log_fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    $fdisplay(log_fd, "B %0d %0d %0d %0d", NumSubch, NumNibbles, NumRanks, CodeWidth);
    ready_mode = 3;
    start = cycle;
    for (int s = 0; s < NumSubch; s++) begin
      pd_mode[s] = PD_PLANT;
      plant_rate[s] = (s % 2 == 0 ? 1.0 : -1.0) / 20000.0;
      for (int n = 0; n < NumNibbles; n++)
        plant_start[s][n] = 64.0 + real'(pick(-600, 600)) / 100.0 - plant_rate[s] * real'(start);
    end
    for (int s = 0; s < NumSubch; s++) begin
      commit_all(s, DLY_RD_DQS, 64);
      commit_all(s, DLY_WR_DQS, 64);
    end
    measure_accuracy = 1'b1;
    wait_cycles(420_000);
    measure_accuracy = 1'b0;
    for (int s = 0; s < NumSubch; s++) pd_mode[s] = PD_FIXED;
    drain(20_000);
    $fdisplay(log_fd, "Z %0d", cycle);
    $fclose(log_fd);
    log_fd = 0;

    for (int s = 0; s < NumSubch; s++)
    for (int n = 0; n < NumNibbles; n++) begin
      if (lock_cycle[s][n] < 0) fail($sformatf("subchannel %0d nibble %0d never locked", s, n));
      else if (lock_cycle[s][n] - start > latest_lock) latest_lock = lock_cycle[s][n] - start;
    end
    $display("tracking accuracy: lock after %0d cycles, worst distance after lock %0.2f steps from the ramp (%0.2f with the jitter bound)",
             latest_lock, worst_after_lock, worst_with_jitter);
    if (latest_lock > 150_000) fail($sformatf("lock took %0d cycles, over 150,000", latest_lock));
    if (worst_after_lock > 2.0)
      fail($sformatf("tracked read DQS %0.2f steps from the true phase after lock", worst_after_lock));

    status_code = $system($sformatf("python3 %s %s", model_script, path));
    if (status_code != 0) fail($sformatf("NumPy model comparison failed, exit status %0d", status_code));
  endtask

  // Random gains and counts; every move is checked against the model
  task automatic test_step_deadband();
    longint deadline;
    cycle_budget = 400_000;
    ready_mode = 2;
    for (int s = 0; s < NumSubch; s++) begin
      set_gains(s, pick(8, 255), (s == NumSubch - 1) ? 255 : pick(0, 48), pick(0, 6), pick(1, 15),
                pick(1024, 3000));
      $display("subchannel %0d: kp %0d ki %0d dead band %0d step %0d interval %0d", s,
               page_cfg[s].track_kp, page_cfg[s].track_ki, page_cfg[s].track_dead_band,
               page_cfg[s].track_step, page_cfg[s].track_interval);
      commit_all(s, DLY_RD_DQS, 64);
    end
    deadline = cycle + 150_000;
    while (cycle < deadline) begin
      int s = pick(0, NumSubch - 1);
      for (int n = 0; n < NumNibbles; n++) set_fixed(s, n, pick(-15, 15));
      wait_cycles(pick(100, 600));
    end
    drain(30_000);
    if (moves_rd == 0) fail("no move was made");
    if (held_in_dead_band == 0) fail("no update fell inside the dead band");
    if (limited == 0) fail("no update reached the step limit");
    if (integ_held == 0) fail("no integrator was held by the step limit");
  endtask

  // R2: nothing accumulates while busy, landings drop counts, and a read DQ
  // commit keeps them
  task automatic test_hold_windows();
    int partial;
    cycle_budget = 200_000;
    for (int s = 0; s < 4; s++) begin
      set_gains(s, 64, 0, 0, 15, 2048);
      commit_all(s, DLY_RD_DQS, 64);
    end

    // Busy subchannel 0 against subchannel 1 with the same counts
    busy_on(0);
    set_fixed_all(0, 15);
    set_fixed_all(1, 15);
    wait_cycles(1500);
    set_fixed_all(0, 0);
    set_fixed_all(1, 0);
    wait_cycles(1500);
    busy_off(0);

    // Subchannel 2: nibble 0 makes a pending move, nibble 1 counts deadline it lands
    refuse[2] = 1'b1;
    wait_count(2, Guard + 4);
    set_fixed(2, 0, 15);
    wait_expiry(2);
    set_fixed(2, 0, 0);
    wait_count(2, Guard + 10);
    set_fixed(2, 1, 15);
    wait_count(2, 1000);
    set_fixed(2, 1, 0);
    refuse[2] = 1'b0;

    // Subchannel 3: nibble 1 counts half an interval, then read DQ is committed
    wait_count(3, Guard + 10);
    set_fixed(3, 1, 15);
    wait_count(3, 1000);
    set_fixed(3, 1, 0);
    quiesce();
    commit(3, 0, 1, DLY_RD_DQ, 40);
    hold_grants = 1'b0;

    wait_cycles(3 * 2048);
    drain(20_000);
    partial = 0;
    for (int n = 0; n < NumNibbles; n++) partial += rd_moves_of[0][n];
    if (partial != 0) fail($sformatf("busy subchannel 0 moved %0d times", partial));
    partial = 0;
    for (int n = 0; n < NumNibbles; n++) partial += rd_moves_of[1][n];
    if (partial == 0) fail("control subchannel 1 did not move, so the busy check proves nothing");
    if (rd_moves_of[2][0] == 0) fail("subchannel 2 nibble 0 never moved");
    if (rd_moves_of[2][1] != 0) fail("subchannel 2 nibble 1 moved on counts from before a landing");
    if (rd_moves_of[3][1] == 0) fail("subchannel 3 nibble 1 lost its counts at a read DQ commit");
  endtask

  // H2, H3: a read DQS commit wins over tracking, the integrator is kept
  task automatic test_retrain_wins();
    int early_moves;
    cycle_budget = 300_000;

    // Subchannel 0: a pending move dropped by a commit, integrator kept
    set_gains(0, 16, 16, 0, 15, 2048);
    commit_all(0, DLY_RD_DQS, 64);
    refuse[0] = 1'b1;
    wait_count(0, Guard + 4);
    set_fixed(0, 0, 12);
    wait_expiry(0);
    set_fixed(0, 0, 0);
    wait_cycles(300);
    if (pend_rd[0][0] == 0) fail("bench: no pending move to drop on subchannel 0");
    quiet[0] = 1'b1;
    wait_cycles(Guard);
    commit_nibble(0, 0, DLY_RD_DQS);
    wait_cycles(Guard);
    quiet[0] = 1'b0;
    refuse[0] = 1'b0;
    wait_expiry(0);
    wait_cycles(600);
    if (rd_moves_of[0][0] == 0) fail("subchannel 0 nibble 0: no move from the kept integrator");
    set_gains(0, 16, 0, 0, 15, 2048);
    drain(20_000);

    // Subchannel 1: commits near the expiry, so the result is in flight or the counts are dropped
    set_gains(1, 16, 0, 0, 15, 2048);
    commit_all(1, DLY_RD_DQS, 64);
    for (int trial = 0; trial < 14; trial++) begin
      int n = trial % NumNibbles;
      int offset = trial - 3;
      longint target;
      wait_count(1, Guard + 4);
      set_fixed(1, n, 15);
      wait_count(1, interval_len(1) - 40);
      hold_grants = 1'b1;
      target = cycle + 40 + offset;
      while (cycle < target) @(negedge clk);
      for (int r = 0; r < NumRanks; r++) commit(1, r, n, DLY_RD_DQS, 64);
      set_fixed(1, n, 0);
      hold_grants = 1'b0;
      wait_cycles(200);
    end
    early_moves = 0;
    for (int n = 0; n < NumNibbles; n++) early_moves += rd_moves_of[1][n];
    if (early_moves != 0) fail($sformatf("subchannel 1 made %0d moves from counts before a commit", early_moves));

    // Subchannel 2: a commit in mid-interval drops the counts before it
    set_gains(2, 16, 0, 0, 15, 2048);
    commit_all(2, DLY_RD_DQS, 64);
    wait_count(2, Guard + 4);
    set_fixed(2, 3, 15);
    wait_count(2, 1000);
    set_fixed(2, 3, 0);
    quiet[2] = 1'b1;
    wait_cycles(Guard);
    commit_nibble(2, 3, DLY_RD_DQS);
    wait_cycles(Guard);
    quiet[2] = 1'b0;
    set_fixed(2, 3, 8);
    wait_expiry(2);
    set_fixed(2, 3, 0);
    wait_cycles(600);
    if (rd_moves_of[2][3] != NumRanks)
      fail($sformatf("subchannel 2 nibble 3: %0d writes after the commit, expected one per rank",
                     rd_moves_of[2][3]));
    drain(20_000);

    // Subchannel 3: a commit of one rank drops the pending move of that rank only
    if (NumRanks > 1) begin
      set_gains(3, 16, 0, 0, 15, 2048);
      commit_all(3, DLY_RD_DQS, 64);
      refuse[3] = 1'b1;
      wait_count(3, Guard + 4);
      set_fixed(3, 1, 12);
      wait_expiry(3);
      set_fixed(3, 1, 0);
      wait_cycles(300);
      if (pend_rd[3][1] != 1) fail("bench: no pending move of one step on subchannel 3");
      quiet[3] = 1'b1;
      quiesce();
      wait_cycles(Guard);
      commit(3, 0, 1, DLY_RD_DQS, 64);
      wait_cycles(Guard);
      quiet[3] = 1'b0;
      hold_grants = 1'b0;
      refuse[3] = 1'b0;
      wait_cycles(3000);
      if (shadow_rd[3][0][1] != 64 || shadow_rd[3][1][1] != 65)
        fail($sformatf("subchannel 3 nibble 1: rank 0 at %0d and rank 1 at %0d, expected 64 and 65",
                       shadow_rd[3][0][1], shadow_rd[3][1][1]));
      drain(20_000);
    end
  endtask

  // Long refusal: moves held, no windup, one step per window to catch up
  task automatic test_refused_windows();
    longint start;
    cycle_budget = 700_000;
    ready_mode = 3;
    start = cycle;
    for (int s = 0; s < NumSubch; s++) begin
      pd_mode[s] = PD_PLANT;
      plant_rate[s] = (s % 2 == 0 ? 1.0 : -1.0) / 20000.0;
      for (int n = 0; n < NumNibbles; n++)
        plant_start[s][n] = 64.0 + real'(pick(-200, 200)) / 100.0 - plant_rate[s] * real'(start);
      commit_all(s, DLY_RD_DQS, 64);
    end
    wait_cycles(60_000);
    for (int s = 0; s < NumSubch; s++) refuse[s] = 1'b1;
    wait_cycles(120_000);
    if (skipped_pending == 0) fail("no update was skipped while its move was pending");
    catch_up = 1'b1;
    for (int s = 0; s < NumSubch; s++) refuse[s] = 1'b0;
    wait_cycles(100_000);
    catch_up = 1'b0;
    for (int s = 0; s < NumSubch; s++)
    for (int n = 0; n < NumNibbles; n++) lock_cycle[s][n] = -1;
    worst_after_lock = 0.0;
    measure_accuracy = 1'b1;
    wait_cycles(60_000);
    measure_accuracy = 1'b0;
    $display("catch-up windows with a lagging nibble: %0d, worst distance afterwards %0.2f steps",
             catch_up_windows, worst_after_lock);
    if (catch_up_windows == 0) fail("no nibble lagged 3 steps when windows returned");
    if (worst_after_lock > 2.0)
      fail($sformatf("after catching up the code ran %0.2f steps from the true phase",
                     worst_after_lock));
    for (int s = 0; s < NumSubch; s++) pd_mode[s] = PD_FIXED;
    drain(30_000);
  endtask

  task automatic fence_edge(int s, bit value);
    quiet[s] = 1'b1;
    wait_cycles(Guard);
    fenced[s] = value;
    wait_cycles(Guard);
    quiet[s] = 1'b0;
  endtask

  // Fence, dirty record and fields not committed since reset
  task automatic test_fence_dirty();
    int count[NumNibbles];
    int snapshot;
    cycle_budget = 300_000;
    for (int s = 0; s < NumSubch; s++) set_gains(s, 16, 0, 0, 15, 2048);

    // Nothing committed: no move at all
    set_fixed_all(0, 15);
    for (int r = 0; r < NumRanks; r++) begin
      for (int n = 0; n < NumNibbles; n++) count[n] = 1000 + 40 * n;
      send_count(0, r, 1'b1, count);
      for (int n = 0; n < NumNibbles; n++) count[n] = 1005 + 40 * n;
      send_count(0, r, 1'b0, count);
    end
    wait_cycles(3 * 2048);
    if (moves_rd + moves_wr != 0) fail("a field not committed since reset was moved");

    // Some nibbles committed on every rank, some on rank 0 only, some not at all
    quiet[0] = 1'b1;
    quiesce();
    wait_cycles(Guard);
    for (int n = 0; n < 7; n++)
    for (int r = 0; r < NumRanks; r++) if (n < 5 || r == 0) commit(0, r, n, DLY_RD_DQS, 64);
    wait_cycles(Guard);
    quiet[0] = 1'b0;
    hold_grants = 1'b0;
    wait_cycles(3 * 2048);
    set_fixed_all(0, 0);
    for (int n = 7; n < NumNibbles; n++)
      if (rd_moves_of[0][n] != 0) fail($sformatf("uncommitted nibble %0d moved", n));
    if (rd_moves_of[0][0] == 0) fail("committed nibble 0 never moved");

    // Dirty: a pending move is held and not requested deadline the record is clean
    commit_all(1, DLY_RD_DQS, 64);
    refuse[1] = 1'b1;
    wait_count(1, Guard + 4);
    set_fixed(1, 2, 15);
    wait_expiry(1);
    set_fixed(1, 2, 0);
    wait_cycles(300);
    dirty[1] = 1'b1;
    refuse[1] = 1'b0;
    wait_cycles(2 * 2048);
    if (rd_moves_of[1][2] != 0) fail("subchannel 1 moved while dirty");
    dirty[1] = 1'b0;
    wait_cycles(1000);
    if (rd_moves_of[1][2] != NumRanks) fail("subchannel 1 held move did not land after the record cleared");

    // Fence with a pending move: dropped, and tracking restarts fresh
    commit_all(2, DLY_RD_DQS, 64);
    refuse[2] = 1'b1;
    wait_count(2, Guard + 4);
    set_fixed(2, 4, 15);
    wait_expiry(2);
    set_fixed(2, 4, 0);
    wait_cycles(300);
    fence_edge(2, 1'b1);
    set_fixed_all(2, 15);
    wait_cycles(3000);
    set_fixed_all(2, 0);
    fence_edge(2, 1'b0);
    refuse[2] = 1'b0;
    wait_cycles(2 * 2048 + 500);
    snapshot = 0;
    for (int n = 0; n < NumNibbles; n++) snapshot += rd_moves_of[2][n];
    if (snapshot != 0) fail($sformatf("subchannel 2 made %0d moves from before its fence", snapshot));
    wait_count(2, Guard + 4);
    set_fixed(2, 5, 10);
    wait_expiry(2);
    set_fixed(2, 5, 0);
    wait_cycles(600);
    if (rd_moves_of[2][5] == 0) fail("subchannel 2 did not track again after recovery");

    // Fence in the middle of a batch: after recovery only the started moves
    // reach their other ranks
    cut_batch(3);
    fence_edge(3, 1'b0);
    wait_cycles(2 * 2048 + 500);
    check_cut(3, "a fence in mid-batch");
    ready_mode = 0;

    // H4: fenced and dirty, recovered while still dirty. Counts driven while
    // the record is dirty are dropped, and tracking starts afresh after the cleanup.
    commit_all(4, DLY_RD_DQS, 64);
    dirty[4] = 1'b1;
    fence_edge(4, 1'b1);
    wait_cycles(1000);
    fence_edge(4, 1'b0);
    dirty_counts[4] = 1'b1;
    set_fixed(4, 6, 15);
    wait_cycles(2 * 2048 + 500);
    set_fixed(4, 6, 0);
    dirty_counts[4] = 1'b0;
    if (rd_moves_of[4][6] != 0) fail("subchannel 4 moved before its cleanup window");
    busy_on(4);
    wait_cycles(200);
    dirty[4] = 1'b0;
    wait_cycles(200);
    busy_off(4);
    wait_cycles(2 * 2048 + 500);
    if (rd_moves_of[4][6] != 0) fail("subchannel 4 moved on counts taken while dirty");
    wait_count(4, Guard + 4);
    set_fixed(4, 6, 15);
    wait_expiry(4);
    set_fixed(4, 6, 0);
    wait_cycles(1000);
    if (rd_moves_of[4][6] != NumRanks) fail("subchannel 4 did not track again after its cleanup");
    drain(20_000);
  endtask

  // Moves of 3 on every nibble of s, granted, and the window lost once three
  // writes are in. Returns fenced, with the model's cut moves in place.
  task automatic cut_batch(int s);
    set_gains(s, 64, 0, 0, 3, 2048);
    commit_all(s, DLY_RD_DQS, 64);
    ready_mode = 1;
    refuse[s] = 1'b1;
    wait_count(s, Guard + 4);
    set_fixed_all(s, 15);
    wait_expiry(s);
    set_fixed_all(s, 0);
    wait_cycles(300);
    for (int n = 0; n < NumNibbles; n++)
      if (pend_rd[s][n] != 3) fail($sformatf("bench: subchannel %0d nibble %0d has no move of 3", s, n));
    refuse[s] = 1'b0;
    while (!(win_state[s] == WIN_OPEN && win_writes[s] >= 3)) @(negedge clk);
    fenced[s] = 1'b1;
    wait_cycles(200);
    if (!has_cut(s)) fail($sformatf("bench: the fence of subchannel %0d cut no move", s));
  endtask

  // Every nibble of s moved by the same amount on every rank, 3 or nothing,
  // and some but not all nibbles moved. The last rank of nibble committed is
  // left out.
  task automatic check_cut(int s, string what, int committed = -1);
    int moved = 0;
    for (int n = 0; n < NumNibbles; n++) begin
      int shift = shadow_rd[s][0][n] - 64;
      for (int r = 1; r < NumRanks; r++)
        if (shadow_rd[s][r][n] != shadow_rd[s][0][n] && !(n == committed && r == NumRanks - 1))
          fail($sformatf("%s: subchannel %0d nibble %0d read DQS moved %0d on rank 0 and %0d on rank %0d",
                         what, s, n, shift, shadow_rd[s][r][n] - 64, r));
      if (shift != 0 && shift != 3)
        fail($sformatf("%s: subchannel %0d nibble %0d read DQS moved %0d", what, s, n, shift));
      if (shift != 0) moved++;
    end
    $display("%s: subchannel %0d moved %0d of %0d nibbles on every rank", what, s, moved, NumNibbles);
    if (moved == 0 || moved == NumNibbles)
      fail($sformatf("bench: %s on subchannel %0d cut no batch (%0d nibbles moved)", what, s, moved));
    if (has_cut(s)) fail($sformatf("%s: subchannel %0d still owes the rest of a cut move", what, s));
  endtask

  // A batch cut by a disable or a fence never leaves the ranks of a nibble apart
  // A dirty record set and cleared inside each busy window leaves the interval
  // running, so counts taken between slices add up to an expiry
  task automatic test_dirty_in_window();
    cycle_budget = 200_000;
    set_gains(5, 64, 0, 0, 15, 2048);
    commit_all(5, DLY_RD_DQS, 64);
    wait_count(5, Guard + 4);
    set_fixed(5, 3, 15);
    for (int k = 0; k < 6; k++) begin
      wait_cycles(700);
      busy_on(5);
      dirty[5] = 1'b1;
      wait_cycles(200);
      dirty[5] = 1'b0;
      busy_off(5);
    end
    set_fixed(5, 3, 0);
    wait_cycles(3 * 2048);
    drain(20_000);
    if (rd_moves_of[5][3] == 0)
      fail("subchannel 5 nibble 3 never moved on counts taken between busy windows");
  endtask

  task automatic test_batch_cut();
    int count;
    cycle_budget = 300_000;

    // Disabled between ranks: the batch finishes its started moves and closes
    set_gains(0, 64, 0, 0, 3, 2048);
    commit_all(0, DLY_RD_DQS, 64);
    ready_mode = 1;
    refuse[0] = 1'b1;
    wait_count(0, Guard + 4);
    set_fixed_all(0, 15);
    wait_expiry(0);
    set_fixed_all(0, 0);
    wait_cycles(300);
    refuse[0] = 1'b0;
    while (!(win_state[0] == WIN_OPEN && win_writes[0] >= 3)) @(negedge clk);
    page_cfg[0].track_enable = 1'b0;
    wait_cycles(2000);
    if (win_state[0] != WIN_IDLE || upd_want[0])
      fail("subchannel 0 window or request still up after the disabled batch");
    check_cut(0, "a disable in mid-batch");
    page_cfg[0].track_enable = 1'b1;

    // Fenced, then recovered with tracking disabled: the rest still lands,
    // alone in its window
    cut_batch(1);
    page_cfg[1].track_enable = 1'b0;
    fence_edge(1, 1'b0);
    wait_cycles(2000);
    check_cut(1, "recovery with tracking disabled");
    page_cfg[1].track_enable = 1'b1;

    // Recovered with new moves due on the nibbles that were not started: the
    // rest goes first and alone, the new moves in the next window
    cut_batch(2);
    refuse[2] = 1'b1;
    fence_edge(2, 1'b0);
    wait_count(2, Guard + 4);
    set_fixed_all(2, -15);
    wait_expiry(2);
    set_fixed_all(2, 0);
    wait_cycles(300);
    count = 0;
    for (int n = 0; n < NumNibbles; n++) if (pend_rd[2][n] == -3) count++;
    if (count == 0) fail("bench: subchannel 2 has no new move behind the rest");
    refuse[2] = 1'b0;
    wait_cycles(3000);
    for (int n = 0; n < NumNibbles; n++) begin
      int shift = shadow_rd[2][0][n] - 64;
      for (int r = 1; r < NumRanks; r++)
        if (shadow_rd[2][r][n] != shadow_rd[2][0][n])
          fail($sformatf("subchannel 2 nibble %0d read DQS moved %0d on rank 0 and %0d on rank %0d",
                         n, shift, shadow_rd[2][r][n] - 64, r));
      if (shift != 3 && shift != -3)
        fail($sformatf("subchannel 2 nibble %0d read DQS moved %0d, expected the rest or the new move",
                       n, shift));
    end

    // A read DQS commit of rank 1 before the window drops that rank's rest
    cut_batch(3);
    refuse[3] = 1'b1;
    fence_edge(3, 1'b0);
    quiet[3] = 1'b1;
    quiesce();
    commit(3, NumRanks - 1, 0, DLY_RD_DQS, 70);
    quiet[3] = 1'b0;
    hold_grants = 1'b0;
    refuse[3] = 1'b0;
    wait_cycles(2000);
    if (shadow_rd[3][NumRanks-1][0] != 70 || shadow_rd[3][0][0] != 67)
      fail($sformatf("subchannel 3 nibble 0 read DQS at %0d on rank 0 and %0d on rank %0d, expected the move of 3 and the commit of 70",
                     shadow_rd[3][0][0], shadow_rd[3][NumRanks-1][0], NumRanks - 1));
    check_cut(3, "a commit before the rest", 0);
    ready_mode = 0;
    drain(20_000);
  endtask

  task automatic enable_edge(int s, bit value);
    quiet[s] = 1'b1;
    wait_cycles(Guard);
    page_cfg[s].track_enable = value;
    wait_cycles(Guard);
    quiet[s] = 1'b0;
  endtask

  // Disables and fences at random points of random batches on four
  // subchannels. Every write is checked against the model, and in the end
  // every nibble has moved by the same amount on every rank.
  task automatic test_cut_random();
    int cuts = 0;
    longint deadline;
    cycle_budget = 600_000;
    ready_mode = 2;
    for (int s = 4; s < NumSubch; s++) begin
      set_gains(s, 64, 4, 0, pick(1, 4), pick(512, 1024));
      commit_all(s, DLY_RD_DQS, 64);
    end
    for (int round = 0; round < 40; round++) begin
      int s = pick(4, NumSubch - 1);
      int writes = pick(1, NumNibbles * NumRanks - 1);
      bit fence = pick(0, 1) == 1;
      for (int n = 0; n < NumNibbles; n++) set_fixed(s, n, pick(-15, 15));
      deadline = cycle + 5000;
      while (!(win_state[s] == WIN_OPEN && win_writes[s] >= writes) && cycle < deadline)
        @(negedge clk);
      for (int n = 0; n < NumNibbles; n++) set_fixed(s, n, 0);
      if (cycle >= deadline) continue;
      cuts++;
      if (fence) begin
        fenced[s] = 1'b1;
        wait_cycles(pick(50, 400));
        if (pick(0, 2) == 0) begin
          // recovered with tracking disabled for a while
          page_cfg[s].track_enable = 1'b0;
          fence_edge(s, 1'b0);
          wait_cycles(pick(50, 400));
          enable_edge(s, 1'b1);
        end else begin
          fence_edge(s, 1'b0);
        end
      end else begin
        page_cfg[s].track_enable = 1'b0;
        wait_cycles(pick(50, 400));
        enable_edge(s, 1'b1);
      end
    end
    $display("cut random: %0d batches cut", cuts);
    if (cuts < 20) fail($sformatf("bench: only %0d batches were cut", cuts));
    drain(30_000);
    for (int s = 4; s < NumSubch; s++)
    for (int n = 0; n < NumNibbles; n++)
    for (int r = 1; r < NumRanks; r++)
      if (shadow_rd[s][r][n] != shadow_rd[s][0][n])
        fail($sformatf("subchannel %0d nibble %0d read DQS at %0d on rank 0 and %0d on rank %0d", s,
                       n, shadow_rd[s][0][n], shadow_rd[s][r][n], r));
  endtask

  function automatic int drift_of(int s, int r, int n);
    int value = (n % 7) - 3;
    return (r % 2 == 1) ? -value : value;
  endfunction

  task automatic drift_round(int s, int r, int scale, int extra);
    int count[NumNibbles];
    for (int n = 0; n < NumNibbles; n++)
      count[n] = 3000 + 50 * n + 400 * r + scale * drift_of(s, r, n) + extra;
    send_count(s, r, 1'b0, count);
    end_job(s);
  endtask

  // R3: a fixed write drift converges and stays, and commits absorb it
  task automatic test_write_drift();
    int count[NumNibbles];
    int scale[3] = '{1, 1, 2};
    int expected;
    cycle_budget = 200_000;
    for (int s = 0; s < 3; s++) begin
      set_gains(s, 16, 0, 0, (s == 1) ? 2 : 1, 4096);
      commit_all(s, DLY_WR_DQS, 64);
    end
    page_cfg[2].wr_drift_gain = 16'd128;
    for (int s = 0; s < 3; s++)
    for (int r = 0; r < NumRanks; r++) begin
      for (int n = 0; n < NumNibbles; n++) count[n] = 3000 + 50 * n + 400 * r;
      send_count(s, r, 1'b1, count);
    end

    for (int update = 1; update <= 6; update++) begin
      for (int s = 0; s < 3; s++)
      for (int r = 0; r < NumRanks; r++) drift_round(s, r, scale[s], 0);
      wait_cycles(400);
      for (int s = 0; s < 3; s++)
      for (int r = 0; r < NumRanks; r++)
      for (int n = 0; n < NumNibbles; n++) begin
        int d = drift_of(s, r, n);
        int step = (s == 1) ? 2 : 1;
        int reach = update * step;
        int magnitude = d < 0 ? -d : d;
        expected = (reach >= magnitude) ? d : (d < 0 ? -reach : reach);
        if (shadow_wr[s][r][n] - 64 != expected)
          fail($sformatf("update %0d subchannel %0d rank %0d nibble %0d: write DQS moved %0d, expected %0d",
                         update, s, r, n, shadow_wr[s][r][n] - 64, expected));
      end
    end

    // Retrain absorbs the drift: commits, fresh baselines, then drift jobs move nothing
    for (int r = 0; r < NumRanks; r++) begin
      quiesce();
      for (int n = 0; n < NumNibbles; n++)
        commit(0, r, n, (r == 0) ? DLY_WR_DQS : DLY_WR_DQ, shadow_wr[0][r][n]);
      hold_grants = 1'b0;
      for (int n = 0; n < NumNibbles; n++)
        count[n] = 3000 + 50 * n + 400 * r + drift_of(0, r, n);
      send_count(0, r, 1'b1, count);
    end

    // A commit drops a pending write move
    refuse[2] = 1'b1;
    drift_round(2, 0, scale[2], 8);
    wait_cycles(100);
    quiesce();
    for (int n = 0; n < NumNibbles; n++) commit(2, 0, n, DLY_WR_DQ, shadow_wr[2][0][n]);
    hold_grants = 1'b0;
    for (int n = 0; n < NumNibbles; n++)
      count[n] = 3000 + 50 * n + 2 * drift_of(2, 0, n) + 8;
    send_count(2, 0, 1'b1, count);
    refuse[2] = 1'b0;

    for (int s = 0; s < 3; s++)
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) wr_moves_of[s][r][n] = 0;
    for (int round = 0; round < 3; round++) begin
      for (int r = 0; r < NumRanks; r++) drift_round(0, r, 1, 0);
      drift_round(2, 0, scale[2], 8);
      wait_cycles(400);
    end
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) begin
      if (wr_moves_of[0][r][n] != 0)
        fail($sformatf("subchannel 0 rank %0d nibble %0d moved after a write retrain", r, n));
    end
    for (int n = 0; n < NumNibbles; n++)
      if (wr_moves_of[2][0][n] != 0)
        fail($sformatf("subchannel 2 nibble %0d moved after its pending move was dropped", n));

    // A write commit with no baseline after it zeroes the applied corrections,
    // so the next drift job moves by the whole drift again
    for (int n = 0; n < NumNibbles; n++) wr_moves_of[1][0][n] = 0;
    quiesce();
    for (int n = 0; n < NumNibbles; n++) commit(1, 0, n, DLY_WR_DQ, shadow_wr[1][0][n]);
    hold_grants = 1'b0;
    drift_round(1, 0, scale[1], 0);
    wait_cycles(400);
    for (int n = 0; n < NumNibbles; n++)
      if (drift_of(1, 0, n) != 0 && wr_moves_of[1][0][n] == 0)
        fail($sformatf("subchannel 1 nibble %0d did not move again after a write commit", n));
    drain(10_000);
  endtask

  // Full batches on every subchannel granted in one cycle, then in a mixed order
  task automatic test_batch();
    int count[NumNibbles];
    int order[NumSubch];
    longint granted;
    longint last = 0;
    int batch_writes = 2 * NumNibbles * NumRanks;
    int first_bound = 2 * batch_writes + NumRanks + 5;
    int all_bound = NumSubch * (4 * NumNibbles * NumRanks + NumRanks + 5) + 1;
    cycle_budget = 200_000;
    for (int s = 0; s < NumSubch; s++) begin
      set_gains(s, 64, 0, 0, 3, 4096);
      commit_all(s, DLY_RD_DQS, 64);
      commit_all(s, DLY_WR_DQS, 64);
      for (int r = 0; r < NumRanks; r++) begin
        for (int n = 0; n < NumNibbles; n++) count[n] = 2000 + 30 * n;
        send_count(s, r, 1'b1, count);
      end
    end

    for (int round = 0; round < 2; round++) begin
      manual_grant = 1'b1;
      for (int s = 0; s < NumSubch; s++) quiet[s] = 1'b1;
      wait_cycles(2 * Guard + 1);
      for (int s = 0; s < NumSubch; s++) begin
        quiet[s] = 1'b0;
        set_fixed_all(s, (round == 0) ? 15 : -15);
      end
      wait_expiry(0);
      for (int s = 0; s < NumSubch; s++) set_fixed_all(s, 0);
      for (int s = 0; s < NumSubch; s++)
      for (int r = 0; r < NumRanks; r++) begin
        for (int n = 0; n < NumNibbles; n++) count[n] = 2000 + 30 * n + (round == 0 ? 5 : 0);
        send_count(s, r, 1'b0, count);
      end
      hold_grants = 1'b1;
      wait_cycles(150);
      for (int s = 0; s < NumSubch; s++) begin
        if (!pending_any(s)) fail($sformatf("bench: subchannel %0d has no batch", s));
        last_land[s] = -1;
      end
      ready_mode = 1;
      hold_grants = 1'b0;
      granted = cycle + 1;
      if (round == 0) begin
        grant_mask = '1;
        grant_request++;
        wait_cycles(2);
      end else begin
        for (int s = 0; s < NumSubch; s++) order[s] = (s * 5 + 3) % NumSubch;
        for (int k = 0; k < NumSubch; k++) begin
          grant_mask = '0;
          grant_mask[order[k]] = 1'b1;
          grant_request++;
          @(negedge clk);
        end
        grant_mask = '0;
      end
      wait_cycles(all_bound + 200);
      for (int s = 0; s < NumSubch; s++) begin
        if (win_state[s] != WIN_IDLE) fail($sformatf("subchannel %0d window still open", s));
        if (last_land[s] > last) last = last_land[s];
      end
      if (round == 0) begin
        $display("batch round 0: first batch %0d cycles (bound %0d), last %0d cycles (bound %0d)",
                 last_land[0] - granted + 1, first_bound, last - granted + 1, all_bound);
        if (last_land[0] - granted + 1 > first_bound)
          fail($sformatf("first batch took %0d cycles, bound %0d", last_land[0] - granted + 1,
                         first_bound));
        if (last - granted + 1 > all_bound)
          fail($sformatf("last batch ended after %0d cycles, bound %0d", last - granted + 1, all_bound));
        for (int s = 1; s < NumSubch; s++)
          if (last_land[s] <= last_land[s-1])
            fail($sformatf("subchannel %0d batch ended before subchannel %0d on a tied grant", s,
                           s - 1));
      end else begin
        for (int k = 1; k < NumSubch; k++)
          if (last_land[order[k]] <= last_land[order[k-1]])
            fail($sformatf("subchannel %0d granted after %0d finished first", order[k],
                           order[k-1]));
      end
      manual_grant = 1'b0;
      ready_mode = 0;
      wait_cycles(500);
    end
    drain(20_000);
  endtask

  function automatic void expect_shift(int s, dly_field_e field, int shift);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) begin
      int code = (field == DLY_RD_DQS) ? shadow_rd[s][r][n] : shadow_wr[s][r][n];
      if (code - 64 != shift)
        fail($sformatf("subchannel %0d rank %0d nibble %0d field %0d moved %0d, expected %0d", s,
                       r, n, int'(field), code - 64, shift));
    end
  endfunction

  // Step limit lowered while moves wait: every write is limited by the step
  // in force when it is issued, and write drift applies only what was issued
  task automatic test_step_lower();
    int count[NumNibbles];
    int lowered[4] = '{2, 1, 6, 1};
    cycle_budget = 200_000;
    ready_mode = 2;
    for (int s = 0; s < 4; s++) begin
      set_gains(s, 64, 0, 0, 6, 2048);
      commit_all(s, DLY_RD_DQS, 64);
      commit_all(s, DLY_WR_DQS, 64);
      for (int r = 0; r < NumRanks; r++) begin
        for (int n = 0; n < NumNibbles; n++) count[n] = 2000 + 30 * n;
        send_count(s, r, 1'b1, count);
      end
    end

    // Read DQS moves of 6 and write DQS moves of 5 wait behind refused windows
    for (int s = 0; s < 4; s++) refuse[s] = 1'b1;
    for (int s = 0; s < 4; s++) begin
      wait_count(s, Guard + 4);
      set_fixed_all(s, (s % 2 == 0) ? 15 : -15);
    end
    for (int s = 0; s < 4; s++) begin
      wait_expiry(s);
      set_fixed_all(s, 0);
    end
    for (int s = 0; s < 4; s++)
    for (int r = 0; r < NumRanks; r++) begin
      for (int n = 0; n < NumNibbles; n++) count[n] = 2005 + 30 * n;
      send_count(s, r, 1'b0, count);
    end
    wait_cycles(100);
    for (int s = 0; s < 4; s++)
      for (int n = 0; n < NumNibbles; n++)
        if (pend_rd[s][n] != ((s % 2 == 0) ? 6 : -6) || pend_wr[s][0][n] != 5)
          fail($sformatf("bench: subchannel %0d nibble %0d has no full move waiting", s, n));

    // Lowered before the windows return, or in the middle of a batch
    for (int s = 0; s < 3; s++) page_cfg[s].track_step = 4'(lowered[s]);
    for (int s = 0; s < 3; s++) refuse[s] = 1'b0;
    wait_cycles(3000);
    refuse[3] = 1'b0;
    while (!(win_state[3] == WIN_OPEN && win_writes[3] >= 3)) @(negedge clk);
    page_cfg[3].track_step = 4'(lowered[3]);
    wait_cycles(3000);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++)
      if (shadow_rd[3][r][n] != shadow_rd[3][0][n])
        fail($sformatf("subchannel 3 nibble %0d read DQS of rank %0d moved %0d, rank 0 moved %0d",
                       n, r, shadow_rd[3][r][n] - 64, shadow_rd[3][0][n] - 64));
    if (shadow_rd[3][0][0] - 64 != -6)
      fail($sformatf("subchannel 3 nibble 0 read DQS moved %0d, issued at a step of 6",
                     shadow_rd[3][0][0] - 64));
    expect_shift(0, DLY_RD_DQS, 2);
    expect_shift(0, DLY_WR_DQS, 2);
    expect_shift(1, DLY_RD_DQS, -1);
    expect_shift(1, DLY_WR_DQS, 1);
    expect_shift(2, DLY_RD_DQS, 6);
    expect_shift(2, DLY_WR_DQS, 5);
    for (int n = 0; n < NumNibbles; n++)
      if (shadow_wr[3][NumRanks-1][n] - 64 != 1)
        fail($sformatf("subchannel 3 nibble %0d last rank write DQS moved %0d after its step fell to 1",
                       n, shadow_wr[3][NumRanks-1][n] - 64));

    // A read DQS move of +3 keeps its step when the limit falls to 1 between
    // its rank 0 and rank 1 writes
    set_gains(4, 64, 0, 0, 3, 2048);
    commit_all(4, DLY_RD_DQS, 64);
    refuse[4] = 1'b1;
    wait_count(4, Guard + 4);
    set_fixed(4, 4, 15);
    wait_expiry(4);
    set_fixed(4, 4, 0);
    wait_cycles(20);
    if (pend_rd[4][4] != 3) fail("bench: subchannel 4 nibble 4 has no move of 3 waiting");
    refuse[4] = 1'b0;
    while (!(dly_valid && dly_ready && dly_req.write.subch == 4 && dly_req.write.rank == 0 &&
             dly_req.write.nibble == 4 && dly_req.write.field == DLY_RD_DQS))
      @(negedge clk);
    page_cfg[4].track_step = 4'd1;
    wait_cycles(1000);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++)
      if (shadow_rd[4][r][n] - 64 != ((n == 4) ? 3 : 0))
        fail($sformatf("subchannel 4 rank %0d nibble %0d read DQS moved %0d, expected %0d", r, n,
                       shadow_rd[4][r][n] - 64, (n == 4) ? 3 : 0));

    // The same drift again: subchannel 0 still owes 3 steps, two at a time
    for (int round = 1; round <= 2; round++) begin
      for (int r = 0; r < NumRanks; r++) begin
        for (int n = 0; n < NumNibbles; n++) count[n] = 2005 + 30 * n;
        send_count(0, r, 1'b0, count);
      end
      end_job(0);
      wait_cycles(3000);
      expect_shift(0, DLY_WR_DQS, (round == 1) ? 4 : 5);
    end
    drain(20_000);
  endtask

  function automatic void expect_wr(int r, int n, int shift, int moves, string when);
    if (shadow_wr[0][r][n] - 64 != shift || wr_moves_of[0][r][n] != moves)
      fail($sformatf("%s: rank %0d nibble %0d write DQS at %0d after %0d moves, expected %0d after %0d",
                     when, r, n, shadow_wr[0][r][n] - 64, wr_moves_of[0][r][n], shift, moves));
  endfunction

  function automatic void clear_wr_moves();
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) wr_moves_of[0][r][n] = 0;
  endfunction

  // A landed write DQS move is owed to its word until the next read. A write
  // commit and a baseline drop it, a disable or a fence keeps it.
  task automatic test_drift_landed();
    int base[NumRanks][NumNibbles];
    int count[NumNibbles];
    int other[NumNibbles];
    longint deadline;
    cycle_budget = 200_000;
    set_gains(0, 16, 0, 0, 1, 4096);
    commit_all(0, DLY_WR_DQS, 64);
    for (int r = 0; r < NumRanks; r++) begin
      for (int n = 0; n < NumNibbles; n++) base[r][n] = 3000 + 50 * n + 400 * r;
      send_count(0, r, 1'b1, base[r]);
    end

    // +1 lands on rank 0 nibble 2, then a write retrain at the moved code
    count = base[0];
    count[2] += 1;
    send_count(0, 0, 1'b0, count);
    end_job(0);
    wait_cycles(400);
    expect_wr(0, 2, 1, 1, "drift of one step");
    quiesce();
    for (int n = 0; n < NumNibbles; n++) commit(0, 0, n, DLY_WR_DQS, shadow_wr[0][0][n]);
    hold_grants = 1'b0;
    send_count(0, 0, 1'b1, count);
    clear_wr_moves();
    send_count(0, 0, 1'b0, count);
    end_job(0);
    wait_cycles(400);
    for (int n = 0; n < NumNibbles; n++)
      expect_wr(0, n, (n == 2) ? 1 : 0, 0, "count at the new baseline");

    // Tracking disabled in the cycle after the move transfers
    count[2] += 1;
    clear_wr_moves();
    send_count(0, 0, 1'b0, count);
    deadline = cycle + 2000;
    while (!(dly_valid && dly_ready && dly_req.write.subch == 0 &&
             dly_req.write.field == DLY_WR_DQS) && cycle < deadline)
      @(negedge clk);
    @(negedge clk);
    page_cfg[0].track_enable = 1'b0;
    wait_cycles(40);
    expect_wr(0, 2, 2, 1, "move landed while tracking was disabled");
    page_cfg[0].track_enable = 1'b1;
    wait_cycles(Guard);
    clear_wr_moves();
    send_count(0, 0, 1'b0, count);
    end_job(0);
    wait_cycles(400);
    expect_wr(0, 2, 2, 0, "same count after the disable");

    // Fence after rank 0 landed and before rank 1 is written
    count[2] += 1;
    other = base[1];
    other[2] += 1;
    clear_wr_moves();
    refuse[0] = 1'b1;
    send_count(0, 0, 1'b0, count);
    send_count(0, 1, 1'b0, other);
    wait_cycles(20);
    refuse[0] = 1'b0;
    deadline = cycle + 2000;
    while (!(dly_valid && dly_ready && dly_req.write.subch == 0 && dly_req.write.rank == 0 &&
             dly_req.write.field == DLY_WR_DQS) && cycle < deadline)
      @(negedge clk);
    ready_mode = 4;
    wait_cycles(10);
    expect_wr(0, 2, 3, 1, "rank 0 before the fence");
    expect_wr(1, 2, 0, 0, "rank 1 before the fence");
    fence_edge(0, 1'b1);
    ready_mode = 0;
    fence_edge(0, 1'b0);
    clear_wr_moves();
    send_count(0, 0, 1'b0, count);
    send_count(0, 1, 1'b0, other);
    end_job(0);
    wait_cycles(400);
    expect_wr(0, 2, 3, 0, "rank 0 after the fence");
    expect_wr(1, 2, 1, 1, "rank 1 after the fence");
    wait_expiry(0);
    drain(10_000);
  endtask

  // Write DQS committed on subchannel 0 only, with drift counts on 0 and 1:
  // only subchannel 0 moves, and a later commit on 1 leaves 0's correction
  task automatic test_drift_one_subch();
    int count[NumNibbles];
    cycle_budget = 200_000;
    for (int s = 0; s < 2; s++) set_gains(s, 16, 0, 0, 1, 4096);
    commit_all(0, DLY_WR_DQS, 64);
    for (int s = 0; s < 2; s++)
    for (int r = 0; r < NumRanks; r++) begin
      for (int n = 0; n < NumNibbles; n++) count[n] = 3000 + 50 * n + 400 * r;
      send_count(s, r, 1'b1, count);
    end

    for (int r = 0; r < NumRanks; r++) begin
      drift_round(0, r, 1, 0);
      drift_round(1, r, 1, 0);
    end
    wait_cycles(400);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) begin
      if (drift_of(0, r, n) != 0 && wr_moves_of[0][r][n] == 0)
        fail($sformatf("subchannel 0 rank %0d nibble %0d did not move on its drift", r, n));
      if (wr_moves_of[1][r][n] != 0)
        fail($sformatf("uncommitted subchannel 1 rank %0d nibble %0d moved", r, n));
    end

    // Commit on subchannel 1, then the same counts again on 0
    commit_all(1, DLY_WR_DQS, 64);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) wr_moves_of[0][r][n] = 0;
    for (int r = 0; r < NumRanks; r++) drift_round(0, r, 1, 0);
    wait_cycles(400);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) begin
      int d = drift_of(0, r, n);
      int magnitude = d < 0 ? -d : d;
      if (magnitude <= 1 && wr_moves_of[0][r][n] != 0)
        fail($sformatf("subchannel 0 rank %0d nibble %0d moved again after a commit on 1", r, n));
    end
    wait_expiry(0);
    drain(10_000);
  endtask

  // Read DQ and read DQS commits keep the applied write drift correction
  task automatic test_drift_read_commit();
    int count[NumNibbles];
    cycle_budget = 200_000;
    set_gains(0, 16, 0, 0, 3, 4096);
    commit_all(0, DLY_WR_DQS, 64);
    for (int r = 0; r < NumRanks; r++) begin
      for (int n = 0; n < NumNibbles; n++) count[n] = 3000 + 50 * n + 400 * r;
      send_count(0, r, 1'b1, count);
    end
    for (int r = 0; r < NumRanks; r++) drift_round(0, r, 1, 0);
    wait_cycles(400);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++)
      if (shadow_wr[0][r][n] - 64 != drift_of(0, r, n))
        fail($sformatf("rank %0d nibble %0d write DQS moved %0d, expected %0d", r, n,
                       shadow_wr[0][r][n] - 64, drift_of(0, r, n)));

    commit_all(0, DLY_RD_DQ, 64);
    commit_all(0, DLY_RD_DQS, 64);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++) wr_moves_of[0][r][n] = 0;
    for (int r = 0; r < NumRanks; r++) drift_round(0, r, 1, 0);
    wait_cycles(400);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++)
      if (wr_moves_of[0][r][n] != 0)
        fail($sformatf("rank %0d nibble %0d write DQS moved again after read commits", r, n));
    wait_expiry(0);
    drain(10_000);
  endtask

  // Exactly half a step at the first interval after an expiry rounds away
  // from zero, so the interval must start from an empty accumulator
  task automatic test_integ_half_step();
    int net = 8;
    int span = 1024;
    cycle_budget = 100_000;
    set_gains(0, 16, 0, 0, 15, 4096);
    commit_all(0, DLY_RD_DQS, 64);
    refuse[0] = 1'b1;
    wait_expiry(0);
    wait_count(0, Guard + 4);
    set_fixed(0, 3, net);
    wait_cycles(span);
    set_fixed(0, 3, 0);
    wait_cycles(4);
    if (acc[0][3] != longint'(net * span))
      fail($sformatf("bench: nibble 3 counted %0d, not %0d", acc[0][3], net * span));
    wait_expiry(0);
    if (pend_rd[0][3] != 1) fail($sformatf("model: nibble 3 move %0d, expected 1", pend_rd[0][3]));
    refuse[0] = 1'b0;
    drain(10_000);
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++)
      if (shadow_rd[0][r][n] - 64 != ((n == 3) ? 1 : 0))
        fail($sformatf("rank %0d nibble %0d read DQS moved %0d", r, n, shadow_rd[0][r][n] - 64));
    if (rd_moves_of[0][3] != NumRanks)
      fail($sformatf("nibble 3 took %0d read DQS writes, expected %0d", rd_moves_of[0][3], NumRanks));
  endtask

  task automatic enable_all(bit value);
    for (int s = 0; s < NumSubch; s++) quiet[s] = 1'b1;
    wait_cycles(Guard);
    for (int s = 0; s < NumSubch; s++) page_cfg[s].track_enable = value;
    wait_cycles(Guard);
    for (int s = 0; s < NumSubch; s++) quiet[s] = 1'b0;
  endtask

  // Opens a window of s at the next edge, with manual grants
  task automatic grant_now(int s);
    if (!upd_want[s]) begin
      fail($sformatf("subchannel %0d has no update request to grant", s));
      return;
    end
    grant_mask = '0;
    grant_mask[s] = 1'b1;
    grant_request++;
    while (win_state[s] != WIN_OPEN) @(negedge clk);
  endtask

  task automatic wait_closed(int s);
    while (win_state[s] != WIN_IDLE) @(negedge clk);
  endtask

  // Waits until the model owes no read DQS move of s on the masked nibbles
  task automatic wait_landed(int s, bit [NumNibbles-1:0] nibbles, int max_cycles);
    longint deadline = cycle + max_cycles;
    bit owed;
    do begin
      @(negedge clk);
      owed = 1'b0;
      for (int n = 0; n < NumNibbles; n++) if (nibbles[n] && pend_rd[s][n] != 0) owed = 1'b1;
    end while (owed && cycle < deadline);
  endtask

  // The read DQS writes of s after a cycle are the masked nibbles on every
  // rank, rank by rank, all in one window
  function automatic void check_one_window(int s, longint since, bit [NumNibbles-1:0] nibbles,
                                           string what);
    int expected_rank[$];
    int expected_nibble[$];
    int window = -1;
    int k = 0;
    for (int r = 0; r < NumRanks; r++)
    for (int n = 0; n < NumNibbles; n++)
      if (nibbles[n]) begin
        expected_rank.push_back(r);
        expected_nibble.push_back(n);
      end
    foreach (write_log[i]) begin
      write_record_t w = write_log[i];
      if (w.subch != s || w.field != DLY_RD_DQS || w.cycle <= since) continue;
      if (k >= expected_rank.size()) begin
        fail($sformatf("%s: subchannel %0d extra read DQS write of rank %0d nibble %0d in window %0d",
                       what, s, w.rank, w.nibble, w.window));
        return;
      end
      if (w.rank != expected_rank[k] || w.nibble != expected_nibble[k]) begin
        fail($sformatf("%s: subchannel %0d read DQS write %0d went to rank %0d nibble %0d, expected rank %0d nibble %0d",
                       what, s, k, w.rank, w.nibble, expected_rank[k], expected_nibble[k]));
        return;
      end
      if (window >= 0 && w.window != window) begin
        fail($sformatf("%s: subchannel %0d rank %0d nibble %0d written in window %0d, the first write of the expiry in window %0d",
                       what, s, w.rank, w.nibble, w.window, window));
        return;
      end
      window = w.window;
      k++;
    end
    if (k != expected_rank.size())
      fail($sformatf("%s: subchannel %0d made %0d of its %0d read DQS writes", what, s, k,
                     expected_rank.size()));
  endfunction

  // A read DQS move that becomes pending while its subchannel's batch is on
  // rank 1 is not written in that window. The next window writes it on rank 0
  // and then rank 1 with the same value.
  task automatic test_batch_late_move();
    int count[NumNibbles];
    int late[2] = '{1, NumNibbles - 2};
    int offsets[3] = '{50, 54, 58};
    int len = 1024;
    bit [NumNibbles-1:0] pair = '0;
    cycle_budget = 300_000;
    keep_writes = 1'b1;

    // Subchannel 0: a window of write DQS moves, slowed by the port, is on
    // rank 1 when the results of an expiry arrive
    set_gains(0, 64, 0, 0, 3, len);
    commit_all(0, DLY_RD_DQS, 64);
    commit_all(0, DLY_WR_DQS, 64);
    for (int r = 0; r < NumRanks; r++) begin
      for (int n = 0; n < NumNibbles; n++) count[n] = 2000 + 30 * n;
      send_count(0, r, 1'b1, count);
    end
    manual_grant = 1'b1;
    for (int trial = 0; trial < 3; trial++) begin
      int window;
      int moves[2];
      longint expiry;
      longint rank_one = -1;
      longint last_write = -1;
      wait_count(0, Guard + 4);
      foreach (late[k]) set_fixed(0, late[k], 15);
      wait_count(0, len / 2);
      foreach (late[k]) set_fixed(0, late[k], 0);
      for (int r = 0; r < NumRanks; r++) begin
        for (int n = 0; n < NumNibbles; n++) count[n] = 2000 + 30 * n + 2 * (trial + 1);
        send_count(0, r, 1'b0, count);
      end
      ready_mode = 5;
      wait_count(0, len - offsets[trial]);
      grant_now(0);
      window = win_seq[0];
      wait_expiry(0);
      expiry = last_expiry[0];
      foreach (late[k]) moves[k] = pend_rd[0][late[k]];
      wait_closed(0);
      ready_mode = 0;

      foreach (write_log[i]) begin
        write_record_t w = write_log[i];
        if (w.subch != 0 || w.window != window) continue;
        if (w.rank == 1 && rank_one < 0) rank_one = w.cycle;
        last_write = w.cycle;
        if (w.field == DLY_RD_DQS)
          fail($sformatf("trial %0d: rank %0d nibble %0d read DQS written in the window open at the expiry",
                         trial, w.rank, w.nibble));
      end
      $display("trial %0d: expiry in cycle %0d, window from %0d, rank 1 from %0d, last write %0d",
               trial, expiry, win_opened[0], rank_one, last_write);
      if (rank_one < 0 || rank_one > expiry + 1 || last_write < expiry + NumNibbles + 10)
        fail($sformatf("bench: trial %0d window was not on rank 1 across the stream of the expiry",
                       trial));
      foreach (late[k])
        if (moves[k] == 0 || pend_rd[0][late[k]] != moves[k] || pend_rd_rank[0][late[k]] != '1)
          fail($sformatf("trial %0d: nibble %0d move %0d not owed on every rank after the window",
                         trial, late[k], moves[k]));

      // The next window writes the moves rank 0 first
      grant_now(0);
      window = win_seq[0];
      wait_closed(0);
      foreach (late[k]) begin
        int seen = 0;
        foreach (write_log[i]) begin
          write_record_t w = write_log[i];
          if (w.subch != 0 || w.window != window || w.field != DLY_RD_DQS || w.nibble != late[k])
            continue;
          if (w.rank != seen || w.move != moves[k])
            fail($sformatf("trial %0d: nibble %0d write %0d of the next window is %0d on rank %0d, expected %0d on rank %0d",
                           trial, late[k], seen, w.move, w.rank, moves[k], seen));
          seen++;
        end
        if (seen != NumRanks)
          fail($sformatf("trial %0d: nibble %0d got %0d read DQS writes in the next window, expected %0d",
                         trial, late[k], seen, NumRanks));
        for (int r = 1; r < NumRanks; r++)
          if (shadow_rd[0][r][late[k]] != shadow_rd[0][0][late[k]])
            fail($sformatf("trial %0d: nibble %0d read DQS at %0d on rank 0 and %0d on rank %0d", trial,
                           late[k], shadow_rd[0][0][late[k]], shadow_rd[0][r][late[k]], r));
      end
    end
    manual_grant = 1'b0;

    // Subchannel 2: nibbles 0 and 8 move at every expiry and the window is
    // granted one to six cycles after the request rises
    set_gains(2, 64, 0, 0, 1, 512);
    commit_all(2, DLY_RD_DQS, 64);
    pair[0] = 1'b1;
    pair[NumNibbles-2] = 1'b1;
    grant_anytime = 1'b1;
    wait_count(2, Guard + 4);
    for (int n = 0; n < NumNibbles; n++) if (pair[n]) set_fixed(2, n, 15);
    for (int e = 0; e < 12; e++) begin
      longint expiry;
      grant_latency_min = e % 6;
      grant_latency_max = e % 6;
      wait_expiry(2);
      expiry = last_expiry[2];
      wait_landed(2, pair, 2000);
      check_one_window(2, expiry, pair, $sformatf("expiry %0d, grant %0d cycles after the request", e,
                                                  e % 6 + 1));
    end
    set_fixed_all(2, 0);
    grant_anytime = 1'b0;
    grant_latency_min = 10;
    grant_latency_max = 40;
    drain(20_000);
  endtask

  // A new request of a subchannel may rise only once the last nibble of its
  // expiry has left the PI datapath, so every move of the expiry shares one
  // window, and a request that is up stays up while a new expiry streams
  task automatic test_request_after_stream();
    int len = 1024;
    // The deferral lasts at most NumSubch*(NumNibbles + 1) + 5 cycles after
    // the expiry (Tracking), so the request may rise in the cycle after that
    int bound = NumSubch * (NumNibbles + 1) + 6;
    bit [NumNibbles-1:0] ends = '0;
    bit [NumNibbles-1:0] low_half = '0;
    string list = "";
    longint expiry;
    longint rise[NumSubch];
    longint delays[$];
    longint worst = 0;
    longint first;
    bit fell = 1'b0;
    cycle_budget = 300_000;
    keep_writes = 1'b1;

    // Every subchannel expires in one cycle with moves on its first and last
    // nibble
    ends[0] = 1'b1;
    ends[NumNibbles-1] = 1'b1;
    for (int s = 0; s < NumSubch; s++) begin
      set_gains(s, 64, 0, 0, 1, len);
      commit_all(s, DLY_RD_DQS, 64);
    end
    enable_all(1'b0);
    enable_all(1'b1);
    wait_count(0, Guard + 4);
    for (int s = 0; s < NumSubch; s++)
      for (int n = 0; n < NumNibbles; n++) if (ends[n]) set_fixed(s, n, 15);
    wait_count(0, len / 2);
    for (int s = 0; s < NumSubch; s++) set_fixed_all(s, 0);
    grant_anytime = 1'b1;
    grant_latency_min = 0;
    grant_latency_max = 5;
    wait_expiry(0);
    expiry = last_expiry[0];
    for (int s = 0; s < NumSubch; s++) begin
      rise[s] = -1;
      if (last_expiry[s] != expiry)
        fail($sformatf("bench: subchannel %0d expired in cycle %0d, subchannel 0 in %0d", s,
                       last_expiry[s], expiry));
    end
    while (cycle <= expiry + bound + 50) begin
      for (int s = 0; s < NumSubch; s++)
        if (rise[s] < 0 && upd_want[s] && !upd_defer[s]) rise[s] = cycle;
      @(negedge clk);
    end
    for (int s = 0; s < NumSubch; s++) begin
      if (rise[s] < 0) begin
        fail($sformatf("subchannel %0d raised no request within %0d cycles of the expiry", s,
                       bound + 50));
        continue;
      end
      delays.push_back(rise[s] - expiry);
      if (rise[s] - expiry > worst) worst = rise[s] - expiry;
    end
    delays.sort();
    foreach (delays[i]) begin
      list = {list, $sformatf(" %0d", delays[i])};
      if (delays[i] < longint'((i + 1) * NumNibbles))
        fail($sformatf("request %0d rose %0d cycles after the expiry, before %0d nibbles could pass the datapath",
                       i, delays[i], (i + 1) * NumNibbles));
    end
    $display("request after stream: largest delay from the expiry %0d cycles (bound %0d), delays%s",
             worst, bound, list);
    if (worst > bound)
      fail($sformatf("a request rose %0d cycles after the expiry, bound %0d", worst, bound));
    for (int s = 0; s < NumSubch; s++) begin
      wait_landed(s, ends, 3000);
      check_one_window(s, expiry, ends, "expiry of every subchannel");
    end
    grant_anytime = 1'b0;
    grant_latency_min = 10;
    grant_latency_max = 40;

    // Subchannel 1: the request of nibbles 0 to 4 stays up through the
    // stream of the next expiry, which moves nibbles 5 to 9
    for (int n = 0; n < NumNibbles / 2; n++) low_half[n] = 1'b1;
    refuse[1] = 1'b1;
    wait_count(1, Guard + 4);
    for (int n = 0; n < NumNibbles; n++) if (low_half[n]) set_fixed(1, n, 15);
    wait_count(1, len / 2);
    set_fixed_all(1, 0);
    wait_expiry(1);
    first = last_expiry[1];
    while (!upd_want[1] && cycle <= first + bound + 50) @(negedge clk);
    if (!upd_want[1]) fail("subchannel 1 raised no request for its first expiry");
    for (int n = 0; n < NumNibbles; n++) if (!low_half[n]) set_fixed(1, n, 15);
    while (last_expiry[1] == first || cycle <= last_expiry[1] + bound + 50) begin
      @(negedge clk);
      if (!upd_want[1] && !fell) begin
        fail($sformatf("subchannel 1 request fell at count %0d with moves pending", interval_count[1]));
        fell = 1'b1;
      end
      if (last_expiry[1] == first && interval_count[1] == len / 2) set_fixed_all(1, 0);
    end
    if (skipped_pending == 0) fail("bench: no nibble of subchannel 1 was skipped while pending");
    refuse[1] = 1'b0;
    wait_landed(1, '1, 3000);
    check_one_window(1, first, '1, "two expiries behind one request");
    drain(20_000);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("log_dir=%s", log_dir));
    void'($value$plusargs("pi_model=%s", model_script));
    void'($value$plusargs("expiry_gap=%d", expiry_gap));
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    default_config();
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    case (test_name)
      "pi_numpy": test_pi_numpy();
      "step_deadband": test_step_deadband();
      "hold_windows": test_hold_windows();
      "retrain_wins": test_retrain_wins();
      "refused_windows": test_refused_windows();
      "fence_dirty": test_fence_dirty();
      "dirty_in_window": test_dirty_in_window();
      "write_drift": test_write_drift();
      "batch": test_batch();
      "step_lower": test_step_lower();
      "drift_landed": test_drift_landed();
      "drift_one_subch": test_drift_one_subch();
      "drift_read_commit": test_drift_read_commit();
      "integ_half_step": test_integ_half_step();
      "batch_cut": test_batch_cut();
      "cut_random": test_cut_random();
      "batch_late_move": test_batch_late_move();
      "request_after_stream": test_request_after_stream();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
