// PHY-master handshake of one subchannel
//
// The request rises the cycle after a slice start and stays up until the
// sequencer releases it, the acknowledge misbehaves, the sequencer reports a
// port stall past its limit or the ownership watchdog runs out. The FENCED
// state is the subchannel's fence, so recovery also lives here. Faults are
// reported to coc_dfi, which merges them with the PHY-update side and answers
// with fence_i in the same cycle.

`include "coc_assert.svh"

// The configuration structs carry the fields of every unit, and only some are
// used here.
// verilator lint_off UNUSEDSIGNAL
// The assertion macros use rst_ni in their disable condition, which Verilator
// counts as a synchronous use of an asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_dfi_mstr
  import coc_pkg::*;
#(
  parameter int unsigned NumRanks = 2
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  page_cfg_t page_cfg_i,

  // Slice start for this subchannel
  input  logic start_i,
  input  logic [NumRanks-1:0] ranks_i,

  // Sequencer release and in-window fence
  input  logic release_i,
  input  logic seq_fence_i,
  input  err_cause_e seq_cause_i,
  input  logic stall_fault_i,

  // DFI
  output logic req_o,
  output logic [1:0] type_o,
  output logic [NumRanks-1:0] cs_state_o,
  input  logic ack_i,
  input  logic upd_ack_i,

  // Fence and recovery
  input  logic fence_i,
  input  logic recover_i,
  output logic fault_o,
  output err_cause_e fault_cause_o,
  output logic recovered_o,

  // State seen by the PHY-update side and the scheduler
  output logic idle_o,
  output logic fenced_o,
  output logic win_o,
  output logic live_o,
  output logic busy_o
);
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned CountWidth = SliceWidth;
  localparam int unsigned RecoverWidth = TimeoutWidth + 1;
  localparam logic [CountWidth-1:0] WatchdogLast = CountWidth'(SliceMaxCycles - 1);

  typedef enum logic [2:0] {
    M_IDLE,
    M_REQ,
    M_WIN,
    M_REL,
    M_FENCED,
    M_SETTLE
  } mstr_state_e;

  mstr_state_e state_q, state_d;
  logic [CountWidth-1:0] count_q, count_d;
  logic req_q, req_d;
  logic win_q, win_d;
  logic [1:0] type_q, type_d;
  logic [NumRanks-1:0] cs_q, cs_d;
  logic seq_pending_q, seq_pending_d;
  logic [TimeoutWidth-1:0] release_timeout_q, release_timeout_d;
  err_cause_e seq_cause_q, seq_cause_d;
  logic recover_armed_q, recover_armed_d;
  logic [RecoverWidth-1:0] low_count_q, low_count_d;
  logic recovered_q, recovered_d;

  logic [CountWidth:0] count_next;
  logic ack_timeout;
  logic [TimeoutWidth-1:0] release_limit;
  logic release_stuck;
  logic watchdog;
  logic acks_low;
  logic recover_done;

  // Timeouts of zero act as one cycle
  assign count_next = {1'b0, count_q} + 1'b1;
  assign ack_timeout = count_next >= (CountWidth + 1)'(page_cfg_i.mstr_ack_timeout);
  // The release of a slice is timed against the value latched at its grant
  assign release_limit = (state_q == M_REL) ? release_timeout_q : page_cfg_i.release_timeout;
  assign release_stuck = count_next >= (CountWidth + 1)'(release_limit);
  assign watchdog = count_q >= WatchdogLast;

  assign acks_low = !ack_i && !upd_ack_i;
  assign recover_done = recover_armed_q && acks_low &&
                        ((low_count_q + 1'b1) >= RecoverWidth'(page_cfg_i.recover_time));

  // Fault detection
  always_comb begin
    fault_o       = 1'b0;
    fault_cause_o = ERR_NONE;
    unique case (state_q)
      M_IDLE: begin
        if (ack_i) begin
          fault_o       = 1'b1;
          fault_cause_o = ERR_ACK_UNEXPECTED;
        end else if (seq_fence_i) begin
          fault_o       = 1'b1;
          fault_cause_o = seq_cause_i;
        end
      end
      M_REQ: begin
        if (!ack_i && !release_i && ack_timeout) begin
          fault_o       = 1'b1;
          fault_cause_o = ERR_MSTR_ACK_TIMEOUT;
        end
      end
      M_WIN: begin
        if (!ack_i) begin
          fault_o       = 1'b1;
          fault_cause_o = ERR_MSTR_ACK_DROP;
        end else if (stall_fault_i) begin
          fault_o       = 1'b1;
          fault_cause_o = ERR_PORT_STALL;
        end else if (!release_i && watchdog) begin
          fault_o       = 1'b1;
          fault_cause_o = ERR_WATCHDOG;
        end
      end
      M_SETTLE: begin
        if (ack_i && release_stuck) begin
          fault_o       = 1'b1;
          fault_cause_o = ERR_MSTR_ACK_STUCK;
        end
      end
      M_REL: begin
        if (!ack_i) begin
          if (seq_pending_q || seq_fence_i) begin
            fault_o       = 1'b1;
            fault_cause_o = seq_pending_q ? seq_cause_q : seq_cause_i;
          end
        end else if (release_stuck) begin
          fault_o       = 1'b1;
          fault_cause_o = ERR_MSTR_ACK_STUCK;
        end
      end
      default: ;
    endcase
  end

  // Next state
  always_comb begin
    state_d         = state_q;
    count_d         = (count_q == '1) ? count_q : count_q + 1'b1;
    type_d          = type_q;
    cs_d            = cs_q;
    seq_pending_d   = seq_pending_q;
    seq_cause_d     = seq_cause_q;
    release_timeout_d = release_timeout_q;
    recover_armed_d = recover_armed_q;
    low_count_d     = low_count_q;
    recovered_d     = 1'b0;

    unique case (state_q)
      M_IDLE: begin
        if (start_i) begin
          state_d = M_REQ;
          count_d = '0;
          type_d  = page_cfg_i.mstr_type;
          cs_d    = ranks_i;
          release_timeout_d = page_cfg_i.release_timeout;
        end
      end
      M_REQ: begin
        if (release_i) begin
          state_d = M_REL;
          count_d = '0;
        end else if (ack_i) begin
          state_d = M_WIN;
        end
      end
      M_WIN: begin
        if (release_i) begin
          state_d = M_REL;
          count_d = '0;
        end
      end
      M_REL, M_SETTLE: begin
        if (!ack_i) begin
          state_d = M_IDLE;
        end
      end
      M_FENCED: begin
        if (recover_i) begin
          recover_armed_d = 1'b1;
          low_count_d     = '0;
        end else if (recover_done) begin
          state_d         = M_IDLE;
          recover_armed_d = 1'b0;
          recovered_d     = 1'b1;
        end else if (!acks_low) begin
          low_count_d = '0;
        end else if (low_count_q != '1) begin
          low_count_d = low_count_q + 1'b1;
        end
      end
      default: state_d = M_FENCED;
    endcase

    // A sequencer fence waits for the release to complete
    if ((state_q == M_REQ || state_q == M_WIN || state_q == M_REL) && seq_fence_i) begin
      seq_pending_d = 1'b1;
      seq_cause_d   = seq_cause_i;
    end

    if (fence_i) begin
      state_d         = M_FENCED;
      recover_armed_d = 1'b0;
      low_count_d     = '0;
    end

    if (state_d == M_IDLE || state_d == M_FENCED) begin
      seq_pending_d = 1'b0;
    end

    req_d = (state_d == M_REQ) || (state_d == M_WIN);
    win_d = (state_d == M_WIN);
    if (!req_d) begin
      type_d = '0;
      cs_d   = '0;
    end
  end

  // Reset enters SETTLE, where an acknowledge left high by a window that the
  // reset cut short is waited out like a release instead of fencing. It is
  // not charged as engine time, because no request of this run raised it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= M_SETTLE;
      count_q         <= '0;
      req_q           <= 1'b0;
      win_q           <= 1'b0;
      type_q          <= '0;
      cs_q            <= '0;
      seq_pending_q   <= 1'b0;
      seq_cause_q     <= ERR_NONE;
      release_timeout_q <= '0;
      recover_armed_q <= 1'b0;
      low_count_q     <= '0;
      recovered_q     <= 1'b0;
    end else begin
      state_q         <= state_d;
      count_q         <= count_d;
      req_q           <= req_d;
      win_q           <= win_d;
      type_q          <= type_d;
      cs_q            <= cs_d;
      seq_pending_q   <= seq_pending_d;
      seq_cause_q     <= seq_cause_d;
      release_timeout_q <= release_timeout_d;
      recover_armed_q <= recover_armed_d;
      low_count_q     <= low_count_d;
      recovered_q     <= recovered_d;
    end
  end

  assign req_o       = req_q;
  assign type_o      = type_q;
  assign cs_state_o  = cs_q;
  assign recovered_o = recovered_q;
  assign idle_o      = (state_q == M_IDLE);
  assign fenced_o    = (state_q == M_FENCED);
  assign win_o       = win_q;

  // The live flag follows the acknowledge in the same cycle, so a command or
  // delay write never transfers in the cycle the acknowledge falls.
  assign live_o      = win_q && ack_i;
  assign busy_o      = req_q || (ack_i && state_q != M_SETTLE);

  `COC_ASSERT(mstr_req_matches_state_a, req_q == (state_q == M_REQ || state_q == M_WIN))
  `COC_ASSERT(mstr_win_matches_state_a, win_q == (state_q == M_WIN))
  `COC_ASSERT(mstr_live_in_window_a, live_o |-> win_o)
  `COC_ASSERT(mstr_fenced_no_req_a, fenced_o |-> !req_o)
  `COC_ASSERT(mstr_no_rise_while_fenced_a, $rose(req_o) |-> $past(state_q) == M_IDLE)
  `COC_ASSERT(mstr_start_when_idle_a, start_i |-> state_q == M_IDLE || state_q == M_FENCED)
  `COC_ASSERT(mstr_release_in_window_a,
              release_i |-> state_q == M_REQ || state_q == M_WIN || state_q == M_FENCED)
  `COC_ASSERT(mstr_fault_cause_a, fault_o |-> fault_cause_o != ERR_NONE)
  `COC_ASSERT(mstr_stall_in_window_a, stall_fault_i |-> state_q inside {M_WIN, M_FENCED} || !ack_i)
  `COC_ASSERT(mstr_fence_drops_req_a, fence_i |=> !req_o)
  `COC_ASSERT_KNOWN(mstr_req_known_a, req_o)
  `COC_ASSERT_KNOWN(mstr_ack_known_a, ack_i)

endmodule
