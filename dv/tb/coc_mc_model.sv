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
    DROPPED
  } state_e;

  state_e state;
  int unsigned count;

  always @(posedge clk_i) begin
    mc_cfg cfg;
    cfg = Update ? upd_mc[SubchIndex] : mstr_mc[SubchIndex];
    if (cfg != null) begin
      case (state)
        IDLE: begin
          if (req_i) begin
            state = WAITING;
            case (cfg.mode)
              MC_DELAY: count = cfg.delay_cycles;
              MC_REFUSE: count = 0;
              default: count = urange(cfg.ack_min, cfg.ack_max);
            endcase
          end
        end

        WAITING: begin
          if (!req_i) begin
            cfg.withdrawn++;
            state = IDLE;
          end else if (cfg.mode != MC_REFUSE) begin
            if (count > 1) begin
              count--;
            end else begin
              ack_o <= 1'b1;
              cfg.grants++;
              count = 0;
              state = GRANTED;
            end
          end
        end

        // ack falls early only in the drop mode
        GRANTED: begin
          count++;
          if (!req_i) begin
            count = urange(cfg.release_min, cfg.release_max);
            state = RELEASING;
          end else if (cfg.mode == MC_DROP_EARLY && count >= cfg.drop_after) begin
            ack_o <= 1'b0;
            state = DROPPED;
          end
        end

        RELEASING: begin
          if (cfg.mode != MC_STICK) begin
            if (count > 1) begin
              count--;
            end else begin
              ack_o <= 1'b0;
              cfg.releases++;
              state = IDLE;
            end
          end
        end

        DROPPED: begin
          if (!req_i) state = IDLE;
        end

        default: state = IDLE;
      endcase
    end
  end

  initial begin
    state = IDLE;
    count = 0;
    ack_o = 1'b0;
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
