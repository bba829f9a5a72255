// Closed-loop read DQS tracking and write DQS drift moves
//
// Every nibble of every subchannel sums late minus early phase-detector counts
// over its subchannel's interval. At expiry the subchannel's nibbles stream,
// one a cycle, through one shared PI datapath, and a move that clears the dead
// band becomes pending for every committed rank of the nibble. Pending moves
// raise the subchannel's PHY-update request, which coc_dfi defers while an
// expiry is on its way through the datapath, and granted windows are drained
// in grant order as delta writes through the delay port. A batch takes only
// the read DQS moves pending when it starts, so every move reaches its ranks
// in ascending order. A batch stops early when the scheduler holds its
// subchannel's updates for its turn or its tracking is disabled, finishing
// only the ranks of the read DQS moves it has started. A move cut by a fence
// keeps its missing ranks, and they land in the next window, alone.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_track
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  page_cfg_t [NumSubch-1:0] page_cfg_i,

  // Phase detector counts from live reads
  input  logic [NumSubch-1:0] pd_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_early_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_late_i,

  // Handshake state
  input  logic [NumSubch-1:0] mstr_busy_i,
  input  logic [NumSubch-1:0] fenced_i,
  input  logic [NumSubch-1:0] dirty_i,
  input  logic [NumSubch-1:0] upd_win_i,
  input  logic [NumSubch-1:0] upd_stop_i,
  output logic [NumSubch-1:0] upd_want_o,
  output logic [NumSubch-1:0] upd_defer_o,
  output logic [NumSubch-1:0] upd_done_o,
  output logic [NumSubch-1:0] overdue_o,

  // Moves to coc_dly
  output logic dly_valid_o,
  output dly_req_t dly_req_o,
  input  logic dly_ready_i,
  input  logic dly_done_i,
  input  logic dly_drop_i,

  // Writes that landed, from every source
  input  logic dly_event_valid_i,
  input  dly_event_t dly_event_i,

  // Oscillator counts from coc_seq
  input  logic osc_valid_i,
  input  osc_tag_t osc_tag_i,
  input  logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data_i,

  output track_status_t [NumSubch-1:0] status_o
);

  // Loop formats
  localparam int unsigned IntervalWidth = 16;
  localparam int unsigned IntervalMin = 256;
  localparam int unsigned DiffWidth = 21;
  localparam int unsigned IntegWidth = 24;
  localparam int unsigned FracBits = 18;
  localparam int unsigned GainWidth = 8;
  localparam int unsigned StepWidth = 4;
  localparam int unsigned MoveWidth = 5;

  // Indices and drain
  localparam int unsigned SubchSel = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  localparam int unsigned RankSel = (NumRanks > 1) ? $clog2(NumRanks) : 1;
  localparam int unsigned NibbleSel = (NumNibbles > 1) ? $clog2(NumNibbles) : 1;
  localparam int unsigned SlotsPerRank = 2 * NumNibbles;
  localparam int unsigned SlotSel = $clog2(SlotsPerRank);
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned MoveMax = (((1 << (CodeWidth - 1)) - 1) < ((1 << StepWidth) - 1)) ?
                                    ((1 << (CodeWidth - 1)) - 1) : ((1 << StepWidth) - 1);
  localparam int unsigned OutstandingWidth = $clog2(MaxOutstanding + 1);

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [IntegWidth-1:0] integ_t;
  typedef logic signed [MoveWidth-1:0] move_t;

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_ISSUE,
    DRAIN_WAIT
  } drain_state_e;

  // Subchannel state
  logic [NumSubch-1:0] enabled;
  logic [NumSubch-1:0] running;
  logic [NumSubch-1:0] landed;
  logic [NumSubch-1:0] restart;
  logic [NumSubch-1:0] stale;
  logic [NumSubch-1:0] counting;
  logic [NumSubch-1:0] expire;
  logic [NumSubch-1:0] stream_done;
  logic [NumSubch-1:0] busy_q;
  logic [NumSubch-1:0][IntervalWidth-1:0] interval_limit;

  // Write issued to the delay port
  dly_req_t req_next;
  move_t issue_move;
  logic [StepWidth-1:0] issue_limit;
  logic [NibbleSel-1:0] issue_nibble;
  logic issue_rd;
  logic issue_wr;

  logic event_commit;
  logic event_commit_rd_dqs;
  logic event_delta_rd_dqs;

  assign event_commit = dly_event_valid_i & dly_event_i.op == DLY_OP_COMMIT;
  assign event_commit_rd_dqs = event_commit & dly_event_i.field == DLY_RD_DQS;
  assign event_delta_rd_dqs = dly_event_valid_i & dly_event_i.op == DLY_OP_DELTA &
                              dly_event_i.field == DLY_RD_DQS;

  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      enabled[s] = page_cfg_i[s].track_enable & ~fenced_i[s];
      running[s] = enabled[s] & ~dirty_i[s];
      // Counts taken on a read DQS code that has since changed are dropped.
      // The detector compares read DQS with the nibble's data ahead of the
      // per-bit read DQ delays, so no other field changes what it sees.
      landed[s]  = (event_commit_rd_dqs | event_delta_rd_dqs) & dly_event_i.subch == subch_id_t'(s);
      // A record still set outside a PHY-master window was left by a lost
      // window or a reset, and the PHY may hold scratch codes until its
      // cleanup. A record set and cleared inside one window leaves the codes
      // the interval was counting on, so it does not restart the interval.
      stale[s]   = dirty_i[s] & ~mstr_busy_i[s] & ~busy_q[s];
      restart[s] = ~enabled[s] | stale[s] | landed[s];
    end
  end

  // Interval timers
  logic [NumSubch-1:0][IntervalWidth-1:0] interval_q;
  logic [NumSubch-1:0] expired_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      interval_limit[s] = (page_cfg_i[s].track_interval < IntervalWidth'(IntervalMin)) ?
                          IntervalWidth'(IntervalMin) : page_cfg_i[s].track_interval;
      // Counts are also ignored in the cycle after the acknowledge falls
      counting[s] = running[s] & ~mstr_busy_i[s] & ~busy_q[s];
      // A new expiry waits while the last one's sums are still streaming
      expire[s] = counting[s] & ~restart[s] & ~expired_q[s] &
                  (interval_q[s] >= interval_limit[s] - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= '0;
      expired_q  <= '0;
      busy_q     <= '0;
    end else begin
      busy_q <= mstr_busy_i;
      for (int unsigned s = 0; s < NumSubch; s++) begin
        if (restart[s]) begin
          interval_q[s] <= '0;
          expired_q[s]  <= 1'b0;
        end else if (expire[s]) begin
          interval_q[s] <= '0;
          expired_q[s]  <= 1'b1;
        end else begin
          if (stream_done[s]) begin
            expired_q[s] <= 1'b0;
          end
          if (counting[s]) begin
            interval_q[s] <= interval_q[s] + 1'b1;
          end
        end
      end
    end
  end

  // Early and late counts, summed as late minus early. At expiry the sums move
  // to a snapshot that the datapath streams from, so the next interval starts
  // at once and no count is lost while the nibbles stream.
  diff_t [NumSubch-1:0][NumNibbles-1:0] acc_q;
  diff_t [NumSubch-1:0][NumNibbles-1:0] snap_q;
  diff_t [NumSubch-1:0][NumNibbles-1:0] acc_next;

  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      for (int unsigned n = 0; n < NumNibbles; n++) begin
        acc_next[s][n] = acc_q[s][n];
        if (counting[s] && pd_valid_i[s]) begin
          acc_next[s][n] = acc_q[s][n] + diff_t'($signed({1'b0, pd_late_i[s][n]})) -
              diff_t'($signed({1'b0, pd_early_i[s][n]}));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSubch; s++) begin
        for (int unsigned n = 0; n < NumNibbles; n++) begin
          if (restart[s] || expire[s]) begin
            acc_q[s][n] <= '0;
          end else begin
            acc_q[s][n] <= acc_next[s][n];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      if (expire[s]) begin
        snap_q[s] <= acc_next[s];
      end
    end
  end

  // Committed read DQS fields and pending read DQS moves
  logic [NumSubch-1:0][NumNibbles-1:0][NumRanks-1:0] committed_q;
  logic [NumSubch-1:0][NumNibbles-1:0][NumRanks-1:0] pend_rank_q;
  logic [NumSubch-1:0][NumNibbles-1:0][MoveWidth-1:0] pend_move_q;
  logic [NumSubch-1:0][NumNibbles-1:0] pend_issued_q;
  logic [NumSubch-1:0][NumNibbles-1:0] pend_landed_q;
  logic [NumSubch-1:0][NumNibbles-1:0] pend_next_q;
  logic [NumSubch-1:0][NumNibbles-1:0][StepWidth-1:0] pend_step_q;
  integ_t [NumSubch-1:0][NumNibbles-1:0] integ_q;
  logic [NumSubch-1:0][NumNibbles-1:0] integ_we;
  logic [NumSubch-1:0][NumNibbles-1:0] pend_keep;
  logic [NumSubch-1:0] draining;
  logic [NumSubch-1:0] carry;

  // Stream to the PI datapath, round robin over expired subchannels
  logic stream_active_q;
  logic [SubchSel-1:0] stream_subch_q;
  logic [NibbleSel-1:0] stream_nibble_q;
  logic [SubchSel-1:0] rr_q;
  logic [NumSubch-1:0] stream_req;
  logic stream_start;
  logic [SubchSel-1:0] stream_pick;
  logic stream_last;
  logic stream_abort;

  always_comb begin
    logic found;
    stream_req = expired_q & ~restart;
    stream_start = ~stream_active_q & (|stream_req);
    stream_pick = rr_q;
    found = 1'b0;
    for (int unsigned k = 0; k < NumSubch; k++) begin
      logic [SubchSel-1:0] s;
      s = SubchSel'((32'(rr_q) + k) % NumSubch);
      if (stream_req[s] && !found) begin
        stream_pick = s;
        found = 1'b1;
      end
    end
  end

  assign stream_last  = stream_nibble_q == NibbleSel'(NumNibbles - 1);
  assign stream_abort = restart[stream_subch_q];

  always_comb begin
    stream_done = '0;
    stream_done[stream_subch_q] = stream_active_q & stream_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_subch_q <= '0;
      stream_nibble_q <= '0;
      rr_q <= '0;
    end else if (stream_start) begin
      stream_active_q <= 1'b1;
      stream_subch_q <= stream_pick;
      stream_nibble_q <= '0;
      rr_q <= (stream_pick == SubchSel'(NumSubch - 1)) ? '0 : stream_pick + 1'b1;
    end else if (stream_active_q) begin
      stream_active_q <= ~stream_last & ~stream_abort;
      stream_nibble_q <= stream_nibble_q + 1'b1;
    end
  end

  // PI entry register
  logic pi_in_valid_q;
  subch_id_t pi_in_subch_q;
  nibble_id_t pi_in_nibble_q;
  diff_t pi_in_diff_q;
  integ_t pi_in_integ_q;
  logic [GainWidth-1:0] pi_in_kp_q;
  logic [GainWidth-1:0] pi_in_ki_q;
  logic [StepWidth-1:0] pi_in_dead_band_q;
  logic [StepWidth-1:0] pi_in_step_q;
  logic stream_feed;

  assign stream_feed = stream_active_q & ~stream_abort &
                       (|committed_q[stream_subch_q][stream_nibble_q]) &
                       ~(|pend_rank_q[stream_subch_q][stream_nibble_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_in_valid_q <= 1'b0;
    end else begin
      pi_in_valid_q <= stream_feed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_active_q) begin
      pi_in_subch_q <= subch_id_t'(stream_subch_q);
      pi_in_nibble_q <= nibble_id_t'(stream_nibble_q);
      pi_in_diff_q <= snap_q[stream_subch_q][stream_nibble_q];
      pi_in_integ_q <= integ_q[stream_subch_q][stream_nibble_q];
      pi_in_kp_q <= page_cfg_i[stream_subch_q].track_kp;
      pi_in_ki_q <= page_cfg_i[stream_subch_q].track_ki;
      pi_in_dead_band_q <= page_cfg_i[stream_subch_q].track_dead_band;
      pi_in_step_q <= page_cfg_i[stream_subch_q].track_step;
    end
  end

  logic pi_out_valid;
  subch_id_t pi_out_subch;
  nibble_id_t pi_out_nibble;
  integ_t pi_out_integ;
  move_t pi_out_move;

  coc_track_pi #(
    .NumSubch  (NumSubch),
    .CodeWidth (CodeWidth),
    .DiffWidth (DiffWidth),
    .IntegWidth(IntegWidth),
    .FracBits  (FracBits),
    .GainWidth (GainWidth),
    .StepWidth (StepWidth),
    .MoveWidth (MoveWidth)
  ) u_pi (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (pi_in_valid_q),
    .in_subch_i     (pi_in_subch_q),
    .in_nibble_i    (pi_in_nibble_q),
    .in_diff_i      (pi_in_diff_q),
    .in_integ_i     (pi_in_integ_q),
    .in_kp_i        (pi_in_kp_q),
    .in_ki_i        (pi_in_ki_q),
    .in_dead_band_i (pi_in_dead_band_q),
    .in_step_i      (pi_in_step_q),
    .kill_subch_i   (~enabled),
    .kill_valid_i   (event_commit_rd_dqs),
    .kill_subch_id_i(dly_event_i.subch),
    .kill_nibble_i  (dly_event_i.nibble),
    .out_valid_o    (pi_out_valid),
    .out_subch_o    (pi_out_subch),
    .out_nibble_o   (pi_out_nibble),
    .out_integ_o    (pi_out_integ),
    .out_move_o     (pi_out_move)
  );

  // Write-back of integrators and read DQS moves
  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      for (int unsigned n = 0; n < NumNibbles; n++) begin
        integ_we[s][n] = pi_out_valid & pi_out_subch == subch_id_t'(s) &
                         pi_out_nibble == nibble_id_t'(n) & ~(|pend_rank_q[s][n]) &
                         ~(event_commit_rd_dqs & dly_event_i.subch == subch_id_t'(s) &
                           dly_event_i.nibble == nibble_id_t'(n));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      pend_rank_q <= '0;
      pend_move_q <= '0;
      pend_issued_q <= '0;
      pend_landed_q <= '0;
      pend_next_q <= '0;
      pend_step_q <= '0;
      integ_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSubch; s++) begin
        for (int unsigned n = 0; n < NumNibbles; n++) begin
          // Later ranks of the nibble carry the move and step of its first write
          if (issue_rd && req_next.write.subch == subch_id_t'(s) && issue_nibble == NibbleSel'(n)) begin
            pend_move_q[s][n]   <= $unsigned(issue_move);
            pend_issued_q[s][n] <= 1'b1;
            pend_step_q[s][n]   <= issue_limit;
          end

          // A move that becomes pending while its subchannel's batch runs
          // waits for the next window, because the batch may have passed a
          // lower rank of its nibble already
          if (!draining[s]) begin
            pend_next_q[s][n] <= 1'b0;
          end

          if (integ_we[s][n]) begin
            integ_q[s][n] <= pi_out_integ;
            if (pi_out_move != '0) begin
              pend_rank_q[s][n]   <= committed_q[s][n];
              pend_move_q[s][n]   <= $unsigned(pi_out_move);
              pend_issued_q[s][n] <= 1'b0;
              pend_landed_q[s][n] <= 1'b0;
              pend_next_q[s][n]   <= draining[s];
            end
          end

          for (int unsigned r = 0; r < NumRanks; r++) begin
            if (dly_event_i.subch == subch_id_t'(s) && dly_event_i.rank == rank_id_t'(r) &&
                dly_event_i.nibble == nibble_id_t'(n)) begin
              // A retrain of the field wins over its pending move
              if (event_commit_rd_dqs) begin
                committed_q[s][n][r] <= 1'b1;
                pend_rank_q[s][n][r] <= 1'b0;
              end
              if (event_delta_rd_dqs) begin
                pend_rank_q[s][n][r] <= 1'b0;
                pend_landed_q[s][n]  <= 1'b1;
              end
            end
          end

          if (!enabled[s]) begin
            if (!pend_keep[s][n]) begin
              pend_rank_q[s][n] <= '0;
            end
            integ_q[s][n] <= '0;
          end
        end
      end
    end
  end

  // Write DQS drift
  logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0] wr_pend_valid;
  logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0][MoveWidth-1:0] wr_pend_move;

  coc_track_wdrift #(
    .NumSubch  (NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks  (NumRanks),
    .CodeWidth (CodeWidth),
    .StepWidth (StepWidth),
    .MoveWidth (MoveWidth)
  ) u_wdrift (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .page_cfg_i    (page_cfg_i),
    .enabled_i     (enabled),
    .osc_valid_i   (osc_valid_i),
    .osc_tag_i     (osc_tag_i),
    .osc_data_i    (osc_data_i),
    .event_valid_i (dly_event_valid_i),
    .event_i       (dly_event_i),
    .issue_valid_i (issue_wr),
    .issue_subch_i (req_next.write.subch),
    .issue_rank_i  (req_next.write.rank),
    .issue_nibble_i(req_next.write.nibble),
    .issue_move_i  (issue_move),
    .pend_valid_o  (wr_pend_valid),
    .pend_move_o   (wr_pend_move)
  );

  // Update requests
  localparam int unsigned SettleCycles = 5;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);

  logic [NumSubch-1:0] has_pending;
  logic [NumSubch-1:0] settling;
  logic [NumSubch-1:0] want_q;
  logic [NumSubch-1:0][SettleWidth-1:0] settle_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      has_pending[s] = (|pend_rank_q[s]) | (|wr_pend_valid[s]);
      settling[s] = expired_q[s] | (settle_q[s] != '0);
    end
  end

  // Cycles from a nibble's stream cycle to its pending move
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSubch; s++) begin
        if (stream_active_q && stream_subch_q == SubchSel'(s)) begin
          settle_q[s] <= SettleWidth'(SettleCycles);
        end else if (settle_q[s] != '0) begin
          settle_q[s] <= settle_q[s] - 1'b1;
        end
      end
    end
  end

  // With tracking disabled only started moves stay pending, and they still
  // need a window to reach their other ranks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= '0;
    end else begin
      want_q <= ~fenced_i & ~dirty_i & has_pending;
    end
  end

  // A request does not rise while an expiry is on its way to its moves, so
  // the moves of one expiry share a window. One already up is not withdrawn.
  assign upd_want_o  = want_q;
  assign upd_defer_o = settling;

  // Overdue once a move has waited a quarter of an interval of wall-clock
  // cycles, and the scheduler may then let the update request through while
  // the subchannel is its next candidate
  logic [NumSubch-1:0][IntervalWidth-1:0] late_q;
  logic [NumSubch-1:0][IntervalWidth-1:0] late_limit;

  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      late_limit[s] = interval_limit[s] >> 2;
      overdue_o[s]  = late_q[s] >= late_limit[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSubch; s++) begin
        if (!has_pending[s] || fenced_i[s]) begin
          late_q[s] <= '0;
        end else if (!overdue_o[s]) begin
          late_q[s] <= late_q[s] + 1'b1;
        end
      end
    end
  end

  // Granted windows in grant order, ties to the lower subchannel
  logic [NumSubch-1:0] win_q;
  logic [NumSubch-1:0] arrive;
  logic [NumSubch-1:0] waiting_q;
  logic [NumSubch-1:0] queued;
  logic [NumSubch-1:0] close;
  logic [NumSubch-1:0][NumSubch-1:0] older_q;
  logic [NumSubch-1:0] head;
  logic head_valid;
  logic [SubchSel-1:0] head_subch;
  logic drain_start;

  assign arrive = upd_win_i & ~win_q;

  // A window still waiting when its subchannel is announced closes unwritten
  assign queued = waiting_q & ~upd_stop_i;
  assign close  = waiting_q & upd_stop_i & upd_win_i;

  always_comb begin
    logic found;
    head = '0;
    for (int unsigned i = 0; i < NumSubch; i++) begin
      head[i] = queued[i];
      for (int unsigned j = 0; j < NumSubch; j++) begin
        if (j != i && queued[j] && older_q[j][i]) begin
          head[i] = 1'b0;
        end
      end
    end
    head_valid = |head;
    head_subch = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < NumSubch; i++) begin
      if (head[i] && !found) begin
        head_subch = SubchSel'(i);
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
      waiting_q <= '0;
      older_q <= '0;
    end else begin
      win_q <= upd_win_i;
      for (int unsigned i = 0; i < NumSubch; i++) begin
        if (arrive[i]) begin
          waiting_q[i] <= 1'b1;
        end else if (!upd_win_i[i] || close[i] || (drain_start && head_subch == SubchSel'(i))) begin
          waiting_q[i] <= 1'b0;
        end
        for (int unsigned j = 0; j < NumSubch; j++) begin
          if (arrive[i] && arrive[j]) begin
            older_q[i][j] <= i < j;
          end else if (arrive[j]) begin
            older_q[i][j] <= waiting_q[i];
          end else if (arrive[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // Drain of one subchannel, ranks ascending, read DQS then write DQS slots
  drain_state_e drain_state_q;
  logic [SubchSel-1:0] drain_subch_q;
  logic [RankSel-1:0] drain_rank_q;
  logic [SlotsPerRank-1:0] issued_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic req_valid_q;
  dly_req_t req_q;
  logic [NumSubch-1:0] done_q;
  logic [NumSubch-1:0] closed_q;
  logic stop_q;

  logic stop;
  logic [SlotsPerRank-1:0] slots;
  logic [SlotsPerRank-1:0] remaining;
  logic [SlotSel-1:0] slot;
  logic slot_valid;
  logic req_free;
  logic req_load;
  logic accepted;
  logic drain_win;
  logic last_rank;

  assign drain_win = upd_win_i[drain_subch_q];
  assign accepted = dly_valid_o & dly_ready_i;
  assign req_free = ~req_valid_q | accepted;
  assign last_rank = drain_rank_q == RankSel'(NumRanks - 1);
  assign drain_start = (drain_state_q == DRAIN_IDLE) & head_valid;

  // Disabled or fenced, a move survives only once started. One that reached no
  // rank is dropped after the last write of the batch has landed or been
  // dropped, because until then its first write can still land.
  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      draining[s] = (drain_state_q != DRAIN_IDLE) & (drain_subch_q == SubchSel'(s));
      carry[s] = 1'b0;
      for (int unsigned n = 0; n < NumNibbles; n++) begin
        pend_keep[s][n] = pend_issued_q[s][n] & (pend_landed_q[s][n] | draining[s]);
        carry[s] = carry[s] | (pend_issued_q[s][n] & (|pend_rank_q[s][n]));
      end
    end
  end

  // The stop holds to the end of the batch, because a rank once passed is not
  // visited again and a move must reach every rank of its nibble. A batch that
  // starts with the rest of a cut move writes only that rest.
  assign stop = stop_q | upd_stop_i[drain_subch_q] | ~enabled[drain_subch_q];

  always_comb begin
    logic found;
    for (int unsigned n = 0; n < NumNibbles; n++) begin
      slots[n] = pend_rank_q[drain_subch_q][n][drain_rank_q] & ~pend_next_q[drain_subch_q][n] &
                 (~stop | pend_issued_q[drain_subch_q][n]);
      slots[NumNibbles+n] = wr_pend_valid[drain_subch_q][drain_rank_q][n] & ~stop;
    end
    remaining = slots & ~issued_q;
    slot_valid = |remaining;
    slot = '0;
    found = 1'b0;
    for (int unsigned k = 0; k < SlotsPerRank; k++) begin
      if (remaining[k] && !found) begin
        slot  = SlotSel'(k);
        found = 1'b1;
      end
    end
  end

  // Firmware can lower the step limit while a move waits, so a move is limited
  // again by the step in force when its first write is issued. The later
  // ranks of a read DQS move keep that step, so the ranks of a nibble never
  // drift apart.
  // At CodeWidth 4 the move's top bit is dropped, and the step clamp keeps it
  // equal to the bit below.
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    move_t pending;
    logic [MoveWidth-1:0] magnitude;
    logic [StepWidth-1:0] step;
    logic carried;
    req_next = '0;
    if (32'(slot) < NumNibbles) begin
      issue_nibble = NibbleSel'(slot);
      pending = $signed(pend_move_q[drain_subch_q][issue_nibble]);
      carried = pend_issued_q[drain_subch_q][issue_nibble];
      req_next.write.field = DLY_RD_DQS;
    end else begin
      issue_nibble = NibbleSel'(32'(slot) - NumNibbles);
      pending = $signed(wr_pend_move[drain_subch_q][drain_rank_q][issue_nibble]);
      carried = 1'b0;
      req_next.write.field = DLY_WR_DQS;
    end

    step = carried ? pend_step_q[drain_subch_q][issue_nibble] :
        page_cfg_i[drain_subch_q].track_step;
    issue_limit = (32'(step) > MoveMax) ? StepWidth'(MoveMax) : step;
    magnitude = pending[MoveWidth-1] ? $unsigned(-pending) : $unsigned(pending);
    if (magnitude > MoveWidth'(issue_limit)) begin
      issue_move = pending[MoveWidth-1] ? -$signed(MoveWidth'(issue_limit)) :
          $signed(MoveWidth'(issue_limit));
    end else begin
      issue_move = pending;
    end

    req_next.op = DLY_OP_DELTA;
    req_next.write.subch = subch_id_t'(drain_subch_q);
    req_next.write.rank = rank_id_t'(drain_rank_q);
    req_next.write.nibble = nibble_id_t'(issue_nibble);
    req_next.write.bit_sel = '0;
    // Two's complement in CodeWidth bits, upper code bits zero
    req_next.write.code[CodeWidth-1:0] = $unsigned(CodeWidth'(issue_move));
  end
  // verilator lint_on UNUSEDSIGNAL

  assign req_load = (drain_state_q == DRAIN_ISSUE) & drain_win & slot_valid & req_free;
  assign issue_rd = req_load & req_next.write.field == DLY_RD_DQS;
  assign issue_wr = req_load & req_next.write.field == DLY_WR_DQS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state_q <= DRAIN_IDLE;
      drain_subch_q <= '0;
      drain_rank_q <= '0;
      issued_q <= '0;
      req_valid_q <= 1'b0;
      done_q <= '0;
      closed_q <= '0;
      stop_q <= 1'b0;
    end else begin
      done_q   <= '0;
      closed_q <= close;

      if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (accepted || !drain_win) begin
        req_valid_q <= 1'b0;
      end

      case (drain_state_q)
        DRAIN_IDLE: begin
          stop_q <= drain_start & carry[head_subch];
          if (drain_start) begin
            drain_state_q <= DRAIN_ISSUE;
            drain_subch_q <= head_subch;
            drain_rank_q <= '0;
            issued_q <= '0;
          end
        end

        DRAIN_ISSUE: begin
          stop_q <= stop;
          if (!drain_win) begin
            drain_state_q <= DRAIN_WAIT;
          end else if (req_load) begin
            issued_q[slot] <= 1'b1;
          end else if (!slot_valid) begin
            if (last_rank) begin
              drain_state_q <= DRAIN_WAIT;
            end else begin
              drain_rank_q <= drain_rank_q + 1'b1;
              issued_q <= '0;
            end
          end
        end

        DRAIN_WAIT: begin
          if (!req_valid_q && outstanding_q == '0) begin
            drain_state_q <= DRAIN_IDLE;
            done_q[drain_subch_q] <= drain_win;
          end
        end

        default: drain_state_q <= DRAIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q <= req_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (accepted && !dly_done_i) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!accepted && dly_done_i) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign dly_valid_o = req_valid_q & drain_win;
  assign dly_req_o   = req_q;
  assign upd_done_o  = (done_q | closed_q) & upd_win_i;

  // Status
  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      status_o[s].tracking = enabled[s] & (|committed_q[s]);
      status_o[s].update_applied = done_q[s] & upd_win_i[s];
    end
  end

  // Assertions
  logic outstanding_ok;
  logic event_in_range;
  logic offered_q;
  logic [StepWidth-1:0] offered_limit_q;
  logic [CodeWidth-1:0] offered_code;
  logic [CodeWidth-1:0] offered_mag;

  // Step in force when the offered write was issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
      offered_limit_q <= '0;
    end else if (req_load) begin
      offered_q <= 1'b1;
      offered_limit_q <= issue_limit;
    end
  end

  assign offered_code = dly_req_o.write.code[CodeWidth-1:0];
  assign offered_mag  = offered_code[CodeWidth-1] ? -offered_code : offered_code;

  // Ranks of the issued move still pending below the drain's rank
  logic lower_pending;

  always_comb begin
    lower_pending = 1'b0;
    for (int unsigned r = 0; r < NumRanks; r++) begin
      if (RankSel'(r) < drain_rank_q && pend_rank_q[drain_subch_q][issue_nibble][r]) begin
        lower_pending = 1'b1;
      end
    end
  end

  assign outstanding_ok = outstanding_q < OutstandingWidth'(MaxOutstanding) &&
                          !(outstanding_q == '0 && dly_done_i && !accepted);
  assign event_in_range = 32'(dly_event_i.subch) < NumSubch && 32'(dly_event_i.rank) < NumRanks &&
                          32'(dly_event_i.nibble) < NumNibbles;

  `COC_ASSERT_INIT(diff_width_a, DiffWidth >= IntervalWidth + PdCountWidth + 1)

  `COC_ASSERT(delta_in_window_a, dly_valid_o |-> upd_win_i[dly_req_o.write.subch[SubchSel-1:0]])
  `COC_ASSERT(delta_only_a, dly_valid_o |-> dly_req_o.op == DLY_OP_DELTA)
  `COC_ASSERT(issue_step_a, dly_valid_o |-> offered_q && 32'(offered_mag) <= 32'(offered_limit_q))
  `COC_ASSERT(req_held_a, dly_valid_o && !dly_ready_i |=> req_valid_q)
  `COC_ASSERT(req_stable_a, dly_valid_o && !dly_ready_i |=> $stable(dly_req_o))
  `COC_ASSERT(outstanding_range_a, outstanding_ok)
  `COC_ASSERT(drop_with_done_a, dly_drop_i |-> dly_done_i)
  `COC_ASSERT(done_after_batch_a, |(done_q & upd_win_i) |-> outstanding_q == '0 && !req_valid_q)
  `COC_ASSERT(close_waiting_only_a,
              |close |-> !(close[drain_subch_q] && drain_state_q != DRAIN_IDLE))
  `COC_ASSERT(one_done_a, $onehot0(done_q))
  `COC_ASSERT(stop_started_only_a,
              req_load && stop |-> issue_rd && pend_issued_q[drain_subch_q][issue_nibble])
  `COC_ASSERT(first_write_lowest_rank_a,
              issue_rd && !pend_issued_q[drain_subch_q][issue_nibble] |-> !lower_pending)
  `COC_ASSERT(settle_covers_pi_a, pi_out_valid |-> settling[pi_out_subch[SubchSel-1:0]])
  `COC_ASSERT(stream_range_a, stream_active_q |-> 32'(stream_subch_q) < NumSubch)
  `COC_ASSERT(event_range_a, dly_event_valid_i |-> event_in_range)
  `COC_ASSERT_KNOWN(dly_valid_known_a, dly_valid_o)
  `COC_ASSERT_KNOWN(upd_want_known_a, upd_want_o)
  `COC_ASSERT_KNOWN(upd_done_known_a, upd_done_o)

  // An integrator never changes while a move of its nibble is pending
  for (genvar s = 0; s < NumSubch; s++) begin : g_integ_hold
    for (genvar n = 0; n < NumNibbles; n++) begin : g_nibble
      `COC_ASSERT(integ_hold_a, (|pend_rank_q[s][n]) && enabled[s] |=> $stable(integ_q[s][n]))
    end
  end

endmodule
// verilator lint_on SYNCASYNCNET
