// Delay write port and code shadow
//
// Sequencer and tracking writes share a three-stage pipeline: stage A accepts
// one request and reads its shadow word, stage B merges the write into the word
// with bypasses from the write landing in C, and stage C drives the port. The
// shadow word is written in the cycle its commit or delta transfers, so a write
// that is dropped for a lost window leaves the shadow untouched. The read port
// also serves sequencer and APB reads in cycles the pipeline leaves free.

`include "coc_assert.svh"

// The assertion macros sample rst_ni in their disable condition, and the
// linter takes that for a synchronous use of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_dly
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Sequencer source
  input  logic seq_valid_i,
  input  dly_req_t seq_req_i,
  output logic seq_ready_o,
  output logic seq_done_o,
  output logic seq_drop_o,

  // Tracking source
  input  logic trk_valid_i,
  input  dly_req_t trk_req_i,
  output logic trk_ready_o,
  output logic trk_done_o,
  output logic trk_drop_o,

  // Live windows from coc_dfi
  input  logic [NumSubch-1:0] mstr_live_i,
  input  logic [NumSubch-1:0] upd_live_i,

  // Port-stall counts and the writes withdrawn at a port-stall fence
  output logic seq_stall_o,
  output logic [NumSubch-1:0] trk_stall_o,
  input  logic seq_kill_i,
  input  logic [NumSubch-1:0] trk_kill_i,

  // Delay write port
  output logic dly_valid_o,
  input  logic dly_ready_i,
  output dly_write_t dly_write_o,

  // Writes that landed
  output logic event_valid_o,
  output dly_event_t event_o,

  // Shadow reads, sequencer ahead of APB
  input  logic seq_rd_req_i,
  input  shadow_addr_t seq_rd_addr_i,
  output logic seq_rd_gnt_o,
  output logic seq_rd_valid_o,
  output shadow_word_t seq_rd_data_o,
  input  logic apb_rd_req_i,
  input  shadow_addr_t apb_rd_addr_i,
  output logic apb_rd_gnt_o,
  output logic apb_rd_valid_o,
  output shadow_word_t apb_rd_data_o,

  output logic init_done_o
);

  // Shadow RAM, one word per subchannel, rank and nibble
  localparam int unsigned Depth = NumSubch * NumRanks * NumNibbles;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned NibbleFields = 5;
  localparam int unsigned NumSlots = 2 * BitsPerNibble + NibbleFields;
  localparam int unsigned SlotSel = $clog2(NumSlots);
  localparam int unsigned WordWidth = NumFields + NumSlots * CodeWidth;
  localparam int unsigned SubchSel = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  // Slots in the order of the shadow readback window
  localparam int unsigned SlotRdDq = 0;
  localparam int unsigned SlotWrDq = BitsPerNibble;
  localparam int unsigned SlotRdDqs = 2 * BitsPerNibble;
  localparam int unsigned SlotGateCoarse = SlotRdDqs + 1;
  localparam int unsigned SlotGateFine = SlotRdDqs + 2;
  localparam int unsigned SlotWrDqs = SlotRdDqs + 3;
  localparam int unsigned SlotHostVref = SlotRdDqs + 4;

  // An APB read is granted after at most this many cycles of waiting
  localparam int unsigned ApbWaitMax = 15;
  localparam int unsigned ApbWaitWidth = $clog2(ApbWaitMax + 1);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CodeWidth-1:0] short_code_t;

  typedef struct packed {
    logic [NumFields-1:0] committed;
    short_code_t [NumSlots-1:0] codes;
  } stored_t;

  typedef enum logic {
    SRC_SEQ = 1'b0,
    SRC_TRK = 1'b1
  } source_e;

  function automatic addr_t word_addr(input subch_id_t subch, input rank_id_t rank,
                                      input nibble_id_t nibble);
    return addr_t'((32'(subch) * NumRanks + 32'(rank)) * NumNibbles + 32'(nibble));
  endfunction

  function automatic logic [SlotSel-1:0] slot_of(input dly_field_e field, input bit_id_t bit_sel);
    case (field)
      DLY_RD_DQ: return SlotSel'(SlotRdDq) + SlotSel'(bit_sel);
      DLY_WR_DQ: return SlotSel'(SlotWrDq) + SlotSel'(bit_sel);
      DLY_RD_DQS: return SlotSel'(SlotRdDqs);
      DLY_GATE_COARSE: return SlotSel'(SlotGateCoarse);
      DLY_GATE_FINE: return SlotSel'(SlotGateFine);
      DLY_WR_DQS: return SlotSel'(SlotWrDqs);
      DLY_HOST_VREF: return SlotSel'(SlotHostVref);
      default: return SlotSel'(SlotRdDq);
    endcase
  endfunction

  function automatic shadow_word_t expand(input stored_t word);
    shadow_word_t wide;
    wide = '0;
    wide.committed = word.committed;
    for (int unsigned b = 0; b < BitsPerNibble; b++) begin
      wide.rd_dq[b] = code_t'(word.codes[SlotRdDq+b]);
      wide.wr_dq[b] = code_t'(word.codes[SlotWrDq+b]);
    end
    wide.rd_dqs = code_t'(word.codes[SlotRdDqs]);
    wide.gate_coarse = code_t'(word.codes[SlotGateCoarse]);
    wide.gate_fine = code_t'(word.codes[SlotGateFine]);
    wide.wr_dqs = code_t'(word.codes[SlotWrDqs]);
    wide.host_vref = code_t'(word.codes[SlotHostVref]);
    return wide;
  endfunction

  // Initialization sweep
  logic  init_done_q;
  addr_t init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == addr_t'(Depth - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Pipeline registers
  logic b_valid_q;
  source_e b_src_q;
  dly_req_t b_req_q;
  addr_t b_addr_q;
  stored_t b_hold_q;
  logic b_use_hold_q;

  logic c_valid_q;
  source_e c_src_q;
  dly_write_t c_write_q;
  dly_op_e c_op_q;
  addr_t c_addr_q;
  stored_t c_data_q;
  logic c_wshadow_q;

  stored_t ram_rdata;

  // Stage C, window check
  logic [NumSubch-1:0] mstr_live_q;
  logic [NumSubch-1:0] upd_live_q;
  logic [SubchSel-1:0] c_subch;
  logic c_live;
  logic c_live_prev;
  logic c_kill;
  logic transfer;
  logic drop;
  logic c_leave;
  logic c_free;
  logic landing;

  assign c_subch = c_write_q.subch[SubchSel-1:0];
  assign c_live = (c_src_q == SRC_TRK) ? upd_live_i[c_subch] : mstr_live_i[c_subch];
  assign c_live_prev = (c_src_q == SRC_TRK) ? upd_live_q[c_subch] : mstr_live_q[c_subch];
  assign c_kill = (c_src_q == SRC_TRK) ? trk_kill_i[c_subch] : seq_kill_i;

  // A write waits through the cycle in which its live flag falls, because the
  // window flag may still be up then. Low in this cycle and the one before
  // means the window is gone. A port-stall fence withdraws the write on offer
  // at once, because its window is being closed for that very stall.
  assign dly_valid_o = c_valid_q & c_live & ~c_kill;
  assign transfer = dly_valid_o & dly_ready_i;
  assign drop = c_valid_q & ((~c_live & ~c_live_prev) | c_kill);
  assign c_leave = transfer | drop;
  assign c_free = ~c_valid_q | c_leave;
  assign landing = transfer & c_wshadow_q;
  assign dly_write_o = c_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mstr_live_q <= '0;
      upd_live_q  <= '0;
    end else begin
      mstr_live_q <= mstr_live_i;
      upd_live_q  <= upd_live_i;
    end
  end

  // Port-stall counts. A cycle counts for a source when a write of it waits
  // (on offer, or queued behind the write on offer) without a transfer of the
  // source, in this cycle and in the one before. The costs pay two cycles a
  // write, so one cycle of waiting is free, a port that takes one write every
  // two cycles never counts, and a write queued behind another source's
  // stalled write counts for both.
  logic c_offer;
  logic seq_waiting;
  logic seq_transfer;
  logic seq_waited_q;
  logic [NumSubch-1:0] trk_waiting;
  logic [NumSubch-1:0] trk_transfer;
  logic [NumSubch-1:0] trk_waited_q;

  assign c_offer = dly_valid_o;
  assign seq_waiting = (c_offer & (c_src_q == SRC_SEQ)) |
                       (c_offer & (seq_valid_i | (b_valid_q & (b_src_q == SRC_SEQ))));
  assign seq_transfer = transfer & (c_src_q == SRC_SEQ);
  assign seq_stall_o = seq_waiting & ~seq_transfer & seq_waited_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      trk_waiting[s] = (c_offer & (c_src_q == SRC_TRK) & (32'(c_subch) == s)) |
                       (c_offer & ((trk_valid_i & (32'(trk_req_i.write.subch) == s)) |
                                   (b_valid_q & (b_src_q == SRC_TRK) &
                                    (32'(b_req_q.write.subch) == s))));
      trk_transfer[s] = transfer & (c_src_q == SRC_TRK) & (32'(c_subch) == s);
      trk_stall_o[s] = trk_waiting[s] & ~trk_transfer[s] & trk_waited_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_waited_q <= 1'b0;
      trk_waited_q <= '0;
    end else begin
      seq_waited_q <= seq_waiting & ~seq_transfer;
      trk_waited_q <= trk_waiting & ~trk_transfer;
    end
  end

  // Stage A, alternation and read port
  logic last_trk_q;
  logic [ApbWaitWidth-1:0] apb_wait_q;
  logic apb_reserve;
  logic b_free;
  logic can_accept;
  logic pick_trk;
  logic accept;
  dly_req_t a_req;
  addr_t a_addr;
  logic seq_gnt;
  logic apb_gnt;
  addr_t seq_addr;
  addr_t apb_addr;

  assign apb_reserve = apb_wait_q == ApbWaitWidth'(ApbWaitMax);
  assign b_free = ~b_valid_q | c_free;
  assign can_accept = init_done_q & ~apb_reserve & b_free;
  assign pick_trk = trk_valid_i & (~seq_valid_i | ~last_trk_q);
  assign accept = can_accept & (seq_valid_i | trk_valid_i);
  assign seq_ready_o = can_accept & ~pick_trk;
  assign trk_ready_o = can_accept & pick_trk;
  assign a_req = pick_trk ? trk_req_i : seq_req_i;
  assign a_addr = word_addr(a_req.write.subch, a_req.write.rank, a_req.write.nibble);

  assign seq_addr = word_addr(seq_rd_addr_i.subch, seq_rd_addr_i.rank, seq_rd_addr_i.nibble);
  assign apb_addr = word_addr(apb_rd_addr_i.subch, apb_rd_addr_i.rank, apb_rd_addr_i.nibble);
  assign seq_gnt = init_done_q & seq_rd_req_i & ~accept & ~apb_reserve;
  assign apb_gnt = init_done_q & apb_rd_req_i & (apb_reserve | (~accept & ~seq_rd_req_i));
  assign seq_rd_gnt_o = seq_gnt;
  assign apb_rd_gnt_o = apb_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_trk_q <= 1'b0;
      apb_wait_q <= '0;
    end else begin
      if (accept) begin
        last_trk_q <= pick_trk;
      end
      if (init_done_q && apb_rd_req_i && !apb_gnt) begin
        apb_wait_q <= apb_wait_q + 1'b1;
      end else begin
        apb_wait_q <= '0;
      end
    end
  end

  // Stage B, merge
  stored_t b_word;
  stored_t b_base;
  stored_t b_merged;
  logic [SlotSel-1:0] b_slot;
  short_code_t b_code;
  short_code_t b_current;
  logic b_wshadow;
  dly_write_t b_write;

  always_comb begin
    b_word = b_use_hold_q ? b_hold_q : ram_rdata;
    // Back-to-back writes to one word
    b_base = (landing && c_addr_q == b_addr_q) ? c_data_q : b_word;
    b_slot = slot_of(b_req_q.write.field, b_req_q.write.bit_sel);
    b_current = b_base.codes[b_slot];

    case (b_req_q.op)
      DLY_OP_DELTA: b_code = b_current + b_req_q.write.code[CodeWidth-1:0];
      DLY_OP_RESTORE: b_code = b_current;
      DLY_OP_SCRATCH, DLY_OP_COMMIT: b_code = b_req_q.write.code[CodeWidth-1:0];
      default: b_code = b_req_q.write.code[CodeWidth-1:0];
    endcase

    b_wshadow = b_req_q.op == DLY_OP_COMMIT || b_req_q.op == DLY_OP_DELTA;
    b_merged = b_base;
    b_merged.codes[b_slot] = b_code;
    if (b_req_q.op == DLY_OP_COMMIT) begin
      b_merged.committed[b_req_q.write.field] = 1'b1;
    end

    b_write = b_req_q.write;
    b_write.code = code_t'(b_code);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_use_hold_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      if (b_free) begin
        b_valid_q <= accept;
        // The RAM returns the old word when the landing write hits the read
        b_use_hold_q <= accept & landing & (c_addr_q == a_addr);
      end else begin
        b_use_hold_q <= 1'b1;
      end
      if (c_free) begin
        c_valid_q <= b_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      b_src_q  <= pick_trk ? SRC_TRK : SRC_SEQ;
      b_req_q  <= a_req;
      b_addr_q <= a_addr;
      b_hold_q <= c_data_q;
    end else if (b_valid_q && !c_free) begin
      b_hold_q <= b_word;
    end

    if (b_valid_q && c_free) begin
      c_src_q <= b_src_q;
      c_write_q <= b_write;
      c_op_q <= b_req_q.op;
      c_addr_q <= b_addr_q;
      c_data_q <= b_merged;
      c_wshadow_q <= b_wshadow;
    end
  end

  // Shadow RAM
  logic ram_re;
  addr_t ram_raddr;
  logic ram_we;
  addr_t ram_waddr;
  stored_t ram_wdata;

  assign ram_re = accept | seq_gnt | apb_gnt;
  assign ram_raddr = accept ? a_addr : (seq_gnt ? seq_addr : apb_addr);
  assign ram_we = ~init_done_q | landing;
  assign ram_waddr = init_done_q ? c_addr_q : init_addr_q;
  assign ram_wdata = init_done_q ? c_data_q : '0;

  coc_ram_1r1w #(
    .Depth(Depth),
    .Width(WordWidth)
  ) u_shadow (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (ram_re),
    .raddr_i(ram_raddr),
    .rdata_o(ram_rdata),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i(ram_wdata)
  );

  // Read responses
  logic seq_rd_valid_q;
  logic apb_rd_valid_q;
  logic rd_fwd_q;
  stored_t rd_fwd_data_q;
  shadow_word_t rd_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_rd_valid_q <= 1'b0;
      apb_rd_valid_q <= 1'b0;
      rd_fwd_q <= 1'b0;
    end else begin
      seq_rd_valid_q <= seq_gnt;
      apb_rd_valid_q <= apb_gnt;
      rd_fwd_q <= (seq_gnt | apb_gnt) & landing & (c_addr_q == ram_raddr);
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_gnt || apb_gnt) begin
      rd_fwd_data_q <= c_data_q;
    end
  end

  assign rd_word = expand(rd_fwd_q ? rd_fwd_data_q : ram_rdata);
  assign seq_rd_valid_o = seq_rd_valid_q;
  assign seq_rd_data_o = rd_word;
  assign apb_rd_valid_o = apb_rd_valid_q;
  assign apb_rd_data_o = rd_word;

  // Completions and landed writes
  logic seq_done_q;
  logic seq_drop_q;
  logic trk_done_q;
  logic trk_drop_q;
  logic event_valid_q;
  dly_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_done_q <= 1'b0;
      seq_drop_q <= 1'b0;
      trk_done_q <= 1'b0;
      trk_drop_q <= 1'b0;
      event_valid_q <= 1'b0;
    end else begin
      seq_done_q <= c_leave & (c_src_q == SRC_SEQ);
      seq_drop_q <= drop & (c_src_q == SRC_SEQ);
      trk_done_q <= c_leave & (c_src_q == SRC_TRK);
      trk_drop_q <= drop & (c_src_q == SRC_TRK);
      event_valid_q <= transfer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer) begin
      event_q <= '{
          subch: c_write_q.subch,
          rank: c_write_q.rank,
          nibble: c_write_q.nibble,
          field: c_write_q.field,
          op: c_op_q
      };
    end
  end

  assign seq_done_o = seq_done_q;
  assign seq_drop_o = seq_drop_q;
  assign trk_done_o = trk_done_q;
  assign trk_drop_o = trk_drop_q;
  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

  // Assertions
  `COC_ASSERT_INIT(word_width_a, WordWidth <= NumFields + NumSlots * MaxCodeWidth)

  // Port handshake and window
  `COC_ASSERT(port_stable_a, dly_valid_o && !dly_ready_i |=> c_valid_q && $stable(dly_write_o))
  `COC_ASSERT(port_live_a, dly_valid_o |-> c_live)
  `COC_ASSERT(port_code_a, dly_valid_o |-> (32'(dly_write_o.code) >> CodeWidth) == 0)
  `COC_ASSERT(drop_dead_window_a, drop |-> (!c_live && !c_live_prev) || c_kill)
  `COC_COVER(kill_c, c_valid_q && c_kill)

  // Sources
  logic a_in_range;

  assign a_in_range = 32'(a_req.write.subch) < NumSubch && 32'(a_req.write.rank) < NumRanks &&
                      32'(a_req.write.nibble) < NumNibbles && 32'(a_req.write.field) < NumFields;

  `COC_ASSERT(no_accept_in_init_a, !init_done_q |-> !(seq_ready_o || trk_ready_o))
  `COC_ASSERT(no_read_in_init_a, !init_done_q |-> !(seq_rd_gnt_o || apb_rd_gnt_o))
  `COC_ASSERT(accept_range_a, accept |-> a_in_range)
  `COC_ASSERT(one_read_a, $onehot0({accept, seq_gnt, apb_gnt}))

  // Alternation: a source passed over once is served at the next accept
  logic seq_passed_q;
  logic trk_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_passed_q <= 1'b0;
      trk_passed_q <= 1'b0;
    end else if (accept) begin
      seq_passed_q <= seq_valid_i & pick_trk;
      trk_passed_q <= trk_valid_i & ~pick_trk;
    end
  end

  `COC_ASSERT(seq_alternation_a, seq_passed_q && seq_valid_i && can_accept |-> seq_ready_o)
  `COC_ASSERT(trk_alternation_a, trk_passed_q && trk_valid_i && can_accept |-> trk_ready_o)

  // APB reads wait at most ApbWaitMax cycles
  `COC_ASSERT(apb_bound_a, apb_rd_req_i && apb_reserve |-> apb_rd_gnt_o)
  `COC_ASSERT(apb_hold_a, apb_rd_req_i && !apb_rd_gnt_o |=> apb_rd_req_i)
  `COC_ASSERT(apb_addr_a, apb_rd_req_i && !apb_rd_gnt_o |=> $stable(apb_rd_addr_i))

  `COC_ASSERT_KNOWN(dly_valid_known_a, dly_valid_o)
  `COC_ASSERT_KNOWN(ready_known_a, {seq_ready_o, trk_ready_o})
  `COC_ASSERT_KNOWN(done_known_a, {seq_done_o, trk_done_o, event_valid_o})

`ifndef SYNTHESIS
  // Issue order per source, checked where writes leave stage C
  localparam int unsigned TagWidth = 2;

  logic [1:0][TagWidth-1:0] issue_tag_q;
  logic [1:0][TagWidth-1:0] leave_tag_q;
  logic [TagWidth-1:0] b_tag_q;
  logic [TagWidth-1:0] c_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_tag_q <= '0;
      leave_tag_q <= '0;
      b_tag_q <= '0;
      c_tag_q <= '0;
    end else begin
      if (accept) begin
        issue_tag_q[pick_trk] <= issue_tag_q[pick_trk] + 1'b1;
        b_tag_q <= issue_tag_q[pick_trk];
      end
      if (b_valid_q && c_free) begin
        c_tag_q <= b_tag_q;
      end
      if (c_leave) begin
        leave_tag_q[c_src_q] <= leave_tag_q[c_src_q] + 1'b1;
      end
    end
  end

  `COC_ASSERT(source_order_a, c_leave |-> c_tag_q == leave_tag_q[c_src_q])
`endif

endmodule
// verilator lint_on SYNCASYNCNET
