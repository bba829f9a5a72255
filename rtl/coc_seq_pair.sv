// Paired-commit record of the sequencer, one per subchannel
//
// A paired commit writes one nibble's pair of codes and waits for every write
// of it to land before the next nibble starts, so at most one pair of a
// subchannel can be split. Its record is set when the first write is issued
// and cleared once every write has landed. A record still set when the window
// is lost makes the subchannel dirty, and its cleanup writes the whole pair
// again as commits, which rolls the pair forward.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_pair
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  subch_id_t owner_i,

  // Events of the owner's paired walks
  input  logic set_i,
  input  seq_pair_t pair_i,
  input  logic rearm_i,
  input  logic issued_i,
  input  logic drop_i,
  input  logic writes_idle_i,

  // Record of the owner, and of every subchannel
  output logic valid_o,
  output seq_pair_t pair_o,
  output logic [NumSubch-1:0] dirty_o
);

  localparam int unsigned SubchIndexWidth = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  logic [SubchIndexWidth-1:0] owner;
  logic [NumSubch-1:0] valid_q;
  logic [NumSubch-1:0] issued_q;
  logic [NumSubch-1:0] dropped_q;
  seq_pair_t [NumSubch-1:0] pair_q;

  assign owner = SubchIndexWidth'(owner_i);

  // A record survives a fence, and only its own landed writes clear it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      issued_q  <= '0;
      dropped_q <= '0;
    end else if (set_i || rearm_i) begin
      valid_q[owner]   <= 1'b1;
      issued_q[owner]  <= 1'b0;
      dropped_q[owner] <= 1'b0;
    end else begin
      if (issued_i && valid_q[owner]) begin
        issued_q[owner] <= 1'b1;
      end
      if (drop_i) begin
        dropped_q[owner] <= 1'b1;
      end
      if (valid_q[owner] && issued_q[owner] && !dropped_q[owner] && writes_idle_i) begin
        valid_q[owner] <= 1'b0;
      end
    end
  end

  // Codes are datapath, qualified by valid_q
  always_ff @(posedge clk_i) begin
    if (set_i) begin
      pair_q[owner] <= pair_i;
    end
  end

  assign valid_o = valid_q[owner];
  assign pair_o  = pair_q[owner];
  assign dirty_o = valid_q;

  // Assertions
  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT(owner_in_range_a, int'(owner_i) < NumSubch)
  `COC_ASSERT(
      one_pair_at_a_time_a,
      set_i |-> writes_idle_i && (!valid_q[owner] || (issued_q[owner] && !dropped_q[owner])))
  `COC_ASSERT(rearm_needs_record_a, rearm_i |-> valid_q[owner] && !set_i)

endmodule
