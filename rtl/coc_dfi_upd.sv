// PHY-update handshake of one subchannel
//
// Tracking asks for a window with want_i, and the request rises while the
// PHY-master side is idle, tracking does not defer it and the scheduler does
// not hold it for the next candidate's turn. A request that times out or is
// withdrawn by the hold goes to BACKOFF, where an acknowledge within the
// response window is a crossed grant (CROSS): no window opens and the
// acknowledge only has to fall again.
// The PHY-update side never fences for a refusal. It fences when the delay
// port holds the batch back for more counted cycles than the port-stall limit.

`include "coc_assert.svh"

// The configuration structs carry the fields of every unit, and only some are
// used here.
// verilator lint_off UNUSEDSIGNAL
// The assertion macros use rst_ni in their disable condition, which Verilator
// counts as a synchronous use of an asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_dfi_upd
  import coc_pkg::*;
#(
  parameter int unsigned NumRanks = 2,
  // Width of the PORT_STALL field
  localparam int unsigned StallWidth = 10
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  page_cfg_t page_cfg_i,
  input  logic [StallWidth-1:0] stall_limit_i,

  // Tracking demand
  input  logic want_i,
  input  logic defer_i,
  input  logic done_i,
  input  logic stall_i,
  output logic stall_fault_o,

  // PHY-master side and scheduler
  input  logic mstr_idle_i,
  input  logic hold_i,

  // DFI
  output logic req_o,
  output logic [1:0] type_o,
  output logic [NumRanks-1:0] cs_state_o,
  input  logic ack_i,

  // Fence
  input  logic fence_i,
  input  logic fenced_i,
  output logic fault_o,
  output err_cause_e fault_cause_o,
  output logic refused_o,

  output logic win_o,
  output logic live_o,
  output logic mstr_ok_o
);
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned CountWidth = TimeoutWidth + 1;

  typedef enum logic [2:0] {
    U_IDLE,
    U_REQ,
    U_WIN,
    U_REL,
    U_BACKOFF,
    U_CROSS
  } upd_state_e;

  upd_state_e state_q, state_d;
  logic [CountWidth-1:0] count_q, count_d;
  logic req_q, req_d;
  logic win_q, win_d;
  logic [1:0] type_q, type_d;
  logic [NumRanks-1:0] cs_q, cs_d;
  logic refused_q, refused_d;
  logic timed_out_q, timed_out_d;

  logic [StallWidth-1:0] stall_limit_q;
  logic [StallWidth:0] stall_count_q;
  logic stall_over;

  logic ack_timeout;
  logic release_stuck;
  logic in_response;
  logic backoff_done;

  // Timeouts of zero act as one cycle
  assign ack_timeout = (count_q + 1'b1) >= CountWidth'(page_cfg_i.upd_ack_timeout);
  assign release_stuck = (count_q + 1'b1) >= CountWidth'(page_cfg_i.release_timeout);
  assign in_response = count_q < CountWidth'(page_cfg_i.response_window);
  assign backoff_done = !in_response && (count_q >= CountWidth'(page_cfg_i.upd_backoff));

  // Stall cycles of the window against the limit latched at the acknowledge rise
  assign stall_over = (state_q == U_WIN) && (stall_count_q > (StallWidth + 1)'(stall_limit_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_limit_q <= '0;
      stall_count_q <= '0;
    end else if (state_q == U_REQ) begin
      stall_limit_q <= stall_limit_i;
      stall_count_q <= '0;
    end else if (state_q == U_WIN && stall_i && !stall_over) begin
      stall_count_q <= stall_count_q + 1'b1;
    end
  end

  // Fault detection, none while fenced
  always_comb begin
    fault_o       = 1'b0;
    fault_cause_o = ERR_NONE;
    if (!fenced_i) begin
      unique case (state_q)
        U_IDLE: begin
          if (ack_i) begin
            fault_o       = 1'b1;
            fault_cause_o = ERR_ACK_UNEXPECTED;
          end
        end
        U_WIN: begin
          if (!ack_i) begin
            fault_o       = 1'b1;
            fault_cause_o = ERR_UPD_ACK_DROP;
          end else if (stall_over) begin
            fault_o       = 1'b1;
            fault_cause_o = ERR_PORT_STALL;
          end
        end
        U_REL, U_CROSS: begin
          if (ack_i && release_stuck) begin
            fault_o       = 1'b1;
            fault_cause_o = ERR_UPD_ACK_STUCK;
          end
        end
        U_BACKOFF: begin
          if (ack_i && !in_response) begin
            fault_o       = 1'b1;
            fault_cause_o = ERR_ACK_UNEXPECTED;
          end
        end
        default: ;
      endcase
    end
  end

  // Next state
  always_comb begin
    state_d     = state_q;
    count_d     = (count_q == '1) ? count_q : count_q + 1'b1;
    type_d      = type_q;
    cs_d        = cs_q;
    refused_d   = 1'b0;
    timed_out_d = timed_out_q;

    unique case (state_q)
      U_IDLE: begin
        if (want_i && !defer_i && !hold_i && mstr_idle_i && !fenced_i) begin
          state_d = U_REQ;
          count_d = '0;
          type_d  = page_cfg_i.upd_type;
          cs_d    = '1;
        end
      end
      U_REQ: begin
        if (ack_i) begin
          state_d = U_WIN;
        end else if (ack_timeout) begin
          state_d     = U_BACKOFF;
          count_d     = '0;
          refused_d   = 1'b1;
          timed_out_d = 1'b1;
        end else if (hold_i || !want_i) begin
          state_d     = U_BACKOFF;
          count_d     = '0;
          timed_out_d = 1'b0;
        end
      end
      U_WIN: begin
        if (done_i) begin
          state_d = U_REL;
          count_d = '0;
        end
      end
      U_REL, U_CROSS: begin
        if (!ack_i) begin
          state_d = U_IDLE;
        end
      end
      U_BACKOFF: begin
        if (ack_i && in_response) begin
          // A withdrawal already counted as a timeout is not counted again
          state_d   = U_CROSS;
          count_d   = '0;
          refused_d = !timed_out_q;
        end else if (backoff_done) begin
          state_d = U_IDLE;
        end
      end
      default: state_d = U_IDLE;
    endcase

    if (fence_i || fenced_i) begin
      state_d   = U_IDLE;
      refused_d = 1'b0;
    end

    req_d = (state_d == U_REQ) || (state_d == U_WIN);
    win_d = (state_d == U_WIN);
    if (!req_d) begin
      type_d = '0;
      cs_d   = '0;
    end
  end

  // Reset enters REL for the same reason as on the PHY-master side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= U_REL;
      count_q     <= '0;
      req_q       <= 1'b0;
      win_q       <= 1'b0;
      type_q      <= '0;
      cs_q        <= '0;
      refused_q   <= 1'b0;
      timed_out_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      count_q     <= count_d;
      req_q       <= req_d;
      win_q       <= win_d;
      type_q      <= type_d;
      cs_q        <= cs_d;
      refused_q   <= refused_d;
      timed_out_q <= timed_out_d;
    end
  end

  assign req_o         = req_q;
  assign type_o        = type_q;
  assign cs_state_o    = cs_q;
  assign refused_o     = refused_q;
  assign win_o         = win_q;
  assign live_o        = win_q && ack_i;
  assign stall_fault_o = stall_over && !fenced_i;

  // The PHY-master request may rise once a late acknowledge of a withdrawn
  // update request can no longer arrive as a crossed grant.
  assign mstr_ok_o     = !ack_i && (state_q == U_IDLE || (state_q == U_BACKOFF && !in_response));

  `COC_ASSERT(upd_req_matches_state_a, req_q == (state_q == U_REQ || state_q == U_WIN))
  `COC_ASSERT(upd_win_matches_state_a, win_q == (state_q == U_WIN))
  `COC_ASSERT(upd_live_in_window_a, live_o |-> win_o)
  `COC_ASSERT(upd_fenced_no_req_a, fenced_i |-> !req_o)
  `COC_ASSERT(upd_rise_needs_idle_master_a, $rose(req_o) |-> $past(mstr_idle_i && !hold_i))
  `COC_ASSERT(upd_done_in_window_a, done_i |-> state_q == U_WIN || fenced_i || fence_i)
  `COC_ASSERT(upd_fault_cause_a, fault_o |-> fault_cause_o != ERR_NONE)
  `COC_ASSERT(upd_stall_fences_a, stall_fault_o && ack_i |-> fault_o)
  `COC_ASSERT_KNOWN(upd_req_known_a, req_o)
  `COC_ASSERT_KNOWN(upd_ack_known_a, ack_i)

endmodule
