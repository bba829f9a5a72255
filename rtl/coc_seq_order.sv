// Kind and rank order of a job and of the cleanup after reset

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_order
  import coc_pkg::*;
#(
  parameter int unsigned NumRanks = 2
) (
  // Clock and reset clock the assertions only
  // verilator lint_off UNUSEDSIGNAL
  input  logic clk_i,
  input  logic rst_ni,
  // The class does not change the order
  input  job_t job_i,
  // verilator lint_on UNUSEDSIGNAL

  // Current kind and rank of the job and of the dirty record
  input  train_kind_e kind_i,
  input  rank_id_t rank_i,
  input  train_kind_e rec_kind_i,
  input  rank_id_t rec_rank_i,

  // First and next kind and rank of the job
  output logic first_found_o,
  output train_kind_e first_kind_o,
  output rank_id_t first_rank_o,
  output logic next_found_o,
  output train_kind_e next_kind_o,
  output rank_id_t next_rank_o,

  // Next kind and rank of the cleanup after reset
  output logic clean_last_o,
  output train_kind_e clean_next_kind_o,
  output rank_id_t clean_next_rank_o
);

  logic [NumRanks-1:0] rank_mask;
  logic first_found;
  train_kind_e first_kind;
  rank_id_t first_rank;
  logic next_found;
  train_kind_e next_kind;
  rank_id_t next_rank;
  logic clean_last;
  train_kind_e clean_next_kind;
  rank_id_t clean_next_rank;

  // Kind and rank order of the job
  assign rank_mask = job_i.ranks[NumRanks-1:0];

  always_comb begin
    first_found = 1'b0;
    first_kind  = KIND_WR_LEVEL;
    first_rank  = '0;
    for (int r = NumRanks - 1; r >= 0; r--) begin
      if (rank_mask[r]) begin
        first_rank = rank_id_t'(r);
      end
    end
    for (int k = NumKinds - 1; k >= 0; k--) begin
      if (job_i.kinds[k]) begin
        first_found = (rank_mask != '0);
        first_kind  = train_kind_e'(k);
      end
    end

    next_found = 1'b0;
    next_kind  = kind_i;
    next_rank  = first_rank;
    for (int k = NumKinds - 1; k >= 0; k--) begin
      if (job_i.kinds[k] && k > int'(kind_i)) begin
        next_found = 1'b1;
        next_kind  = train_kind_e'(k);
      end
    end
    for (int r = NumRanks - 1; r >= 0; r--) begin
      if (rank_mask[r] && r > int'(rank_i)) begin
        next_found = 1'b1;
        next_kind  = kind_i;
        next_rank  = rank_id_t'(r);
      end
    end
  end

  // Cleanup after reset visits every kind and every rank of the build
  always_comb begin
    clean_last = (int'(rec_rank_i) == NumRanks - 1) && (int'(rec_kind_i) == NumKinds - 1);
    clean_next_kind = rec_kind_i;
    clean_next_rank = rec_rank_i + 1'b1;
    if (int'(rec_rank_i) == NumRanks - 1) begin
      clean_next_kind = train_kind_e'(int'(rec_kind_i) + 1);
      clean_next_rank = '0;
    end
  end

  assign first_found_o = first_found;
  assign first_kind_o = first_kind;
  assign first_rank_o = first_rank;
  assign next_found_o = next_found;
  assign next_kind_o = next_kind;
  assign next_rank_o = next_rank;
  assign clean_last_o = clean_last;
  assign clean_next_kind_o = clean_next_kind;
  assign clean_next_rank_o = clean_next_rank;

  // Assertions
  `COC_ASSERT_INIT(rank_range_a, NumRanks >= 1 && NumRanks <= MaxRanks)
  `COC_ASSERT(next_is_later_a,
              next_found |-> next_kind > kind_i || (next_kind == kind_i && next_rank > rank_i))
  `COC_ASSERT(first_in_job_a, first_found |-> job_i.kinds[first_kind])

endmodule
