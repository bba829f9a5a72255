// DRAM and PHY analog side of one subchannel

module coc_plant
  import coc_pkg::*;
  import coc_tb_pkg::*;
#(
  parameter int unsigned SubchIndex = 0,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits
) (
  input  logic clk_i,

  input  logic cmd_valid_i,
  input  logic cmd_ready_i,
  input  cmd_t cmd_i,
  input  logic [DataWidth-1:0] cmd_wdata_i,

  input  logic dly_valid_i,
  input  logic dly_ready_i,
  input  dly_write_t dly_write_i,

  output logic rd_valid_o,
  output logic [DataWidth-1:0] rd_data_o,
  output logic wl_valid_o,
  output logic [NumNibbles-1:0] wl_fb_o,
  output logic gate_valid_o,
  output logic [NumNibbles-1:0] gate_dqs_o,
  output logic pd_valid_o,
  output logic [NumNibbles-1:0][PdCountWidth-1:0] pd_early_o,
  output logic [NumNibbles-1:0][PdCountWidth-1:0] pd_late_o
);

  longint unsigned cycle;
  longint unsigned due_queue[$];
  logic [DataWidth-1:0] data_queue[$];

  // Written bursts, keyed by rank, bank and column
  logic [DataWidth-1:0] memory[int];

  function automatic int memory_key(cmd_t cmd);
    return (int'(cmd.rank) << 16) | (int'(cmd.bank) << 11) | int'(cmd.column);
  endfunction

  function automatic logic [DataWidth-1:0] read_burst(plant_cfg cfg, cmd_t cmd);
    logic [DataWidth-1:0] data;
    logic [15:0] pattern;
    bit training;
    training = cfg.in_training(cmd.rank);
    pattern = cfg.training_pattern(cmd.rank);
    if (!training) begin
      if (memory.exists(memory_key(cmd))) data = memory[memory_key(cmd)];
      else for (int i = 0; i < DataWidth; i++) data[i] = 1'($urandom);
    end
    for (int d = 0; d < NumBits; d++) begin
      bit good;
      good = cfg.read_passes(cmd.rank, d);
      for (int b = 0; b < BeatsPerBurst; b++) begin
        if (!good) data[b * NumBits + d] = 1'($urandom);
        else if (training) data[b * NumBits + d] = pattern[b] ^ 1'(d % 2);
      end
    end
    if (training) cfg.reads_in_training++;
    return data;
  endfunction

  // MRR value of every device on DQ 4n, bit i on beat i
  function automatic logic [DataWidth-1:0] mrr_burst(plant_cfg cfg, cmd_t cmd);
    logic [DataWidth-1:0] data;
    logic [7:0] value;
    data = '0;
    value = cfg.mr[cmd.rank][cmd.mr_addr];
    for (int n = 0; n < NumNibbles; n++) begin
      for (int i = 0; i < 8; i++) data[i * NumBits + n * BitsPerNibble] = value[i];
    end
    return data;
  endfunction

  // Commands
  task automatic take_command(plant_cfg cfg, cmd_t cmd, logic [DataWidth-1:0] wdata);
    cfg.commands[cmd.kind]++;
    if (cmd.rank >= NumRanks) begin
      cfg.protocol_error($sformatf("%s to rank %0d", cmd.kind.name(), cmd.rank));
      return;
    end
    case (cmd.kind)
      CMD_ACT: begin
        if (cfg.bank_open[cmd.rank][cmd.bank])
          cfg.protocol_error($sformatf("ACT to open bank %0d rank %0d", cmd.bank, cmd.rank));
        cfg.bank_open[cmd.rank][cmd.bank] = 1'b1;
        cfg.act_cycle[cmd.rank][cmd.bank] = cycle;
      end
      CMD_PRE: begin
        if (cmd.all_banks) begin
          for (int b = 0; b < 32; b++) cfg.bank_open[cmd.rank][b] = 1'b0;
        end else begin
          cfg.bank_open[cmd.rank][cmd.bank] = 1'b0;
        end
      end
      CMD_RD, CMD_WR: begin
        if (!cfg.bank_open[cmd.rank][cmd.bank]) begin
          cfg.protocol_error($sformatf("%s to closed bank %0d rank %0d at cycle %0d",
                                       cmd.kind.name(), cmd.bank, cmd.rank, cycle));
        end else if (cycle - cfg.act_cycle[cmd.rank][cmd.bank] < cfg.trcd_cycles) begin
          cfg.protocol_error($sformatf("%s %0d cycles after ACT, tRCD is %0d",
                                       cmd.kind.name(),
                                       cycle - cfg.act_cycle[cmd.rank][cmd.bank],
                                       cfg.trcd_cycles));
        end
        if (cmd.kind == CMD_WR) begin
          memory[memory_key(cmd)] = wdata;
        end else begin
          if (cycle - cfg.rd_dq_write_cycle[cmd.rank] < cfg.settle_cycles)
            cfg.protocol_error($sformatf("RD %0d cycles after a read DQ write, settle is %0d",
                                         cycle - cfg.rd_dq_write_cycle[cmd.rank],
                                         cfg.settle_cycles));
          due_queue.push_back(cycle + cfg.read_latency);
          data_queue.push_back(read_burst(cfg, cmd));
        end
      end
      CMD_MRW: cfg.mr[cmd.rank][cmd.mr_addr] = cmd.mr_data;
      CMD_MRR: begin
        due_queue.push_back(cycle + cfg.read_latency);
        data_queue.push_back(mrr_burst(cfg, cmd));
      end
      default: ;
    endcase
  endtask

  // Delay writes
  task automatic take_write(plant_cfg cfg, dly_write_t write);
    int unsigned bit_index;
    cfg.delay_writes++;
    if (write.rank >= NumRanks || write.nibble >= NumNibbles || write.field > DLY_HOST_VREF) begin
      cfg.protocol_error($sformatf("delay write out of range: rank %0d nibble %0d field %0d",
                                   write.rank, write.nibble, write.field));
      return;
    end
    bit_index = (write.field == DLY_RD_DQ || write.field == DLY_WR_DQ) ? write.bit_sel : 0;
    cfg.code[write.rank][write.nibble][bit_index][write.field] = write.code;
    cfg.code_written[write.rank][write.nibble][bit_index][write.field] = 1'b1;
    if (write.field == DLY_RD_DQ) cfg.rd_dq_write_cycle[write.rank] = cycle;
  endtask

  always @(posedge clk_i) begin
    plant_cfg cfg;
    cfg = plants[SubchIndex];
    cycle++;

    if (cfg != null) begin
      if (cmd_valid_i && cmd_ready_i && cmd_i.subch == SubchIndex)
        take_command(cfg, cmd_i, cmd_wdata_i);
      if (dly_valid_i && dly_ready_i && dly_write_i.subch == SubchIndex)
        take_write(cfg, dly_write_i);
    end

    // read return after the latency
    if (due_queue.size() != 0 && due_queue[0] <= cycle) begin
      void'(due_queue.pop_front());
      rd_valid_o <= 1'b1;
      rd_data_o <= data_queue.pop_front();
    end else begin
      rd_valid_o <= 1'b0;
      rd_data_o <= '0;
    end

    // balanced phase-detector noise from live reads
    pd_valid_o <= 1'($urandom);
    for (int n = 0; n < NumNibbles; n++) begin
      pd_early_o[n] <= PdCountWidth'($urandom % 4);
      pd_late_o[n] <= PdCountWidth'($urandom % 4);
    end
  end

  initial begin
    cycle = 0;
    rd_valid_o = 1'b0;
    rd_data_o = '0;
    pd_valid_o = 1'b0;
    pd_early_o = '0;
    pd_late_o = '0;
  end

  // Not modelled yet
  assign wl_valid_o = 1'b0;
  assign wl_fb_o = '0;
  assign gate_valid_o = 1'b0;
  assign gate_dqs_o = '0;

endmodule
