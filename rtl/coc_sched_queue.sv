// Job queue of one class

`include "coc_assert.svh"

// The assertion macros use rst_ni in their disable condition, which Verilator
// counts as a synchronous use of an asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_sched_queue
  import coc_pkg::*;
#(
  parameter int unsigned Depth = 2,
  parameter int unsigned NumPush = 1,
  localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic flush_i,

  // Pushes in priority order, each taken only if room is left after the ones before
  input  logic [NumPush-1:0] push_i,
  input  job_t [NumPush-1:0] job_i,
  output logic [NumPush-1:0] accept_o,

  input  logic pop_i,
  output job_t head_o,
  output logic [LevelWidth-1:0] level_o
);
  // verilator lint_on SYNCASYNCNET

  job_t [Depth-1:0] entry_q, entry_d;
  logic [LevelWidth-1:0] level_q, level_d;

  always_comb begin
    logic [LevelWidth-1:0] fill;

    entry_d = entry_q;
    fill    = level_q;

    // Pop shifts every entry one place towards the head
    if (pop_i && level_q != '0) begin
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        entry_d[i] = entry_q[i+1];
      end
      fill = level_q - 1'b1;
    end

    for (int unsigned p = 0; p < NumPush; p++) begin
      accept_o[p] = push_i[p] && !flush_i && (fill < LevelWidth'(Depth));
      if (accept_o[p]) begin
        entry_d[fill] = job_i[p];
        fill          = fill + 1'b1;
      end
    end

    level_d = flush_i ? '0 : fill;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  // Entries past the level are never read, so they need no reset
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign head_o  = entry_q[0];
  assign level_o = level_q;

  `COC_ASSERT_INIT(depth_a, Depth >= 1)
  `COC_ASSERT(level_in_range_a, level_q <= LevelWidth'(Depth))
  `COC_ASSERT(pop_not_empty_a, pop_i |-> level_q != '0)
  `COC_ASSERT(no_accept_when_full_a, (level_q == LevelWidth'(Depth) && !pop_i) |-> accept_o == '0)

endmodule
