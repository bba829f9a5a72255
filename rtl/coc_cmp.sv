// Compare datapath of the shared training engine
//
// A code step latches its parameters at start_i, then takes the owner's read
// bursts (or training samples) through a registered select, a compare stage
// and a per-bit accumulator, one burst a cycle with no stall. When the step's
// last burst has been accumulated we pulse done_o with the per-bit pass
// vector, or timeout_o if the data stopped coming once the step's last burst
// command had transferred. A second pattern generator feeds the write bursts,
// and an MRR capture grabs one burst of the owner. When the owner loses the
// engine, clear_i ends its step and its MRR capture at once, so the next owner
// finds the compare idle.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_cmp
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Data timeout of the owner, latched by the sequencer at the grant
  input  logic [CycleCountWidth-1:0] data_timeout_i,

  // Capture inputs of every subchannel
  input  logic [NumSubch-1:0] rd_valid_i,
  input  logic [NumSubch-1:0][DataWidth-1:0] rd_data_i,
  input  logic [NumSubch-1:0] wl_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0] wl_fb_i,
  input  logic [NumSubch-1:0] gate_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0] gate_dqs_i,

  // Code steps from coc_seq
  input  logic start_i,
  input  cmp_step_t step_i,
  output logic done_o,
  output logic [NumBits-1:0] pass_o,
  output logic timeout_o,
  input  logic issued_i,
  // High while no slice runs and in the cycle the owner's window is lost
  input  logic clear_i,

  // Write bursts, advanced by each WR that transfers
  input  logic wr_advance_i,
  output logic [DataWidth-1:0] wdata_o,

  // MRR capture
  input  logic mrr_start_i,
  output logic mrr_valid_o,
  output logic [NumNibbles-1:0][MrDataWidth-1:0] mrr_data_o
);

  localparam int unsigned SubchSelWidth = (NumSubch > 1) ? $unsigned($clog2(NumSubch)) : 1;
  localparam int unsigned PrbsWidth = 15;
  localparam int unsigned AccWidth = 12;
  localparam int unsigned BurstCountWidth = 8;
  localparam int unsigned TimerWidth = CycleCountWidth;
  localparam logic [AccWidth-1:0] AccMax = '1;
  localparam logic [TimerWidth-1:0] TimerMax = '1;

  typedef logic [ErrCountWidth-1:0] err_count_t;
  typedef logic [AccWidth-1:0] acc_t;

  typedef struct packed {
    logic [PrbsWidth-1:0] state;
    logic [BeatsPerBurst-1:0] beats;
  } prbs_burst_t;

  // Sixteen steps of x^15 + x^14 + 1, first output bit in beat zero
  function automatic prbs_burst_t prbs_burst(logic [PrbsWidth-1:0] state);
    prbs_burst_t result;
    logic feedback;
    result.state = state;
    for (int unsigned b = 0; b < BeatsPerBurst; b++) begin
      feedback = result.state[PrbsWidth-1] ^ result.state[PrbsWidth-2];
      result.beats[b] = feedback;
      result.state = {result.state[PrbsWidth-2:0], feedback};
    end
    return result;
  endfunction

  function automatic logic [PrbsWidth-1:0] prbs_seed(logic [PrbsWidth-1:0] seed);
    return (seed == '0) ? PrbsWidth'(1'b1) : seed;
  endfunction

  // Step parameters

  cmp_src_e source_q;
  pattern_e pattern_kind_q;
  logic [PatternWidth-1:0] pattern_q;
  logic [BurstCountWidth-1:0] bursts_q;
  logic [BurstCountWidth-1:0] threshold_q;
  logic [SubchSelWidth-1:0] owner_q;
  logic [TimerWidth-1:0] timeout_limit_q;
  logic active_q;
  logic [BurstCountWidth-1:0] remaining_q;
  logic [TimerWidth-1:0] wait_q;
  logic timing_q;
  logic mrr_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= CMP_SRC_READ;
      pattern_kind_q <= PAT_FIXED;
      pattern_q <= '0;
      bursts_q <= '0;
      threshold_q <= '0;
      owner_q <= '0;
      timeout_limit_q <= '0;
    end else if (start_i) begin
      source_q <= step_i.source;
      pattern_kind_q <= step_i.pattern_kind;
      pattern_q <= step_i.pattern;
      bursts_q <= step_i.bursts;
      threshold_q <= step_i.threshold;
      owner_q <= SubchSelWidth'(step_i.subch);
      timeout_limit_q <= data_timeout_i;
    end else if (mrr_start_i) begin
      owner_q <= SubchSelWidth'(step_i.subch);
    end
  end

  // Owner select

  logic owner_valid;
  logic [NumNibbles-1:0] owner_sample;

  always_comb begin
    case (source_q)
      CMP_SRC_READ: begin
        owner_valid  = rd_valid_i[owner_q];
        owner_sample = '0;
      end
      CMP_SRC_WLFB: begin
        owner_valid  = wl_valid_i[owner_q];
        owner_sample = wl_fb_i[owner_q];
      end
      CMP_SRC_GATE: begin
        owner_valid  = gate_valid_i[owner_q];
        owner_sample = gate_dqs_i[owner_q];
      end
      default: begin
        owner_valid  = rd_valid_i[owner_q];
        owner_sample = '0;
      end
    endcase
  end

  logic count_burst;
  logic last_burst;
  logic mrr_capture;
  logic data_capture;
  logic timeout_hit;

  assign count_burst  = active_q && !start_i && owner_valid;
  assign last_burst   = count_burst && (remaining_q == BurstCountWidth'(1'b1));
  assign mrr_capture  = mrr_armed_q && !mrr_start_i && rd_valid_i[owner_q];
  assign data_capture = (count_burst && (source_q == CMP_SRC_READ)) || mrr_capture;
  assign timeout_hit  = active_q && timing_q && !start_i && !owner_valid &&
                        (wait_q >= timeout_limit_q);

  // Step control and data timeout

  // The timer waits for the transfer of the step's last burst command, so a
  // stalled command port is never taken for missing read data. A step whose
  // owner lost the engine would never see that transfer, so the clear ends it,
  // also when it starts in the same cycle.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      remaining_q <= '0;
      wait_q <= '0;
      timing_q <= 1'b0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      timing_q <= 1'b0;
    end else if (start_i) begin
      active_q <= (step_i.bursts != '0);
      remaining_q <= step_i.bursts;
      wait_q <= TimerWidth'(1'b1);
      timing_q <= 1'b0;
    end else if (active_q) begin
      if (issued_i) begin
        timing_q <= 1'b1;
      end
      if (count_burst) begin
        remaining_q <= remaining_q - BurstCountWidth'(1'b1);
        wait_q <= TimerWidth'(1'b1);
        if (last_burst) begin
          active_q <= 1'b0;
        end
      end else if (timeout_hit) begin
        active_q <= 1'b0;
      end else if (issued_i || !timing_q) begin
        wait_q <= TimerWidth'(1'b1);
      end else if (wait_q != TimerMax) begin
        wait_q <= wait_q + TimerWidth'(1'b1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrr_armed_q <= 1'b0;
    end else if (clear_i) begin
      mrr_armed_q <= 1'b0;
    end else if (mrr_start_i) begin
      mrr_armed_q <= 1'b1;
    end else if (mrr_capture) begin
      mrr_armed_q <= 1'b0;
    end
  end

  // Expected-data generator of the read side
  logic [PrbsWidth-1:0] read_prbs_q;
  prbs_burst_t read_prbs;
  logic [BeatsPerBurst-1:0] read_beats;

  assign read_prbs  = prbs_burst(read_prbs_q);
  assign read_beats = (pattern_kind_q == PAT_PRBS) ? read_prbs.beats : pattern_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_prbs_q <= PrbsWidth'(1'b1);
    end else if (start_i) begin
      read_prbs_q <= prbs_seed(step_i.pattern[PrbsWidth-1:0]);
    end else if (count_burst) begin
      read_prbs_q <= read_prbs.state;
    end
  end

  // Stage 1: selected burst and its expected beats
  logic s1_valid_q;
  logic s1_last_q;
  logic s1_mrr_q;
  logic [DataWidth-1:0] s1_data_q;
  logic [BeatsPerBurst-1:0] s1_beats_q;
  logic [NumNibbles-1:0] s1_sample_q;

  // The clear reaches only the valid flags, because it follows the
  // acknowledge inputs through the sequencer, and the data enables are wide
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_mrr_q   <= 1'b0;
    end else begin
      s1_valid_q <= count_burst && !clear_i;
      s1_last_q  <= last_burst && !clear_i;
      s1_mrr_q   <= mrr_capture && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_capture) begin
      s1_data_q <= rd_data_i[owner_q];
    end
    if (count_burst) begin
      s1_beats_q  <= read_beats;
      s1_sample_q <= owner_sample;
    end
  end

  // Stage 2: errors per bit of one burst
  logic s2_valid_q;
  logic s2_last_q;
  err_count_t [NumBits-1:0] s2_count_q;
  err_count_t [NumBits-1:0] burst_count;
  logic [NumBits-1:0][BeatsPerBurst-1:0] burst_error;

  // Odd DQs carry the inverted pattern
  always_comb begin
    for (int unsigned d = 0; d < NumBits; d++) begin
      for (int unsigned b = 0; b < BeatsPerBurst; b++) begin
        burst_error[d][b] = s1_data_q[b*NumBits+d] ^ s1_beats_q[b] ^ d[0];
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < NumBits; d++) begin
      burst_count[d] = '0;
      if (source_q == CMP_SRC_READ) begin
        for (int unsigned b = 0; b < BeatsPerBurst; b++) begin
          burst_count[d] = burst_count[d] + ErrCountWidth'(burst_error[d][b]);
        end
      end else begin
        burst_count[d] = ErrCountWidth'(s1_sample_q[d/BitsPerNibble]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else if (start_i || clear_i) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_count_q <= burst_count;
    end
  end

  // Stage 3: saturating accumulation per bit
  logic s3_last_q;
  acc_t [NumBits-1:0] acc_q;

  // A step without bursts completes from the cleared accumulators
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_last_q <= 1'b0;
    end else if (clear_i) begin
      s3_last_q <= 1'b0;
    end else if (start_i) begin
      s3_last_q <= (step_i.bursts == '0);
    end else begin
      s3_last_q <= s2_valid_q && s2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned d = 0; d < NumBits; d++) begin
      if (start_i) begin
        acc_q[d] <= '0;
      end else if (s2_valid_q) begin
        acc_q[d] <= ((AccMax - acc_q[d]) < AccWidth'(s2_count_q[d])) ? AccMax :
                    acc_q[d] + AccWidth'(s2_count_q[d]);
      end
    end
  end

  // Pass decision
  logic [NumBits-1:0] pass;

  // Training samples pass on a strict majority of ones, a tie fails
  always_comb begin
    for (int unsigned d = 0; d < NumBits; d++) begin
      if (source_q == CMP_SRC_READ) begin
        pass[d] = acc_q[d] <= AccWidth'(threshold_q);
      end else begin
        pass[d] = {acc_q[d], 1'b0} > (AccWidth + 1)'(bursts_q);
      end
    end
  end

  logic done_q;
  logic timeout_q;
  logic [NumBits-1:0] pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      timeout_q <= 1'b0;
      pass_q <= '0;
    end else begin
      done_q <= s3_last_q && !start_i && !clear_i;
      timeout_q <= timeout_hit && !clear_i;
      if (start_i) begin
        pass_q <= '0;
      end else if (s3_last_q) begin
        pass_q <= pass;
      end
    end
  end

  assign done_o = done_q;
  assign timeout_o = timeout_q;
  assign pass_o = pass_q;

  // MRR capture, value of nibble n on DQ 4n
  logic mrr_valid_q;
  logic [NumNibbles-1:0][MrDataWidth-1:0] mrr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrr_valid_q <= 1'b0;
    end else begin
      mrr_valid_q <= s1_mrr_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_mrr_q) begin
      for (int unsigned n = 0; n < NumNibbles; n++) begin
        for (int unsigned i = 0; i < MrDataWidth; i++) begin
          mrr_data_q[n][i] <= s1_data_q[i*NumBits+n*BitsPerNibble];
        end
      end
    end
  end

  assign mrr_valid_o = mrr_valid_q;
  assign mrr_data_o  = mrr_data_q;

  // Write-burst generator, same seed and order as the read side
  logic [PrbsWidth-1:0] write_prbs_q;
  prbs_burst_t write_prbs;
  logic [BeatsPerBurst-1:0] write_beats;

  assign write_prbs  = prbs_burst(write_prbs_q);
  assign write_beats = (pattern_kind_q == PAT_PRBS) ? write_prbs.beats : pattern_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_prbs_q <= PrbsWidth'(1'b1);
    end else if (start_i) begin
      write_prbs_q <= prbs_seed(step_i.pattern[PrbsWidth-1:0]);
    end else if (wr_advance_i) begin
      write_prbs_q <= write_prbs.state;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BeatsPerBurst; b++) begin
      for (int unsigned d = 0; d < NumBits; d++) begin
        wdata_o[b*NumBits+d] = write_beats[b] ^ d[0];
      end
    end
  end

  // Assertions

  function automatic logic counts_in_range(err_count_t [NumBits-1:0] counts);
    logic in_range = 1'b1;
    for (int unsigned d = 0; d < NumBits; d++) begin
      in_range &= counts[d] <= ErrCountWidth'(BeatsPerBurst);
    end
    return in_range;
  endfunction

  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT_INIT(nibble_range_a, NumNibbles >= 1 && NumNibbles <= MaxNibbles)
  `COC_ASSERT_INIT(pattern_width_a, PatternWidth == BeatsPerBurst)
  `COC_ASSERT_INIT(mrr_width_a, MrDataWidth <= BeatsPerBurst)
  `COC_ASSERT_INIT(acc_width_a, AccWidth >= ErrCountWidth + 1)

  `COC_ASSERT(start_subch_a, start_i |-> 32'(step_i.subch) < NumSubch)
  `COC_ASSERT(mrr_subch_a, mrr_start_i |-> 32'(step_i.subch) < NumSubch)
  `COC_ASSERT(start_source_a,
              start_i |-> step_i.source inside {CMP_SRC_READ, CMP_SRC_WLFB, CMP_SRC_GATE})
  `COC_ASSERT(start_known_a, start_i |-> !$isunknown(step_i))
  `COC_ASSERT(start_advance_a, !(start_i && wr_advance_i))
  `COC_ASSERT(start_issued_a, !(start_i && issued_i))
  `COC_ASSERT(mrr_owner_a, mrr_start_i && active_q |-> SubchSelWidth'(step_i.subch) == owner_q)
  // A step or MRR for another subchannel finds nothing of the last owner's
  `COC_ASSERT(owner_change_idle_a,
              (start_i || mrr_start_i) && !clear_i && SubchSelWidth'(step_i.subch) != owner_q |->
              !active_q && !mrr_armed_q && !s1_valid_q && !s1_mrr_q && !s2_valid_q &&
              !s3_last_q && !done_o && !timeout_o && !mrr_valid_o)
  `COC_ASSERT(clear_ends_a,
              clear_i |=> !active_q && !mrr_armed_q && !s1_valid_q && !s1_mrr_q && !s2_valid_q &&
              !s3_last_q && !done_o && !timeout_o && !mrr_valid_o)
  `COC_ASSERT(remaining_range_a, active_q |-> remaining_q != '0 && remaining_q <= bursts_q)
  `COC_ASSERT(count_range_a, s2_valid_q |-> counts_in_range(s2_count_q))
  `COC_ASSERT(owner_range_a, active_q || mrr_armed_q |-> 32'(owner_q) < NumSubch)
  `COC_ASSERT(done_timeout_a, !(done_o && timeout_o))
  `COC_ASSERT(done_idle_a, done_o |-> !active_q)
  `COC_ASSERT(timeout_idle_a, timeout_o |-> !active_q && !$past(timeout_o))
  `COC_ASSERT_KNOWN(done_known_a, done_o)
  `COC_ASSERT_KNOWN(timeout_known_a, timeout_o)
  `COC_ASSERT_KNOWN(mrr_valid_known_a, mrr_valid_o)
  `COC_ASSERT(pass_known_a, done_o |-> !$isunknown(pass_o))
  `COC_ASSERT(mrr_data_known_a, mrr_valid_o |-> !$isunknown(mrr_data_o))

  `COC_COVER(restart_c, start_i && active_q)
  `COC_COVER(timeout_c, timeout_o)
  `COC_COVER(issued_before_data_c, issued_i && active_q && remaining_q == bursts_q)
  `COC_COVER(saturate_c, s2_valid_q && acc_q[0] == AccMax)
  `COC_COVER(mrr_c, mrr_valid_o)
  `COC_COVER(clear_step_c, clear_i && active_q)
  `COC_COVER(clear_mrr_c, clear_i && mrr_armed_q)

endmodule
