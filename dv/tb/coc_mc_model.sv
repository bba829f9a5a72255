// Memory-controller side of the DFI PHY-master and PHY-update handshakes

module coc_mc_handshake
  import coc_tb_pkg::*;
#(
  parameter int unsigned SubchIndex = 0,
  parameter bit Update = 1'b0
) (
  input  logic clk_i,
  input  logic req_i,
  output logic ack_o
);

  typedef enum int {
    IDLE,
    WAITING,
    GRANTED,
    RELEASING,
    DROPPED,
    STUCK,
    LATE_WAIT,
    CROSSED
  } state_e;

  state_e state;
  int unsigned count;
  logic ack_q;
  logic req_q;
  logic late_now;

  // An acknowledge in the very cycle the request falls cannot come from a register
  assign ack_o = ack_q || (late_now && req_q && !req_i);

  always @(posedge clk_i) begin
    mc_cfg cfg;
    cfg = Update ? upd_mc[SubchIndex] : mstr_mc[SubchIndex];
    req_q <= req_i;
    if (cfg != null) begin
      if (cfg.mode == MC_CHAOS) begin
        ack_q <= cfg.rng.percent(cfg.chaos_pct);
        state = IDLE;
      end else begin
        case (state)
          IDLE: begin
            if (ack_q) ack_q <= 1'b0;
            if (req_i) begin
              state = WAITING;
              count = (cfg.mode == MC_DELAY) ? cfg.delay_cycles
                                             : cfg.rng.range(cfg.ack_min, cfg.ack_max);
              if (cfg.mode == MC_GOOD && cfg.ack_from_rise) begin
                if (count <= 1) begin
                  ack_q <= 1'b1;
                  cfg.grants++;
                  count = 0;
                  state = GRANTED;
                end else begin
                  count--;
                end
              end
            end
          end

          WAITING: begin
            if (!req_i) begin
              cfg.withdrawn++;
              state = IDLE;
              if (cfg.mode == MC_LATE) begin
                cfg.crossed++;
                if (cfg.late_delay <= 1) begin
                  ack_q <= 1'b1;
                  count = cfg.late_hold;
                  state = CROSSED;
                end else begin
                  count = cfg.late_delay - 1;
                  state = LATE_WAIT;
                end
              end
            end else if (cfg.mode != MC_STICK_LOW && cfg.mode != MC_LATE) begin
              if (count > 1) begin
                count--;
              end else begin
                ack_q <= 1'b1;
                cfg.grants++;
                count = 0;
                state = GRANTED;
              end
            end
          end

          GRANTED: begin
            count++;
            if (!req_i) begin
              count = cfg.rng.range(cfg.release_min, cfg.release_max);
              state = (cfg.mode == MC_STICK_HIGH) ? STUCK : RELEASING;
            end else if (cfg.drop_now ||
                         (cfg.mode == MC_DROP_EARLY && count >= cfg.drop_after)) begin
              ack_q <= 1'b0;
              cfg.drop_now = 1'b0;
              cfg.drops++;
              state = DROPPED;
            end
          end

          RELEASING: begin
            if (cfg.mode == MC_STICK_HIGH) begin
              state = STUCK;
            end else if (count > 1) begin
              count--;
            end else begin
              ack_q <= 1'b0;
              cfg.releases++;
              state = IDLE;
            end
          end

          DROPPED: begin
            if (!req_i) state = IDLE;
          end

          // held until a test puts the controller back to work
          STUCK: begin
            if (cfg.mode != MC_STICK_HIGH) begin
              ack_q <= 1'b0;
              state = IDLE;
            end
          end

          LATE_WAIT: begin
            if (count > 1) begin
              count--;
            end else begin
              ack_q <= 1'b1;
              count = cfg.late_hold;
              state = CROSSED;
            end
          end

          CROSSED: begin
            if (count > 1) begin
              count--;
            end else begin
              ack_q <= 1'b0;
              state = IDLE;
            end
          end

          default: state = IDLE;
        endcase
      end
      late_now <= cfg.mode == MC_LATE && cfg.late_delay == 0 && state == WAITING;
    end
  end

  initial begin
    state = IDLE;
    count = 0;
    ack_q = 1'b0;
    req_q = 1'b0;
    late_now = 1'b0;
  end

endmodule

module coc_mc_model #(
  parameter int unsigned SubchIndex = 0
) (
  input  logic clk_i,
  input  logic mstr_req_i,
  output logic mstr_ack_o,
  input  logic upd_req_i,
  output logic upd_ack_o
);

  coc_mc_handshake #(
    .SubchIndex(SubchIndex),
    .Update(1'b0)
  ) u_mstr (
    .clk_i(clk_i),
    .req_i(mstr_req_i),
    .ack_o(mstr_ack_o)
  );

  coc_mc_handshake #(
    .SubchIndex(SubchIndex),
    .Update(1'b1)
  ) u_upd (
    .clk_i(clk_i),
    .req_i(upd_req_i),
    .ack_o(upd_ack_o)
  );

endmodule
