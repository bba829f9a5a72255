// Write DQS drift moves from DQS interval-oscillator counts
//
// A write-drift job reads each rank's oscillator counts by MRR, low byte then
// high byte. A count tagged as baseline is written, one nibble a cycle, into
// the state RAM and zeroes the rank's applied corrections. Any other count
// streams its nibbles out of the RAM through gain times the change from the
// baseline, less the correction already applied, then the dead band and step
// limit, and becomes a pending write DQS move. A move that lands is added to
// the applied correction as it was issued, so the same drift is never applied
// twice. The add is deferred to the next read of that word, because a landing
// cannot wait for the read port.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_track_wdrift
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  parameter int unsigned StepWidth = 4,
  parameter int unsigned MoveWidth = 5
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  page_cfg_t [NumSubch-1:0] page_cfg_i,
  input  logic [NumSubch-1:0] enabled_i,

  input  logic osc_valid_i,
  input  osc_tag_t osc_tag_i,
  input  logic [NumNibbles-1:0][MrDataWidth-1:0] osc_data_i,

  input  logic event_valid_i,
  input  dly_event_t event_i,

  // Move as issued to the delay port, after the issue-time step limit
  input  logic issue_valid_i,
  input  subch_id_t issue_subch_i,
  input  rank_id_t issue_rank_i,
  input  nibble_id_t issue_nibble_i,
  input  logic signed [MoveWidth-1:0] issue_move_i,

  output logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0] pend_valid_o,
  output logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0][MoveWidth-1:0] pend_move_o
);

  localparam int unsigned CountWidth = 2 * MrDataWidth;
  localparam int unsigned DiffWidth = CountWidth + 1;
  localparam int unsigned GainWidth = 16;
  localparam int unsigned GainFracBits = 8;
  localparam int unsigned ProductWidth = DiffWidth + GainWidth;
  localparam int unsigned AppliedWidth = 10;
  localparam int unsigned DeltaWidth = AppliedWidth + 1;
  localparam int unsigned SubchSel = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  localparam int unsigned RankSel = (NumRanks > 1) ? $clog2(NumRanks) : 1;
  localparam int unsigned NibbleSel = (NumNibbles > 1) ? $clog2(NumNibbles) : 1;
  localparam int unsigned Depth = NumSubch * NumRanks * NumNibbles;
  localparam int unsigned AddrWidth = $clog2(Depth);

  localparam int unsigned MoveMax = (((1 << (CodeWidth - 1)) - 1) < ((1 << StepWidth) - 1)) ?
                                    ((1 << (CodeWidth - 1)) - 1) : ((1 << StepWidth) - 1);

  typedef logic signed [AppliedWidth-1:0] applied_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [MoveWidth-1:0] move_t;

  localparam applied_t AppliedMax = {1'b0, {(AppliedWidth - 1) {1'b1}}};
  localparam applied_t AppliedMin = -AppliedMax;

  typedef struct packed {
    subch_id_t subch;
    rank_id_t  rank;
  } rank_tag_t;

  // Baseline and applied correction of one rank and nibble
  typedef struct packed {
    logic [CountWidth-1:0] baseline;
    applied_t applied;
  } state_word_t;

  function automatic logic same_rank(input rank_tag_t a, input rank_tag_t b);
    return a.subch == b.subch && a.rank == b.rank;
  endfunction

  function automatic logic [AddrWidth-1:0] state_addr(input rank_tag_t tag,
                                                      input logic [NibbleSel-1:0] nibble);
    return AddrWidth'((32'(tag.subch) * NumRanks + 32'(tag.rank)) * NumNibbles + 32'(nibble));
  endfunction

  // Per rank and nibble flags. A fresh word has an applied correction of zero
  // whatever the RAM holds, and a landed word still owes its pending move.
  logic [NumSubch-1:0][NumRanks-1:0] base_valid_q;
  logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0] fresh_q;
  logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0] landed_q;
  logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0] committed_q;
  logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0] pend_valid_q;
  logic [NumSubch-1:0][NumRanks-1:0][NumNibbles-1:0][MoveWidth-1:0] pend_move_q;

  // Events that touch write drift
  logic land_valid;
  logic commit_wr_dqs;
  logic commit_write;
  logic rank_change;
  rank_tag_t event_tag;

  assign event_tag = '{subch: event_i.subch, rank: event_i.rank};
  assign land_valid = event_valid_i & event_i.op == DLY_OP_DELTA & event_i.field == DLY_WR_DQS;
  assign commit_wr_dqs = event_valid_i & event_i.op == DLY_OP_COMMIT & event_i.field == DLY_WR_DQS;
  assign commit_write = event_valid_i & event_i.op == DLY_OP_COMMIT &
                        (event_i.field == DLY_WR_DQS | event_i.field == DLY_WR_DQ);

  // A count measured against an applied correction that has since changed is stale
  assign rank_change = commit_write | land_valid;

  // Count assembly, low byte first
  logic low_valid_q;
  subch_id_t low_subch_q;
  rank_id_t low_rank_q;
  logic low_baseline_q;
  logic [NumNibbles-1:0][MrDataWidth-1:0] low_data_q;
  logic count_valid;
  logic [NumNibbles-1:0][CountWidth-1:0] count;

  assign count_valid = osc_valid_i & osc_tag_i.high_byte & low_valid_q &
                       low_subch_q == osc_tag_i.subch & low_rank_q == osc_tag_i.rank &
                       low_baseline_q == osc_tag_i.baseline;

  always_comb begin
    for (int unsigned n = 0; n < NumNibbles; n++) begin
      count[n] = {osc_data_i[n], low_data_q[n]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else if (osc_valid_i) begin
      low_valid_q <= ~osc_tag_i.high_byte;
    end
  end

  always_ff @(posedge clk_i) begin
    if (osc_valid_i && !osc_tag_i.high_byte) begin
      low_subch_q <= osc_tag_i.subch;
      low_rank_q <= osc_tag_i.rank;
      low_baseline_q <= osc_tag_i.baseline;
      low_data_q <= osc_data_i;
    end
  end

  // Count stream, one nibble a cycle: a baseline writes its words, a
  // measurement reads them
  logic stream_active_q;
  logic stream_base_q;
  rank_tag_t stream_tag_q;
  logic [NibbleSel-1:0] stream_nibble_q;
  logic [NumNibbles-1:0][CountWidth-1:0] stream_count_q;
  logic base_start;
  logic measure_start;
  logic stream_start;
  logic stream_change;
  logic stream_kill;
  logic stream_last;
  logic stream_read;

  logic [SubchSel-1:0] stream_subch;
  logic [CountWidth-1:0] stream_count;

  assign stream_subch = stream_tag_q.subch[SubchSel-1:0];
  assign stream_count = stream_count_q[stream_nibble_q];

  assign base_start = count_valid & osc_tag_i.baseline;
  assign measure_start = count_valid & ~osc_tag_i.baseline &
                         base_valid_q[osc_tag_i.subch[SubchSel-1:0]][osc_tag_i.rank[RankSel-1:0]] &
                         enabled_i[osc_tag_i.subch[SubchSel-1:0]];
  assign stream_start = base_start | measure_start;
  assign stream_change = rank_change & same_rank(event_tag, stream_tag_q);
  assign stream_kill = ~stream_base_q & (stream_change | ~enabled_i[stream_subch]);
  assign stream_last = stream_nibble_q == NibbleSel'(NumNibbles - 1);
  assign stream_read = stream_active_q & ~stream_base_q & ~stream_kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q <= 1'b0;
      stream_base_q   <= 1'b0;
      stream_nibble_q <= '0;
    end else if (stream_start) begin
      stream_active_q <= 1'b1;
      stream_base_q   <= base_start;
      stream_nibble_q <= '0;
    end else if (stream_active_q) begin
      stream_active_q <= ~stream_last & ~stream_kill;
      stream_nibble_q <= stream_nibble_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_start) begin
      stream_tag_q   <= '{subch: osc_tag_i.subch, rank: osc_tag_i.rank};
      stream_count_q <= count;
    end
  end

  // Word read, with the landed move folded into the applied correction
  logic read_valid_q;
  rank_tag_t read_tag_q;
  logic [NibbleSel-1:0] read_nibble_q;
  logic [CountWidth-1:0] read_count_q;
  logic read_kill;
  state_word_t read_word;
  applied_t read_applied;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= stream_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stream_read) begin
      read_tag_q <= stream_tag_q;
      read_nibble_q <= stream_nibble_q;
      read_count_q <= stream_count;
    end
  end

  assign read_kill = (rank_change & same_rank(
      event_tag, read_tag_q
  )) | ~enabled_i[read_tag_q.subch[SubchSel-1:0]];

  always_comb begin
    logic [SubchSel-1:0] subch;
    logic [RankSel-1:0] rank;
    logic signed [AppliedWidth:0] sum;
    applied_t stored;
    move_t owed;
    subch = read_tag_q.subch[SubchSel-1:0];
    rank = read_tag_q.rank[RankSel-1:0];
    stored = fresh_q[subch][rank][read_nibble_q] ? '0 : read_word.applied;
    owed = landed_q[subch][rank][read_nibble_q] ? $signed(pend_move_q[subch][rank][read_nibble_q]) :
        '0;
    sum = (AppliedWidth + 1)'(stored) + (AppliedWidth + 1)'(owed);
    if (sum > (AppliedWidth + 1)'(AppliedMax)) begin
      read_applied = AppliedMax;
    end else if (sum < (AppliedWidth + 1)'(AppliedMin)) begin
      read_applied = AppliedMin;
    end else begin
      read_applied = AppliedWidth'(sum);
    end
  end

  // State RAM. The baseline stream and the write-back of a read never meet,
  // because counts come from MRRs more than a stream apart.
  logic ram_we;
  logic [AddrWidth-1:0] ram_waddr;
  state_word_t ram_wdata;
  logic fold;

  assign fold = read_valid_q & ~read_kill;

  always_comb begin
    if (stream_active_q && stream_base_q) begin
      ram_we = 1'b1;
      ram_waddr = state_addr(stream_tag_q, stream_nibble_q);
      ram_wdata = '{baseline: stream_count, applied: '0};
    end else begin
      ram_we = fold;
      ram_waddr = state_addr(read_tag_q, read_nibble_q);
      ram_wdata = '{baseline: read_word.baseline, applied: read_applied};
    end
  end

  coc_ram_1r1w #(
    .Depth(Depth),
    .Width($bits(state_word_t))
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (stream_read),
    .raddr_i(state_addr(stream_tag_q, stream_nibble_q)),
    .rdata_o(read_word),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wdata)
  );

  // Change from the baseline
  logic sub_valid_q;
  rank_tag_t sub_tag_q;
  logic [NibbleSel-1:0] sub_nibble_q;
  logic signed [DiffWidth-1:0] sub_diff_q;
  applied_t sub_applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_valid_q <= 1'b0;
    end else begin
      sub_valid_q <= fold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      sub_tag_q <= read_tag_q;
      sub_nibble_q <= read_nibble_q;
      sub_diff_q <= $signed({1'b0, read_count_q}) - $signed({1'b0, read_word.baseline});
      sub_applied_q <= read_applied;
    end
  end

  // Gain
  logic mul_valid_q;
  rank_tag_t mul_tag_q;
  logic [NibbleSel-1:0] mul_nibble_q;
  product_t mul_product_q;
  applied_t mul_applied_q;
  logic [GainWidth-1:0] gain;

  assign gain = page_cfg_i[sub_tag_q.subch[SubchSel-1:0]].wr_drift_gain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= sub_valid_q & ~(rank_change & same_rank(event_tag, sub_tag_q)) &
          enabled_i[sub_tag_q.subch[SubchSel-1:0]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (sub_valid_q) begin
      mul_tag_q <= sub_tag_q;
      mul_nibble_q <= sub_nibble_q;
      mul_product_q <= product_t'(sub_diff_q) * product_t'($signed(gain));
      mul_applied_q <= sub_applied_q;
    end
  end

  // Wanted correction, rounded and clamped
  logic want_valid_q;
  rank_tag_t want_tag_q;
  logic [NibbleSel-1:0] want_nibble_q;
  applied_t want_q;
  applied_t want_applied_q;
  product_t rounded;
  applied_t wanted;

  always_comb begin
    rounded = (mul_product_q + product_t'(1 << (GainFracBits - 1))) >>> GainFracBits;
    if (rounded > product_t'(AppliedMax)) begin
      wanted = AppliedMax;
    end else if (rounded < product_t'(AppliedMin)) begin
      wanted = AppliedMin;
    end else begin
      wanted = AppliedWidth'(rounded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_valid_q <= 1'b0;
    end else begin
      want_valid_q <= mul_valid_q & ~(rank_change & same_rank(event_tag, mul_tag_q)) &
          enabled_i[mul_tag_q.subch[SubchSel-1:0]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      want_tag_q <= mul_tag_q;
      want_nibble_q <= mul_nibble_q;
      want_q <= wanted;
      want_applied_q <= mul_applied_q;
    end
  end

  // Move, dead band and step limit
  logic signed [DeltaWidth-1:0] delta;
  logic [DeltaWidth-1:0] delta_mag;
  logic [StepWidth-1:0] step_limit;
  logic [StepWidth-1:0] move_mag;
  move_t move;
  logic result_valid;
  logic [StepWidth-1:0] dead_band;
  logic [StepWidth-1:0] step;

  assign dead_band = page_cfg_i[want_tag_q.subch[SubchSel-1:0]].track_dead_band;
  assign step = page_cfg_i[want_tag_q.subch[SubchSel-1:0]].track_step;

  always_comb begin
    delta = DeltaWidth'(want_q) - DeltaWidth'(want_applied_q);
    delta_mag = delta[DeltaWidth-1] ? $unsigned(-delta) : $unsigned(delta);
    step_limit = (32'(step) > MoveMax) ? StepWidth'(MoveMax) : step;
    if (delta_mag <= DeltaWidth'(dead_band)) begin
      move_mag = '0;
    end else if (delta_mag > DeltaWidth'(step_limit)) begin
      move_mag = step_limit;
    end else begin
      move_mag = StepWidth'(delta_mag);
    end
    move = delta[DeltaWidth-1] ? -$signed(MoveWidth'(move_mag)) : $signed(MoveWidth'(move_mag));
  end

  assign result_valid = want_valid_q & ~(rank_change & same_rank(
      event_tag, want_tag_q
  )) & enabled_i[want_tag_q.subch[SubchSel-1:0]];

  // State update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_valid_q <= '0;
      fresh_q <= '1;
      landed_q <= '0;
      committed_q <= '0;
      pend_valid_q <= '0;
      pend_move_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSubch; s++) begin
        for (int unsigned r = 0; r < NumRanks; r++) begin
          for (int unsigned n = 0; n < NumNibbles; n++) begin
            // The read folded the owed move into the RAM
            if (fold && read_tag_q.subch == subch_id_t'(s) && read_tag_q.rank == rank_id_t'(r) &&
                read_nibble_q == NibbleSel'(n)) begin
              fresh_q[s][r][n]  <= 1'b0;
              landed_q[s][r][n] <= 1'b0;
            end

            if (issue_valid_i && issue_subch_i == subch_id_t'(s) &&
                issue_rank_i == rank_id_t'(r) && issue_nibble_i == nibble_id_t'(n)) begin
              pend_move_q[s][r][n] <= $unsigned(issue_move_i);
            end

            // New measurement replaces the pending move
            if (result_valid && want_tag_q.subch == subch_id_t'(s) &&
                want_tag_q.rank == rank_id_t'(r) && want_nibble_q == NibbleSel'(n)) begin
              pend_valid_q[s][r][n] <= committed_q[s][r][n] & (move_mag != '0);
              pend_move_q[s][r][n]  <= $unsigned(move);
            end

            // Landed move is owed to the applied correction. A disable or
            // fence may already have cleared the pending flag while the write
            // was in flight, and the PHY still took the move.
            if (land_valid && event_i.subch == subch_id_t'(s) &&
                event_i.rank == rank_id_t'(r) && event_i.nibble == nibble_id_t'(n)) begin
              pend_valid_q[s][r][n] <= 1'b0;
              landed_q[s][r][n] <= 1'b1;
            end

            if (commit_wr_dqs && event_i.subch == subch_id_t'(s) &&
                event_i.rank == rank_id_t'(r) && event_i.nibble == nibble_id_t'(n)) begin
              committed_q[s][r][n] <= 1'b1;
            end

            // A write commit restarts the rank from zero correction
            if (commit_write && event_i.subch == subch_id_t'(s) &&
                event_i.rank == rank_id_t'(r)) begin
              fresh_q[s][r][n] <= 1'b1;
              landed_q[s][r][n] <= 1'b0;
              pend_valid_q[s][r][n] <= 1'b0;
            end

            if (base_start && osc_tag_i.subch == subch_id_t'(s) &&
                osc_tag_i.rank == rank_id_t'(r)) begin
              fresh_q[s][r][n] <= 1'b1;
              landed_q[s][r][n] <= 1'b0;
              pend_valid_q[s][r][n] <= 1'b0;
            end

            if (!enabled_i[s]) begin
              pend_valid_q[s][r][n] <= 1'b0;
            end
          end

          if (base_start && osc_tag_i.subch == subch_id_t'(s) && osc_tag_i.rank == rank_id_t'(r)) begin
            base_valid_q[s][r] <= 1'b1;
          end
        end
      end
    end
  end

  assign pend_valid_o = pend_valid_q;
  assign pend_move_o  = pend_move_q;

  logic osc_in_range;
  logic land_owed;

  // A word owes at most one landed move, because a new move needs a read first
  assign land_owed = landed_q[event_i.subch[SubchSel-1:0]][event_i.rank[RankSel-1:0]]
                             [event_i.nibble[NibbleSel-1:0]];

  assign osc_in_range = 32'(osc_tag_i.subch) < NumSubch && 32'(osc_tag_i.rank) < NumRanks;

  // Oscillator bytes come from MRRs many cycles apart
  `COC_ASSERT(osc_spacing_a, stream_active_q |-> !(osc_valid_i && osc_tag_i.high_byte))
  `COC_ASSERT(ram_ports_a, !(stream_active_q && stream_base_q && fold))
  `COC_ASSERT(owed_once_a, land_valid |-> !land_owed)
  `COC_ASSERT(osc_tag_range_a, osc_valid_i |-> osc_in_range)
  `COC_ASSERT(move_limit_a, want_valid_q |-> move_mag <= step)

endmodule
// verilator lint_on SYNCASYNCNET
