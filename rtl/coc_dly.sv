// Delay write port and code shadow
//
// Stage A takes one sequencer or tracking request a cycle and reads its shadow
// word. Each source then has its own merge stage B and its own port slot C,
// and the port offers the two slots in alternate cycles while both hold a
// write, so a write that the PHY refuses holds up only its own source. The
// shadow word is written in the cycle its commit or delta transfers, so a
// dropped write leaves it untouched. The read port also serves sequencer and
// APB reads in cycles the pipeline leaves free.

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
  localparam int unsigned WordWidth = NumShadowSlots * (1 + CodeWidth);
  localparam int unsigned SubchSel = (NumSubch > 1) ? $clog2(NumSubch) : 1;

  // An APB read that has waited this many cycles reserves the read port
  localparam int unsigned ApbWaitMax = 15;
  localparam int unsigned ApbWaitWidth = $clog2(ApbWaitMax + 1);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CodeWidth-1:0] short_code_t;

  typedef struct packed {
    logic [NumShadowSlots-1:0] committed;
    short_code_t [NumShadowSlots-1:0] codes;
  } stored_t;

  typedef enum logic {
    SRC_SEQ = 1'b0,
    SRC_TRK = 1'b1
  } source_e;

  localparam int unsigned NumSources = 2;

  function automatic addr_t word_addr(input subch_id_t subch, input rank_id_t rank,
                                      input nibble_id_t nibble);
    return addr_t'((32'(subch) * NumRanks + 32'(rank)) * NumNibbles + 32'(nibble));
  endfunction

  function automatic shadow_word_t expand(input stored_t word);
    shadow_word_t wide;
    wide = '0;
    wide.committed = word.committed;
    for (int unsigned b = 0; b < BitsPerNibble; b++) begin
      wide.rd_dq[b] = code_t'(word.codes[shadow_slot(DLY_RD_DQ, bit_id_t'(b))]);
      wide.wr_dq[b] = code_t'(word.codes[shadow_slot(DLY_WR_DQ, bit_id_t'(b))]);
    end
    wide.rd_dqs = code_t'(word.codes[ShadowSlotRdDqs]);
    wide.gate_coarse = code_t'(word.codes[ShadowSlotGateCoarse]);
    wide.gate_fine = code_t'(word.codes[ShadowSlotGateFine]);
    wide.wr_dqs = code_t'(word.codes[ShadowSlotWrDqs]);
    wide.host_vref = code_t'(word.codes[ShadowSlotHostVref]);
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

  // Pipeline registers, one path per source
  logic [NumSources-1:0] b_valid_q;
  dly_req_t [NumSources-1:0] b_req_q;
  addr_t [NumSources-1:0] b_addr_q;
  stored_t [NumSources-1:0] b_hold_q;
  logic [NumSources-1:0] b_use_hold_q;

  logic [NumSources-1:0] c_valid_q;
  dly_write_t [NumSources-1:0] c_write_q;
  dly_op_e [NumSources-1:0] c_op_q;
  addr_t [NumSources-1:0] c_addr_q;
  stored_t [NumSources-1:0] c_data_q;
  logic [NumSources-1:0] c_wshadow_q;

  stored_t ram_rdata;

  // Port slots and window check
  logic [NumSubch-1:0] mstr_live_q;
  logic [NumSubch-1:0] upd_live_q;
  logic last_trk_offer_q;
  source_e sel;
  logic [NumSources-1:0][SubchSel-1:0] c_subch;
  logic [NumSources-1:0] c_live;
  logic [NumSources-1:0] c_live_prev;
  logic [NumSources-1:0] c_kill;
  logic [NumSources-1:0] offer;
  logic [NumSources-1:0] xfer;
  logic [NumSources-1:0] drop;
  logic [NumSources-1:0] c_leave;
  logic [NumSources-1:0] c_free;
  logic transfer;
  logic landing;
  addr_t landing_addr;
  stored_t landing_data;

  // The slot not offered in the last cycle goes first. The choice uses
  // registers only, so the acknowledges reach the valid but not the payload.
  assign sel = (c_valid_q[SRC_TRK] && (!c_valid_q[SRC_SEQ] || !last_trk_offer_q)) ? SRC_TRK :
      SRC_SEQ;

  always_comb begin
    for (int unsigned i = 0; i < NumSources; i++) begin
      c_subch[i] = c_write_q[i].subch[SubchSel-1:0];
    end
  end

  assign c_live[SRC_SEQ] = mstr_live_i[c_subch[SRC_SEQ]];
  assign c_live[SRC_TRK] = upd_live_i[c_subch[SRC_TRK]];
  assign c_live_prev[SRC_SEQ] = mstr_live_q[c_subch[SRC_SEQ]];
  assign c_live_prev[SRC_TRK] = upd_live_q[c_subch[SRC_TRK]];
  assign c_kill[SRC_SEQ] = seq_kill_i;
  assign c_kill[SRC_TRK] = trk_kill_i[c_subch[SRC_TRK]];

  // A write waits through the cycle in which its live flag falls, because the
  // window flag may still be up then. Low in this cycle and the one before
  // means the window is gone. A port-stall fence drops the write in its slot
  // at once, offered or not, because its window is being closed for that
  // very stall.
  assign dly_valid_o = c_valid_q[sel] & c_live[sel] & ~c_kill[sel];
  assign dly_write_o = c_write_q[sel];
  assign transfer = dly_valid_o & dly_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < NumSources; i++) begin
      offer[i] = dly_valid_o & (sel == source_e'(i));
      xfer[i] = offer[i] & dly_ready_i;
      drop[i] = c_valid_q[i] & ((~c_live[i] & ~c_live_prev[i]) | c_kill[i]);
      c_leave[i] = xfer[i] | drop[i];
      c_free[i] = ~c_valid_q[i] | c_leave[i];
    end
  end

  assign landing = transfer & c_wshadow_q[sel];
  assign landing_addr = c_addr_q[sel];
  assign landing_data = c_data_q[sel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mstr_live_q <= '0;
      upd_live_q <= '0;
      last_trk_offer_q <= 1'b0;
    end else begin
      mstr_live_q <= mstr_live_i;
      upd_live_q  <= upd_live_i;
      if (|c_valid_q) begin
        last_trk_offer_q <= sel == SRC_TRK;
      end
    end
  end

  // Port-stall counts. A slot's write waits from its first cycle on offer
  // until it leaves, and each cycle of the wait counts while its window is
  // live. The one exception is a first cycle on offer that follows a cycle
  // without the other slot on offer, which the two costed cycles of the write
  // cover. The cycle after a transfer of the same slot is always such a
  // cycle. A first offer right after the other slot's turn counts, because
  // the write has lost that turn already.
  logic [NumSources-1:0] offered_q;
  logic [NumSources-1:0] offer_q;
  logic [NumSources-1:0] waiting;
  logic [NumSources-1:0] stall;

  always_comb begin
    for (int unsigned i = 0; i < NumSources; i++) begin
      waiting[i] = c_valid_q[i] & ~c_leave[i] & (offer[i] | offered_q[i]);
      stall[i]   = waiting[i] & c_live[i] & (offered_q[i] | offer_q[NumSources-1-i]);
    end
  end

  assign seq_stall_o = stall[SRC_SEQ];

  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      trk_stall_o[s] = stall[SRC_TRK] & (32'(c_subch[SRC_TRK]) == s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= '0;
      offer_q   <= '0;
    end else begin
      offered_q <= waiting;
      offer_q   <= offer;
    end
  end

  // Stage A, alternation and read port
  logic last_trk_q;
  logic seq_taken_q;
  logic [ApbWaitWidth-1:0] apb_wait_q;
  logic apb_reserve;
  logic apb_take;
  logic [NumSources-1:0] b_free;
  logic [NumSources-1:0] can_take;
  logic [NumSources-1:0] want;
  logic [NumSources-1:0] take;
  logic trk_turn;
  logic seq_turn;
  logic pick_trk;
  logic accept;
  dly_req_t a_req;
  addr_t a_addr;
  logic seq_gnt;
  logic apb_gnt;
  addr_t seq_addr;
  addr_t apb_addr;

  always_comb begin
    for (int unsigned i = 0; i < NumSources; i++) begin
      b_free[i]   = ~b_valid_q[i] | c_free[i];
      can_take[i] = init_done_q & b_free[i];
    end
  end

  assign want[SRC_SEQ] = can_take[SRC_SEQ] & seq_valid_i;
  assign want[SRC_TRK] = can_take[SRC_TRK] & trk_valid_i;
  assign trk_turn = want[SRC_TRK] & (~want[SRC_SEQ] | ~last_trk_q);
  assign seq_turn = want[SRC_SEQ] & ~trk_turn;

  // An APB read that has waited ApbWaitMax cycles takes the read port, but
  // not from a sequencer turn right after a cycle without one, so the
  // sequencer keeps its costed write every two cycles. Tracking pays instead,
  // and the APB read waits one cycle more at most.
  assign apb_reserve = apb_wait_q == ApbWaitWidth'(ApbWaitMax);
  assign apb_take = init_done_q & apb_rd_req_i & apb_reserve & ~(seq_turn & ~seq_taken_q);

  assign pick_trk = trk_turn & ~apb_take;
  assign take[SRC_SEQ] = seq_turn & ~apb_take;
  assign take[SRC_TRK] = pick_trk;
  assign accept = |take;
  assign seq_ready_o = can_take[SRC_SEQ] & ~trk_turn & ~apb_take;
  assign trk_ready_o = pick_trk;
  assign a_req = pick_trk ? trk_req_i : seq_req_i;
  assign a_addr = word_addr(a_req.write.subch, a_req.write.rank, a_req.write.nibble);

  assign seq_addr = word_addr(seq_rd_addr_i.subch, seq_rd_addr_i.rank, seq_rd_addr_i.nibble);
  assign apb_addr = word_addr(apb_rd_addr_i.subch, apb_rd_addr_i.rank, apb_rd_addr_i.nibble);
  assign seq_gnt = init_done_q & seq_rd_req_i & ~accept & ~apb_take;
  assign apb_gnt = apb_take | (init_done_q & apb_rd_req_i & ~accept & ~seq_rd_req_i);
  assign seq_rd_gnt_o = seq_gnt;
  assign apb_rd_gnt_o = apb_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_trk_q  <= 1'b0;
      seq_taken_q <= 1'b0;
      apb_wait_q  <= '0;
    end else begin
      seq_taken_q <= take[SRC_SEQ];
      // A reserve cycle stands for a tracking turn, so the sequencer goes next
      if (apb_take) begin
        last_trk_q <= 1'b1;
      end else if (accept) begin
        last_trk_q <= pick_trk;
      end
      if (init_done_q && apb_rd_req_i && !apb_gnt) begin
        if (!apb_reserve) begin
          apb_wait_q <= apb_wait_q + 1'b1;
        end
      end else begin
        apb_wait_q <= '0;
      end
    end
  end

  // Stage B, merge
  stored_t [NumSources-1:0] b_word;
  stored_t [NumSources-1:0] b_base;
  stored_t [NumSources-1:0] b_merged;
  dly_write_t [NumSources-1:0] b_write;
  logic [NumSources-1:0] b_wshadow;

  always_comb begin
    for (int unsigned i = 0; i < NumSources; i++) begin
      shadow_slot_t slot;
      short_code_t  current;
      short_code_t  code;

      // Every write that lands on the word while it waits here
      b_word[i] = b_use_hold_q[i] ? b_hold_q[i] : ram_rdata;
      b_base[i] = (landing && landing_addr == b_addr_q[i]) ? landing_data : b_word[i];
      slot = shadow_slot(b_req_q[i].write.field, b_req_q[i].write.bit_sel);
      current = b_base[i].codes[slot];

      case (b_req_q[i].op)
        DLY_OP_DELTA: code = current + b_req_q[i].write.code[CodeWidth-1:0];
        DLY_OP_RESTORE: code = current;
        DLY_OP_SCRATCH, DLY_OP_COMMIT: code = b_req_q[i].write.code[CodeWidth-1:0];
        default: code = b_req_q[i].write.code[CodeWidth-1:0];
      endcase

      b_wshadow[i] = b_req_q[i].op == DLY_OP_COMMIT || b_req_q[i].op == DLY_OP_DELTA;
      b_merged[i] = b_base[i];
      b_merged[i].codes[slot] = code;
      if (b_req_q[i].op == DLY_OP_COMMIT) begin
        b_merged[i].committed[slot] = 1'b1;
      end

      b_write[i] = b_req_q[i].write;
      b_write[i].code = code_t'(code);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= '0;
      b_use_hold_q <= '0;
      c_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumSources; i++) begin
        if (b_free[i]) begin
          b_valid_q[i] <= take[i];
          // The RAM returns the old word when the landing write hits the read
          b_use_hold_q[i] <= take[i] & landing & (landing_addr == a_addr);
        end else begin
          b_use_hold_q[i] <= 1'b1;
        end
        if (c_free[i]) begin
          c_valid_q[i] <= b_valid_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumSources; i++) begin
      if (take[i]) begin
        b_req_q[i]  <= a_req;
        b_addr_q[i] <= a_addr;
        b_hold_q[i] <= landing_data;
      end else if (b_valid_q[i] && !c_free[i]) begin
        b_hold_q[i] <= b_base[i];
      end

      if (b_valid_q[i] && c_free[i]) begin
        c_write_q[i] <= b_write[i];
        c_op_q[i] <= b_req_q[i].op;
        c_addr_q[i] <= b_addr_q[i];
        c_data_q[i] <= b_merged[i];
        c_wshadow_q[i] <= b_wshadow[i];
      end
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
  assign ram_waddr = init_done_q ? landing_addr : init_addr_q;
  assign ram_wdata = init_done_q ? landing_data : '0;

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
      rd_fwd_q <= (seq_gnt | apb_gnt) & landing & (landing_addr == ram_raddr);
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_gnt || apb_gnt) begin
      rd_fwd_data_q <= landing_data;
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
      seq_done_q <= c_leave[SRC_SEQ];
      seq_drop_q <= drop[SRC_SEQ];
      trk_done_q <= c_leave[SRC_TRK];
      trk_drop_q <= drop[SRC_TRK];
      event_valid_q <= transfer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer) begin
      event_q <= '{
          subch: dly_write_o.subch,
          rank: dly_write_o.rank,
          nibble: dly_write_o.nibble,
          field: dly_write_o.field,
          op: c_op_q[sel]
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
  `COC_ASSERT_INIT(word_width_a, WordWidth <= $bits(shadow_word_t))

  // Port handshake and window
  `COC_ASSERT(port_live_a, dly_valid_o |-> c_live[sel])
  `COC_ASSERT(port_code_a, dly_valid_o |-> (32'(dly_write_o.code) >> CodeWidth) == 0)
  `COC_COVER(kill_c, c_valid_q[SRC_SEQ] && c_kill[SRC_SEQ] || c_valid_q[SRC_TRK] && c_kill[SRC_TRK])
  `COC_COVER(replaced_c, offer[SRC_SEQ] && !dly_ready_i ##1 offer[SRC_TRK])

  // Waiting cycles of a slot's write in a live window that did not count
  logic [NumSources-1:0] free;
  logic [NumSources-1:0] free_used_q;

  assign free = waiting & c_live & ~stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_used_q <= '0;
    end else begin
      free_used_q <= c_valid_q & ~c_leave & (free_used_q | free);
    end
  end

  for (genvar i = 0; i < NumSources; i++) begin : gen_slot_checks
    // A refused write keeps its slot and comes back within two cycles
    `COC_ASSERT(slot_stable_a, offer[i] && !dly_ready_i |=> c_valid_q[i] && $stable(c_write_q[i]))
    `COC_ASSERT(slot_turn_a,
                c_valid_q[i] && sel != source_e'(i) && !c_leave[i] |=> sel == source_e'(i))
    `COC_ASSERT(drop_dead_window_a, drop[i] |-> (!c_live[i] && !c_live_prev[i]) || c_kill[i])

    // A count needs a refusal of the slot's own write in this cycle or the last
    `COC_ASSERT(stall_own_refusal_a,
                stall[i] |-> (offer[i] && !dly_ready_i) || $past(offer[i] && !dly_ready_i))

    // The cycle after a transfer of the source never counts, and a write has
    // at most one waiting cycle that does not count, which its costs cover
    `COC_ASSERT(stall_after_xfer_a, xfer[i] |=> !stall[i])
    `COC_ASSERT(stall_one_free_a, free[i] |-> !free_used_q[i])
  end

  // The other source never lands on the word of a live write in a slot
  logic [NumSources-1:0] cross_hit;

  always_comb begin
    for (int unsigned i = 0; i < NumSources; i++) begin
      cross_hit[i] = landing && sel != source_e'(i) && c_valid_q[i] && c_addr_q[i] == landing_addr;
    end
  end

  `COC_ASSERT(cross_word_a, (cross_hit & c_live) == '0)

  `COC_ASSERT(trk_stall_one_a, $onehot0(trk_stall_o))

  // Sources
  logic a_in_range;

  assign a_in_range = 32'(a_req.write.subch) < NumSubch && 32'(a_req.write.rank) < NumRanks &&
                      32'(a_req.write.nibble) < NumNibbles && 32'(a_req.write.field) < NumFields;

  `COC_ASSERT(no_accept_in_init_a, !init_done_q |-> !(seq_ready_o || trk_ready_o))
  `COC_ASSERT(no_read_in_init_a, !init_done_q |-> !(seq_rd_gnt_o || apb_rd_gnt_o))
  `COC_ASSERT(accept_range_a, accept |-> a_in_range)
  `COC_ASSERT(one_read_a, $onehot0({accept, seq_gnt, apb_gnt}))

  // Alternation: a source passed over once is taken at its next chance. An APB
  // reserve cycle is a tracking turn here as in the arbiter, so it passes over
  // a waiting sequencer and uses up the turn of a waiting tracking request.
  logic seq_passed_q;
  logic trk_passed_q;
  logic trk_held;
  logic trk_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_passed_q <= 1'b0;
      trk_passed_q <= 1'b0;
    end else if (accept || apb_take) begin
      seq_passed_q <= want[SRC_SEQ] & ~take[SRC_SEQ];
      trk_passed_q <= want[SRC_TRK] & ~pick_trk & ~apb_take;
    end
  end

  assign trk_held = want[SRC_TRK] & ~trk_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_waited_q <= 1'b0;
    end else begin
      trk_waited_q <= trk_held;
    end
  end

  `COC_ASSERT(seq_alternation_a, seq_passed_q && want[SRC_SEQ] |-> seq_ready_o)
  `COC_ASSERT(trk_alternation_a, trk_passed_q && want[SRC_TRK] && !apb_take |-> trk_ready_o)

  // Tracking waits two cycles in a row only around a reserve cycle, which
  // costs it at most two cycles of its share
  `COC_ASSERT(trk_share_a, trk_waited_q && trk_held |-> apb_take || $past(apb_take))

  // The sequencer waits at most one cycle at stage A, whatever APB does
  `COC_ASSERT(seq_share_a, want[SRC_SEQ] && !seq_ready_o |=> !want[SRC_SEQ] || seq_ready_o)

  // An APB read is granted at the latest in the 17th cycle of its request
  `COC_ASSERT(apb_bound_a, apb_rd_req_i && apb_reserve && !apb_rd_gnt_o |=> apb_rd_gnt_o)
  `COC_ASSERT(apb_hold_a, apb_rd_req_i && !apb_rd_gnt_o |=> apb_rd_req_i)
  `COC_ASSERT(apb_addr_a, apb_rd_req_i && !apb_rd_gnt_o |=> $stable(apb_rd_addr_i))

  `COC_ASSERT_KNOWN(dly_valid_known_a, dly_valid_o)
  `COC_ASSERT_KNOWN(ready_known_a, {seq_ready_o, trk_ready_o})
  `COC_ASSERT_KNOWN(done_known_a, {seq_done_o, trk_done_o, event_valid_o})

`ifndef SYNTHESIS
  // Issue order per source, checked where writes leave their slot
  localparam int unsigned TagWidth = 2;

  logic [NumSources-1:0][TagWidth-1:0] issue_tag_q;
  logic [NumSources-1:0][TagWidth-1:0] leave_tag_q;
  logic [NumSources-1:0][TagWidth-1:0] b_tag_q;
  logic [NumSources-1:0][TagWidth-1:0] c_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_tag_q <= '0;
      leave_tag_q <= '0;
      b_tag_q <= '0;
      c_tag_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumSources; i++) begin
        if (take[i]) begin
          issue_tag_q[i] <= issue_tag_q[i] + 1'b1;
          b_tag_q[i] <= issue_tag_q[i];
        end
        if (b_valid_q[i] && c_free[i]) begin
          c_tag_q[i] <= b_tag_q[i];
        end
        if (c_leave[i]) begin
          leave_tag_q[i] <= leave_tag_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NumSources; i++) begin : gen_order
    `COC_ASSERT(source_order_a, c_leave[i] |-> c_tag_q[i] == leave_tag_q[i])
  end

  // The counts follow the rule seen at the ports. For every window kind and
  // subchannel, a write of the window waits from its first cycle on offer
  // until it transfers, its window is gone or a fence drops it. Each cycle of
  // the wait counts while the window is live, except a first cycle on offer
  // when the other kind had no write on offer in the cycle before, and the
  // cycle right after a transfer of the same kind.
  logic [1:0][NumSubch-1:0] pin_offer;
  logic [1:0][NumSubch-1:0] pin_xfer;
  logic [1:0][NumSubch-1:0] pin_live;
  logic [1:0][NumSubch-1:0] pin_kill;
  logic [1:0][NumSubch-1:0] pin_gone;
  logic [1:0][NumSubch-1:0] pin_wait;
  logic [1:0][NumSubch-1:0] pin_first;
  logic [1:0][NumSubch-1:0] pin_count;
  logic [1:0][NumSubch-1:0] pin_live_q;
  logic [1:0][NumSubch-1:0] pin_waited_q;
  logic [1:0] pin_offer_q;
  logic [1:0] pin_xfer_q;

  assign pin_live[SRC_SEQ] = mstr_live_i;
  assign pin_live[SRC_TRK] = upd_live_i;
  assign pin_kill[SRC_SEQ] = {NumSubch{seq_kill_i}};
  assign pin_kill[SRC_TRK] = trk_kill_i;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned s = 0; s < NumSubch; s++) begin
        pin_offer[k][s] = dly_valid_o && 32'(dly_write_o.subch) == s && pin_live[k][s];
        pin_xfer[k][s] = pin_offer[k][s] && dly_ready_i;
        pin_gone[k][s] = pin_kill[k][s] || (!pin_live[k][s] && !pin_live_q[k][s]);
        pin_wait[k][s] = !pin_xfer[k][s] && !pin_gone[k][s] &&
                         (pin_offer[k][s] || pin_waited_q[k][s]);
        pin_first[k][s] = pin_offer[k][s] && !pin_waited_q[k][s] && !pin_offer_q[1-k];
        pin_count[k][s] = pin_live[k][s] && pin_wait[k][s] && !pin_first[k][s] && !pin_xfer_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_live_q   <= '0;
      pin_waited_q <= '0;
      pin_offer_q  <= '0;
      pin_xfer_q   <= '0;
    end else begin
      pin_live_q   <= pin_live;
      pin_waited_q <= pin_wait;
      for (int unsigned k = 0; k < 2; k++) begin
        pin_offer_q[k] <= |pin_offer[k];
        pin_xfer_q[k]  <= |pin_xfer[k];
      end
    end
  end

  `COC_ASSERT(seq_stall_pins_a, seq_stall_o == |pin_count[SRC_SEQ])
  `COC_ASSERT(trk_stall_pins_a, trk_stall_o == pin_count[SRC_TRK])
`endif

endmodule
// verilator lint_on SYNCASYNCNET
