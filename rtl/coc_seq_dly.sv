// Delay writes and shadow reads of the sequencer
//
// A walk issues one write for every bit or nibble of one field and rank:
// scratch codes of a sweep, commits of the eye centers as they stream in, or
// restores from the shadow. Shadow reads at a pass start give the committed
// flags for restores, the tracking change of the DQS codes since the pass
// began, which offsets sweeps and commits of a DQS field, and the codes that
// the write DQ follow-up is computed from. Paired commits
// (gate coarse and fine, write DQS and its write DQ) go one nibble at a time
// under a pair record, which a cleanup replays.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_seq_dly
  import coc_pkg::*;
#(
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned CodeWidth = 7
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  subch_id_t owner_i,
  input  rank_id_t rank_i,
  input  logic live_i,
  input  logic flush_i,

  // Shadow words of the rank
  input  logic shadow_start_i,
  output logic shadow_busy_o,
  input  logic base_valid_i,
  input  logic [NumNibbles-1:0][CodeWidth-1:0] base_rd_dqs_i,
  input  logic [NumNibbles-1:0][CodeWidth-1:0] base_wr_dqs_i,
  output logic base_write_o,
  output nibble_id_t base_nibble_o,
  output logic [CodeWidth-1:0] base_rd_dqs_o,
  output logic [CodeWidth-1:0] base_wr_dqs_o,
  output logic shadow_rd_req_o,
  output shadow_addr_t shadow_rd_addr_o,
  input  logic shadow_rd_gnt_i,
  input  logic shadow_rd_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Read codes, host Vref and the upper code bits are not needed here
  input  shadow_word_t shadow_rd_data_i,
  // verilator lint_on UNUSEDSIGNAL

  // Eye centers
  input  logic result_clear_i,
  input  logic result_valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Widths and the Vref row belong to the 2D kinds
  input  eye_result_t result_i,
  // verilator lint_on UNUSEDSIGNAL

  // Walks
  input  logic walk_start_i,
  input  dly_op_e walk_op_i,
  input  dly_field_e walk_field_i,
  input  logic [CodeWidth:0] walk_code_i,
  input  logic walk_follow_i,
  input  logic walk_replay_i,
  input  logic walk_vref_i,
  input  logic walk_offset_i,
  input  logic [NumNibbles-1:0][CodeWidth-1:0] vref_codes_i,
  output logic walk_idle_o,
  output logic empty_found_o,
  output logic empty_dead_o,
  output nibble_id_t empty_nibble_o,
  output bit_id_t empty_bit_o,

  // Gate edges of the owner
  input  logic [NumNibbles-1:0] gate_found_i,
  input  logic [NumNibbles-1:0][CodeWidth:0] gate_edge_i,
  input  logic [NumNibbles-1:0][CodeWidth-1:0] gate_coarse_i,

  // Pair record of the owner
  output logic pair_set_o,
  output seq_pair_t pair_o,
  output logic pair_rearm_o,
  output logic pair_issued_o,
  output logic writes_idle_o,
  output logic flush_drop_o,
  input  seq_pair_t pair_i,

  // Sequencer source of coc_dly
  output logic dly_valid_o,
  output dly_req_t dly_req_o,
  input  logic dly_ready_i,
  input  logic dly_done_i,
  input  logic dly_drop_i
);

  localparam int unsigned NumBits = BitsPerNibble * NumNibbles;
  localparam int unsigned OutstandingWidth = $clog2(NumBits + 4) + 1;
  localparam int unsigned LastNibbleValue = NumNibbles - 1;
  localparam int unsigned ShadowCountWidth = $clog2(NumNibbles + 1);
  localparam int unsigned NibbleIndexWidth = (NumNibbles > 1) ? $clog2(NumNibbles) : 1;
  localparam int unsigned LaneWidth = 3;
  localparam logic [CodeWidth:0] HalfCycle = (CodeWidth + 1)'(1) << (CodeWidth - 1);

  typedef logic [NibbleIndexWidth-1:0] nibble_index_t;

  typedef logic [CodeWidth-1:0] code_short_t;
  typedef logic [LaneWidth-1:0] lane_t;

  function automatic logic field_per_bit(dly_field_e field);
    field_per_bit = (field == DLY_RD_DQ) || (field == DLY_WR_DQ);
  endfunction

  function automatic logic field_gate(dly_field_e field);
    field_gate = (field == DLY_GATE_COARSE) || (field == DLY_GATE_FINE);
  endfunction

  // Shadow read state
  logic shadow_req_q;
  logic shadow_busy_q;
  nibble_index_t shadow_next_q;
  nibble_index_t shadow_granted_q;
  logic [ShadowCountWidth-1:0] shadow_count_q;
  logic [NumNibbles-1:0][NumShadowSlots-1:0] committed_q;
  code_short_t [NumNibbles-1:0] offset_rd_q;
  code_short_t [NumNibbles-1:0] offset_wr_q;
  logic base_write_q;
  nibble_index_t base_nibble_q;
  code_short_t base_rd_dqs_q;
  code_short_t base_wr_dqs_q;
  code_short_t [NumNibbles-1:0] wr_dqs_q;
  code_short_t [NumNibbles-1:0][BitsPerNibble-1:0] wr_dq_q;
  logic [NumNibbles-1:0][BitsPerNibble-1:0] follow_ok_q;

  // Eye results
  logic [NumNibbles-1:0] got_q;
  logic [NumNibbles-1:0][BitsPerNibble-1:0] empty_q;
  code_short_t [NumNibbles-1:0][BitsPerNibble-1:0] center_q;

  // Walk state
  logic walk_active_q;
  dly_op_e walk_op_q;
  dly_field_e walk_field_q;
  logic walk_per_bit_q;
  logic walk_pair_q;
  logic walk_follow_q;
  logic walk_replay_q;
  logic walk_vref_q;
  logic walk_offset_q;
  logic [CodeWidth:0] walk_code_q;
  nibble_index_t walk_nibble_q;
  lane_t walk_lane_q;
  logic out_valid_q;
  dly_req_t out_req_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic empty_found_q;
  logic empty_dead_q;
  nibble_index_t empty_nibble_q;
  nibble_index_t result_nibble;
  nibble_index_t commit_nibble;
  shadow_slot_t commit_slot;
  bit_id_t empty_bit_q;

  logic xfer;
  logic slot_free;
  logic walk_stall;
  logic walk_skip;
  logic walk_issue;
  logic walk_last;
  logic walk_paced;
  logic walk_final_nibble;
  logic pace_wait;
  logic gate_ok;
  logic gate_hold;
  bit_id_t lane;
  lane_t last_lane;
  dly_field_e lane_field;
  dly_op_e lane_op;
  code_short_t offset;
  code_short_t walk_code;
  code_short_t nibble_center;
  logic [CodeWidth:0] gate_step;
  logic [CodeWidth:0] gate_position;
  code_short_t gate_coarse;
  code_short_t gate_fine;
  code_short_t [PairLanes-1:0] lane_code;
  code_short_t offset_code;
  logic [PairLanes-1:0] lane_live;
  logic [NumShadowSlots-1:0] walk_committed;

  assign result_nibble = nibble_index_t'(result_i.nibble);
  assign commit_nibble = nibble_index_t'(out_req_q.write.nibble);
  assign commit_slot = shadow_slot(out_req_q.write.field, out_req_q.write.bit_sel);
  assign walk_committed = committed_q[walk_nibble_q];

  // Shadow reads, one nibble per grant with data the cycle after. A lost
  // window ends them with the slice. A read granted in the flush cycle still
  // returns its word in the next cycle, and the cleared busy flag drops it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_req_q <= 1'b0;
      shadow_busy_q <= 1'b0;
      shadow_next_q <= '0;
      shadow_granted_q <= '0;
      shadow_count_q <= '0;
    end else if (shadow_start_i) begin
      shadow_req_q   <= 1'b1;
      shadow_busy_q  <= 1'b1;
      shadow_next_q  <= '0;
      shadow_count_q <= '0;
    end else if (flush_i) begin
      shadow_req_q  <= 1'b0;
      shadow_busy_q <= 1'b0;
    end else begin
      if (shadow_req_q && shadow_rd_gnt_i) begin
        shadow_granted_q <= shadow_next_q;
        shadow_next_q <= shadow_next_q + 1'b1;
        if (int'(shadow_next_q) == LastNibbleValue) begin
          shadow_req_q <= 1'b0;
        end
      end
      if (shadow_rd_valid_i && shadow_busy_q) begin
        shadow_count_q <= shadow_count_q + 1'b1;
        if (shadow_count_q == ShadowCountWidth'(NumNibbles - 1)) begin
          shadow_busy_q <= 1'b0;
        end
      end
    end
  end

  assign shadow_rd_req_o = shadow_req_q;
  assign shadow_rd_addr_o = '{subch: owner_i, rank: rank_i, nibble: nibble_id_t'(shadow_next_q)};
  assign shadow_busy_o = shadow_busy_q;

  // Offsets are the tracking change since the pass took its base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      follow_ok_q <= '0;
      wr_dqs_q <= '0;
      wr_dq_q <= '0;
      offset_rd_q <= '0;
      offset_wr_q <= '0;
      base_write_q <= 1'b0;
      base_nibble_q <= '0;
      base_rd_dqs_q <= '0;
      base_wr_dqs_q <= '0;
    end else begin
      base_write_q <= 1'b0;
      if (shadow_rd_valid_i && shadow_busy_q) begin
        committed_q[shadow_granted_q] <= shadow_rd_data_i.committed;
        follow_ok_q[shadow_granted_q] <=
            shadow_rd_data_i.committed[ShadowSlotWrDq+:BitsPerNibble] &
            {BitsPerNibble{shadow_rd_data_i.committed[ShadowSlotWrDqs]}};
        wr_dqs_q[shadow_granted_q] <= code_short_t'(shadow_rd_data_i.wr_dqs);
        for (int b = 0; b < BitsPerNibble; b++) begin
          wr_dq_q[shadow_granted_q][b] <= code_short_t'(shadow_rd_data_i.wr_dq[b]);
        end
        if (base_valid_i) begin
          offset_rd_q[shadow_granted_q] <= code_short_t'(shadow_rd_data_i.rd_dqs) -
                                           base_rd_dqs_i[shadow_granted_q];
          offset_wr_q[shadow_granted_q] <= code_short_t'(shadow_rd_data_i.wr_dqs) -
                                           base_wr_dqs_i[shadow_granted_q];
        end else begin
          offset_rd_q[shadow_granted_q] <= '0;
          offset_wr_q[shadow_granted_q] <= '0;
          base_write_q <= 1'b1;
          base_nibble_q <= shadow_granted_q;
          base_rd_dqs_q <= code_short_t'(shadow_rd_data_i.rd_dqs);
          base_wr_dqs_q <= code_short_t'(shadow_rd_data_i.wr_dqs);
        end
      end
      if (out_valid_q && xfer && out_req_q.op == DLY_OP_COMMIT) begin
        committed_q[commit_nibble][commit_slot] <= 1'b1;
      end
    end
  end

  assign base_write_o  = base_write_q;
  assign base_nibble_o = nibble_id_t'(base_nibble_q);
  assign base_rd_dqs_o = base_rd_dqs_q;
  assign base_wr_dqs_o = base_wr_dqs_q;

  // Eye results, one nibble a beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      got_q   <= '0;
      empty_q <= '0;
    end else if (result_clear_i) begin
      got_q <= '0;
    end else if (result_valid_i) begin
      got_q[result_nibble]   <= 1'b1;
      empty_q[result_nibble] <= result_i.empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i && !result_clear_i) begin
      for (int b = 0; b < BitsPerNibble; b++) begin
        center_q[result_nibble][b] <= code_short_t'(result_i.center[b]);
      end
    end
  end

  // Walk step. A nibble takes four writes for a per-bit field, two for a gate
  // field (the swept one, then its partner), five for a write DQS commit with
  // its write DQ, and one otherwise. A replay writes the recorded pair only.
  assign xfer = dly_valid_o && dly_ready_i;
  assign slot_free = !out_valid_q || xfer;
  assign walk_final_nibble = walk_replay_q || walk_nibble_q == nibble_index_t'(LastNibbleValue);
  assign walk_paced = walk_replay_q || (walk_op_q == DLY_OP_COMMIT && (walk_pair_q || walk_follow_q));
  assign nibble_center = center_q[walk_nibble_q][0];

  always_comb begin
    last_lane = '0;
    if (walk_per_bit_q) begin
      last_lane = lane_t'(BitsPerNibble - 1);
    end else if (walk_replay_q) begin
      last_lane = pair_i.gate ? lane_t'(1) : lane_t'(BitsPerNibble);
    end else if (walk_follow_q) begin
      last_lane = lane_t'(BitsPerNibble);
    end else if (walk_pair_q) begin
      last_lane = lane_t'(1);
    end
  end

  // A paired nibble starts only when the writes before it have landed
  assign pace_wait = walk_paced && (walk_lane_q == '0) && (out_valid_q || outstanding_q != '0);
  assign walk_stall = pace_wait || (walk_op_q == DLY_OP_COMMIT && !walk_replay_q && !walk_pair_q &&
                                    !got_q[walk_nibble_q]);

  // Gate pair codes. The coarse stage writes coarse k with fine N/2. The fine
  // stage writes position c1*N - N/2 + k, so the fine code is k + N/2 and the
  // coarse code borrows one below N/2 and carries back past the fine wrap.
  assign gate_step = (walk_op_q == DLY_OP_COMMIT) ? gate_edge_i[walk_nibble_q] : walk_code_q;
  assign gate_position = gate_step + HalfCycle;
  assign gate_ok = gate_found_i[walk_nibble_q] &&
                   !(walk_field_q == DLY_GATE_COARSE && gate_edge_i[walk_nibble_q] == '0);

  // The coarse stage commits nothing. Its edges stay in the gate search until
  // the fine stage commits the final pair, so a job that stops between the
  // stages leaves the old pair, which every write-back restores.
  assign gate_hold = walk_pair_q && walk_op_q == DLY_OP_COMMIT && walk_field_q == DLY_GATE_COARSE;

  always_comb begin
    if (walk_field_q == DLY_GATE_FINE) begin
      gate_coarse = gate_coarse_i[walk_nibble_q] - code_short_t'(1) +
                    code_short_t'(gate_position[CodeWidth]);
      gate_fine = gate_position[CodeWidth-1:0];
    end else begin
      gate_coarse = gate_step[CodeWidth-1:0];
      gate_fine   = HalfCycle[CodeWidth-1:0];
    end
  end

  // Write DQ follows write DQS by the same move
  always_comb begin
    lane_code[0] = nibble_center + offset_wr_q[walk_nibble_q];
    for (int b = 0; b < BitsPerNibble; b++) begin
      lane_code[b+1] = wr_dq_q[walk_nibble_q][b] + nibble_center + offset_wr_q[walk_nibble_q] -
                       wr_dqs_q[walk_nibble_q];
    end
    lane_live = {follow_ok_q[walk_nibble_q], 1'b1};
    if (walk_pair_q) begin
      lane_code = '0;
      lane_code[0] = (walk_field_q == DLY_GATE_COARSE) ? gate_coarse : gate_fine;
      lane_code[1] = (walk_field_q == DLY_GATE_COARSE) ? gate_fine : gate_coarse;
      lane_live = PairLanes'(2'b11);
    end
  end

  // Field, bit and operation of the lane
  always_comb begin
    lane = walk_per_bit_q ? bit_id_t'(walk_lane_q) : '0;
    lane_field = walk_field_q;
    lane_op = walk_op_q;
    // A host Vref never committed is restored to the page default
    if (walk_vref_q && walk_op_q == DLY_OP_RESTORE && !walk_committed[ShadowSlotHostVref]) begin
      lane_op = DLY_OP_SCRATCH;
    end
    if (walk_lane_q != '0) begin
      if ((walk_replay_q && !pair_i.gate) || walk_follow_q) begin
        lane_field = DLY_WR_DQ;
        lane = bit_id_t'(walk_lane_q - 1'b1);
      end else if (walk_replay_q || walk_pair_q) begin
        lane_field = (walk_field_q == DLY_GATE_COARSE) ? DLY_GATE_FINE : DLY_GATE_COARSE;
      end
    end
  end

  always_comb begin
    if (walk_replay_q) begin
      walk_skip = !pair_i.lanes[walk_lane_q];
    end else begin
      unique case (lane_op)
        DLY_OP_COMMIT: begin
          if (walk_pair_q) begin
            walk_skip = !gate_ok || gate_hold;
          end else if (walk_follow_q) begin
            walk_skip = empty_q[walk_nibble_q][0] || !lane_live[walk_lane_q];
          end else begin
            walk_skip = empty_q[walk_nibble_q][lane];
          end
        end
        DLY_OP_RESTORE: walk_skip = !walk_committed[shadow_slot(lane_field, lane)];
        default: walk_skip = 1'b0;
      endcase
    end
  end

  // Nothing is issued in a flush cycle, or a pair would count a write as issued
  assign walk_issue = walk_active_q && slot_free && !walk_stall && !flush_i;
  assign walk_last  = walk_final_nibble && (walk_lane_q == last_lane);

  always_comb begin
    unique case (walk_field_q)
      DLY_RD_DQS: offset = offset_rd_q[walk_nibble_q];
      DLY_WR_DQS: offset = offset_wr_q[walk_nibble_q];
      default: offset = '0;
    endcase
    if (walk_replay_q) begin
      walk_code = code_short_t'(pair_i.code[walk_lane_q]);
    end else if (walk_vref_q && walk_op_q == DLY_OP_COMMIT) begin
      walk_code = vref_codes_i[walk_nibble_q];
    end else if (walk_offset_q && walk_op_q != DLY_OP_RESTORE) begin
      walk_code = offset_code;
    end else if (walk_pair_q || walk_follow_q) begin
      walk_code = lane_code[walk_lane_q];
    end else begin
      unique case (lane_op)
        DLY_OP_SCRATCH: walk_code = walk_code_q[CodeWidth-1:0] + offset;
        DLY_OP_COMMIT: walk_code = center_q[walk_nibble_q][lane] + offset;
        default: walk_code = '0;
      endcase
    end
  end

  // Write Vref rows sweep each bit's write DQ around its shadow code, N/2 being the shadow code
  assign offset_code = wr_dq_q[walk_nibble_q][lane] - (code_short_t'(1) << (CodeWidth - 1)) +
                       ((walk_op_q == DLY_OP_COMMIT) ? center_q[walk_nibble_q][lane] :
                                                       walk_code_q[CodeWidth-1:0]);

  // Pair record of a paired nibble, set with its first write
  always_comb begin
    pair_o = '0;
    pair_o.rank = rank_i;
    pair_o.nibble = nibble_id_t'(walk_nibble_q);
    pair_o.gate = walk_pair_q;
    pair_o.first_field = walk_field_q;
    pair_o.lanes = lane_live;
    for (int l = 0; l < PairLanes; l++) begin
      pair_o.code[l] = code_t'(lane_code[l]);
    end
  end

  assign pair_set_o = walk_issue && walk_paced && !walk_replay_q && walk_lane_q == '0 && !walk_skip;
  assign pair_rearm_o = walk_start_i && walk_replay_i;
  assign pair_issued_o = walk_issue && walk_paced && walk_lane_q == last_lane;
  assign writes_idle_o = !out_valid_q && (outstanding_q == '0);

  // A flushed write that never reached coc_dly is a drop for the pair record
  assign flush_drop_o = flush_i && out_valid_q && !xfer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_op_q <= DLY_OP_SCRATCH;
      walk_field_q <= DLY_RD_DQ;
      walk_per_bit_q <= 1'b0;
      walk_pair_q <= 1'b0;
      walk_follow_q <= 1'b0;
      walk_replay_q <= 1'b0;
      walk_vref_q <= 1'b0;
      walk_offset_q <= 1'b0;
      walk_code_q <= '0;
      walk_nibble_q <= '0;
      walk_lane_q <= '0;
      out_valid_q <= 1'b0;
      out_req_q <= '0;
      empty_found_q <= 1'b0;
      empty_dead_q <= 1'b0;
      empty_nibble_q <= '0;
      empty_bit_q <= '0;
    end else if (flush_i) begin
      walk_active_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else if (walk_start_i) begin
      walk_active_q <= 1'b1;
      walk_op_q <= walk_replay_i ? DLY_OP_COMMIT : walk_op_i;
      walk_field_q <= walk_replay_i ? pair_i.first_field : walk_field_i;
      walk_per_bit_q <= !walk_replay_i && field_per_bit(walk_field_i);
      walk_pair_q <= !walk_replay_i && field_gate(walk_field_i);
      walk_follow_q <= !walk_replay_i && walk_follow_i;
      walk_replay_q <= walk_replay_i;
      walk_vref_q <= walk_vref_i;
      walk_offset_q <= walk_offset_i;
      walk_code_q <= walk_code_i;
      walk_nibble_q <= walk_replay_i ? nibble_index_t'(pair_i.nibble) : '0;
      walk_lane_q <= '0;
      if (walk_op_i == DLY_OP_COMMIT && !walk_replay_i) begin
        empty_found_q <= 1'b0;
      end
    end else begin
      if (xfer) begin
        out_valid_q <= 1'b0;
      end
      if (walk_issue) begin
        if (!walk_skip) begin
          out_valid_q <= 1'b1;
          out_req_q.op <= lane_op;
          out_req_q.write.subch <= owner_i;
          out_req_q.write.rank <= walk_replay_q ? pair_i.rank : rank_i;
          out_req_q.write.nibble <= nibble_id_t'(walk_nibble_q);
          out_req_q.write.bit_sel <= lane;
          out_req_q.write.field <= lane_field;
          out_req_q.write.code <= code_t'(walk_code);
        end else if (lane_op == DLY_OP_COMMIT && !walk_replay_q && !empty_found_q &&
                     !(gate_hold && gate_ok) && (walk_per_bit_q || walk_lane_q == '0)) begin
          empty_found_q <= 1'b1;
          empty_dead_q <= !walk_per_bit_q || (&empty_q[walk_nibble_q]);
          empty_nibble_q <= walk_nibble_q;
          empty_bit_q <= lane;
        end
        if (walk_last) begin
          walk_active_q <= 1'b0;
        end else if (walk_lane_q != last_lane) begin
          walk_lane_q <= walk_lane_q + 1'b1;
        end else begin
          walk_lane_q   <= '0;
          walk_nibble_q <= walk_nibble_q + 1'b1;
        end
      end
    end
  end

  // Writes in flight until coc_dly reports each done or dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(xfer) - OutstandingWidth'(dly_done_i);
    end
  end

  assign dly_valid_o = out_valid_q && live_i;
  assign dly_req_o = out_req_q;
  assign walk_idle_o = !walk_active_q && !out_valid_q && (outstanding_q == '0);
  assign empty_found_o = empty_found_q;
  assign empty_dead_o = empty_dead_q;
  assign empty_nibble_o = nibble_id_t'(empty_nibble_q);
  assign empty_bit_o = empty_bit_q;

  // Assertions
  `COC_ASSERT(dly_stable_a, out_valid_q && !xfer && !flush_i |=> out_valid_q && $stable(out_req_q))
  `COC_ASSERT(dly_live_a, dly_valid_o |-> live_i)
  // A drop comes with its done, so only done retires a write
  `COC_ASSERT(drop_with_done_a, dly_drop_i |-> dly_done_i)
  `COC_ASSERT(outstanding_no_underflow_a, outstanding_q >= OutstandingWidth'(dly_done_i))
  `COC_ASSERT(walk_start_idle_a, walk_start_i |-> !walk_active_q && !out_valid_q)
  `COC_ASSERT(shadow_req_held_a,
              shadow_rd_req_o && !shadow_rd_gnt_i && !flush_i |=> shadow_rd_req_o && $stable
              (shadow_rd_addr_o))
  `COC_ASSERT(shadow_flushed_a, flush_i && !shadow_start_i |=> !shadow_rd_req_o && !shadow_busy_o)
  `COC_ASSERT(result_once_a, result_valid_i |-> !got_q[result_nibble])
  `COC_ASSERT(result_in_range_a, result_valid_i |-> int'(result_i.nibble) < NumNibbles)
  `COC_ASSERT(follow_commit_a, walk_start_i && walk_follow_i |-> walk_op_i == DLY_OP_COMMIT)
  `COC_ASSERT(lane_range_a, walk_active_q |-> walk_lane_q <= last_lane)
  `COC_ASSERT(pair_one_nibble_a, pair_set_o |-> writes_idle_o)
  `COC_ASSERT(
      gate_edge_range_a,
      walk_active_q && walk_pair_q && walk_op_q == DLY_OP_COMMIT && gate_ok |-> gate_edge_i[walk_nibble_q] <= (CodeWidth + 1)'((1 << CodeWidth) + 7))
  `COC_ASSERT_KNOWN(dly_valid_known_a, dly_valid_o)
  `COC_ASSERT_KNOWN(dly_req_known_a, dly_valid_o ? dly_req_o : '0)
  `COC_ASSERT_KNOWN(shadow_req_known_a, shadow_rd_req_o)

endmodule
