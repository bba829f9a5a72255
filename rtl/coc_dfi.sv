// DFI handshakes, fencing and recovery
//
// Every subchannel has its own PHY-master and PHY-update state machine, and the
// two never hold a request at the same time. A fault of either side fences the
// subchannel in the next cycle, which drops both requests. Nothing here is
// shared between subchannels, so one subchannel's fault or recovery cannot
// change another's state.

`include "coc_assert.svh"

// The configuration structs carry the fields of every unit, and only some are
// used here.
// verilator lint_off UNUSEDSIGNAL
// The assertion macros use rst_ni in their disable condition, which Verilator
// counts as a synchronous use of an asynchronous reset.
// verilator lint_off SYNCASYNCNET
module coc_dfi
  import coc_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumRanks = 2,
  // Width of the PORT_STALL field
  localparam int unsigned StallWidth = 10
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  page_cfg_t [NumSubch-1:0] page_cfg_i,
  input  logic [StallWidth-1:0] port_stall_i,
  input  logic [NumSubch-1:0] recover_i,

  // DFI PHY-master
  output logic [NumSubch-1:0] dfi_phymstr_req_o,
  output logic [NumSubch-1:0][1:0] dfi_phymstr_type_o,
  output logic [NumSubch-1:0][NumRanks-1:0] dfi_phymstr_cs_state_o,
  input  logic [NumSubch-1:0] dfi_phymstr_ack_i,

  // DFI PHY-update
  output logic [NumSubch-1:0] dfi_phyupd_req_o,
  output logic [NumSubch-1:0][1:0] dfi_phyupd_type_o,
  output logic [NumSubch-1:0][NumRanks-1:0] dfi_phyupd_cs_state_o,
  input  logic [NumSubch-1:0] dfi_phyupd_ack_i,

  // Slice grant from coc_sched, release and in-window fences from coc_seq
  input  logic slice_start_i,
  input  slice_grant_t slice_grant_i,
  input  logic [NumSubch-1:0] upd_hold_i,
  input  logic [NumSubch-1:0] mstr_release_i,
  input  logic [NumSubch-1:0] seq_fence_i,
  input  err_info_t seq_fence_err_i,
  input  logic [NumSubch-1:0] seq_stall_fault_i,

  // PHY-update demand from coc_track
  input  logic [NumSubch-1:0] upd_want_i,
  input  logic [NumSubch-1:0] upd_defer_i,
  input  logic [NumSubch-1:0] upd_done_i,
  input  logic [NumSubch-1:0] upd_stall_i,
  output logic [NumSubch-1:0] upd_stall_fault_o,

  // Window state
  output logic [NumSubch-1:0] mstr_win_o,
  output logic [NumSubch-1:0] mstr_live_o,
  output logic [NumSubch-1:0] upd_win_o,
  output logic [NumSubch-1:0] upd_live_o,
  output logic [NumSubch-1:0] mstr_busy_o,
  output logic [NumSubch-1:0] mstr_ready_o,
  output logic [NumSubch-1:0] fenced_o,

  output dfi_status_t [NumSubch-1:0] status_o
);
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on UNUSEDSIGNAL

  // Worst case from a missed acknowledge change to the fence, with every
  // timeout at its register limit
  localparam int unsigned TimeoutLimit = 2000;
  localparam int unsigned FenceBound = 2048;
  localparam int unsigned LateWidth = 13;

  logic [NumRanks-1:0] grant_ranks;

  // A slice announces every rank, because it can go on with a next job of any
  // ranks after the job it was granted for
  assign grant_ranks = '1;

  for (genvar s = 0; s < NumSubch; s++) begin : g_subch
    logic start;
    logic hold;
    logic mstr_idle;
    logic mstr_fault;
    err_cause_e mstr_cause;
    logic upd_fault;
    err_cause_e upd_cause;
    logic upd_mstr_ok;
    logic upd_refused;
    logic recovered;
    logic fence;
    err_cause_e cause;
    logic fence_event_q;
    err_cause_e cause_q;

    assign start = slice_start_i && (slice_grant_i.subch == subch_id_t'(s));

    // Update requests stay down while the scheduler holds them for the next
    // candidate's turn, and until its PHY-master request has risen and fallen
    assign hold  = upd_hold_i[s] || start || !mstr_idle;

    // One fence per event, the PHY-master cause first
    assign fence = !fenced_o[s] && (mstr_fault || upd_fault);
    assign cause = mstr_fault ? mstr_cause : upd_cause;

    coc_dfi_mstr #(
      .NumRanks(NumRanks)
    ) u_mstr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .page_cfg_i   (page_cfg_i[s]),
      .start_i      (start),
      .ranks_i      (grant_ranks),
      .release_i    (mstr_release_i[s]),
      .seq_fence_i  (seq_fence_i[s]),
      .seq_cause_i  (seq_fence_err_i.cause),
      .stall_fault_i(seq_stall_fault_i[s]),
      .req_o        (dfi_phymstr_req_o[s]),
      .type_o       (dfi_phymstr_type_o[s]),
      .cs_state_o   (dfi_phymstr_cs_state_o[s]),
      .ack_i        (dfi_phymstr_ack_i[s]),
      .upd_ack_i    (dfi_phyupd_ack_i[s]),
      .fence_i      (fence),
      .recover_i    (recover_i[s]),
      .fault_o      (mstr_fault),
      .fault_cause_o(mstr_cause),
      .recovered_o  (recovered),
      .idle_o       (mstr_idle),
      .fenced_o     (fenced_o[s]),
      .win_o        (mstr_win_o[s]),
      .live_o       (mstr_live_o[s]),
      .busy_o       (mstr_busy_o[s])
    );

    coc_dfi_upd #(
      .NumRanks(NumRanks)
    ) u_upd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .page_cfg_i   (page_cfg_i[s]),
      .stall_limit_i(port_stall_i),
      .want_i       (upd_want_i[s]),
      .defer_i      (upd_defer_i[s]),
      .done_i       (upd_done_i[s]),
      .stall_i      (upd_stall_i[s]),
      .stall_fault_o(upd_stall_fault_o[s]),
      .mstr_idle_i  (mstr_idle),
      .hold_i       (hold),
      .req_o        (dfi_phyupd_req_o[s]),
      .type_o       (dfi_phyupd_type_o[s]),
      .cs_state_o   (dfi_phyupd_cs_state_o[s]),
      .ack_i        (dfi_phyupd_ack_i[s]),
      .fence_i      (fence),
      .fenced_i     (fenced_o[s]),
      .fault_o      (upd_fault),
      .fault_cause_o(upd_cause),
      .refused_o    (upd_refused),
      .win_o        (upd_win_o[s]),
      .live_o       (upd_live_o[s]),
      .mstr_ok_o    (upd_mstr_ok)
    );

    assign mstr_ready_o[s] = mstr_idle && !dfi_phymstr_ack_i[s] && upd_mstr_ok;

    // Fence report, the cause held until the next fence
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fence_event_q <= 1'b0;
        cause_q       <= ERR_NONE;
      end else begin
        fence_event_q <= fence;
        if (fence) begin
          cause_q <= cause;
        end
      end
    end

    always_comb begin
      status_o[s]             = '0;
      status_o[s].fenced      = fenced_o[s];
      status_o[s].fence_event = fence_event_q;
      status_o[s].cause       = cause_q;
      status_o[s].upd_refused = upd_refused;
      status_o[s].recovered   = recovered;
    end

`ifndef SYNTHESIS
    // Cycles an acknowledge has been late to change in a state that fences
    // on it, and the length of the current PHY-master request
    logic late;
    logic [LateWidth-1:0] late_count_q;
    logic [LateWidth-1:0] mstr_req_count_q;
    logic timeouts_in_range;
    logic upd_mstr_ok_q;

    assign late = !fenced_o[s] &&
                  ((dfi_phymstr_req_o[s] && !mstr_win_o[s] && !dfi_phymstr_ack_i[s]) ||
                   (!dfi_phymstr_req_o[s] && !mstr_idle && dfi_phymstr_ack_i[s]) ||
                   (!dfi_phyupd_req_o[s] && dfi_phyupd_ack_i[s]));

    assign timeouts_in_range = (page_cfg_i[s].mstr_ack_timeout <= TimeoutWidth'(TimeoutLimit)) &&
                               (page_cfg_i[s].release_timeout <= TimeoutWidth'(TimeoutLimit));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        late_count_q     <= '0;
        mstr_req_count_q <= '0;
        upd_mstr_ok_q    <= 1'b0;
      end else begin
        upd_mstr_ok_q    <= upd_mstr_ok;
        late_count_q     <= late ? late_count_q + 1'b1 : '0;
        mstr_req_count_q <= dfi_phymstr_req_o[s] ? mstr_req_count_q + 1'b1 : '0;
      end
    end

    `COC_ASSERT(requests_exclusive_a, !(dfi_phymstr_req_o[s] && dfi_phyupd_req_o[s]))
    `COC_ASSERT(windows_exclusive_a, !(mstr_win_o[s] && upd_win_o[s]))
    `COC_ASSERT(mstr_live_is_window_a, mstr_live_o[s] |-> mstr_win_o[s])
    `COC_ASSERT(upd_live_is_window_a, upd_live_o[s] |-> upd_win_o[s])
    `COC_ASSERT(no_req_while_fenced_a,
                fenced_o[s] |-> !dfi_phymstr_req_o[s] && !dfi_phyupd_req_o[s])
    `COC_ASSERT(mstr_rise_unfenced_a, $rose(dfi_phymstr_req_o[s]) |-> !$past(fenced_o[s]))
    `COC_ASSERT(upd_rise_unfenced_a, $rose(dfi_phyupd_req_o[s]) |-> !$past(fenced_o[s]))
    `COC_ASSERT(mstr_rise_needs_update_idle_a, $rose(dfi_phymstr_req_o[s]) |-> upd_mstr_ok_q)
    `COC_ASSERT(fence_within_bound_a, timeouts_in_range |-> late_count_q < LateWidth'(FenceBound))
    `COC_ASSERT(ownership_watchdog_a, mstr_req_count_q <= LateWidth'(SliceMaxCycles))
    `COC_ASSERT(fence_event_when_fenced_a, fence_event_q |-> fenced_o[s])
    for (genvar c = 1; c < NumErrCauses; c++) begin : g_cause
      `COC_COVER(fence_cause_c, fence && cause == err_cause_e'(c))
    end
    `COC_COVER(crossed_grant_c, upd_refused && !dfi_phyupd_req_o[s] && dfi_phyupd_ack_i[s])
    `COC_COVER(recovered_c, recovered)
`endif
  end

  `COC_ASSERT_INIT(subch_range_a, NumSubch >= 1 && NumSubch <= MaxSubch)
  `COC_ASSERT_INIT(rank_range_a, NumRanks >= 1 && NumRanks <= MaxRanks)

endmodule
