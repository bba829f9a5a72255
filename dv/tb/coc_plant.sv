// DRAM and PHY analog side of each subchannel

package coc_plant_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;

  typedef enum int {
    PD_FOLLOW,
    PD_LATE,
    PD_EARLY,
    PD_BALANCED
  } pd_force_e;

  class plant_model;
    int unsigned subch;
    int unsigned num_ranks;
    int unsigned num_nibbles;
    int unsigned num_bits;
    int unsigned num_codes;
    longint unsigned cycle;

    // read eye per rank and DQ, pass region is center +- half on the circle
    int eye_center[MaxRanks][MaxBits];
    int eye_half[MaxRanks][MaxBits];
    bit eye_jitter[MaxRanks][MaxBits];

    // read training mode, entered while (mr[rtm_addr] & rtm_mask) != 0
    byte unsigned rtm_addr = 8'd25;
    byte unsigned rtm_mask = 8'h01;
    byte unsigned pattern_low_addr = 8'd26;
    byte unsigned pattern_high_addr = 8'd27;

    // read DQS drift per nibble: the eye and the phase-detector target move by
    // drift_sign steps every drift_period cycles, shifted by drift_offset cycles
    int unsigned drift_period = 0;
    int drift_sign[MaxNibbles];
    int unsigned drift_offset[MaxNibbles];
    longint unsigned drift_origin = 0;

    // phase detector, read DQS target per nibble before drift
    bit pd_model = 1'b0;
    int pd_target[MaxNibbles];
    int unsigned pd_live_pct = 100;
    int unsigned pd_late_min = 12;
    int unsigned pd_late_max = 15;

    // Directed phase-detector output. A force replaces the model's counts, balanced
    // counts net to zero, and window counts are driven inside PHY-master windows
    // where the block must ignore them. The jitter moves the phase the detector
    // sees by up to pd_jitter steps either way, drawn every cycle per nibble.
    int unsigned pd_jitter = 0;
    pd_force_e pd_force = PD_FOLLOW;
    bit pd_balanced = 1'b0;
    bit pd_in_window = 1'b0;
    pd_force_e pd_window_force = PD_LATE;

    // A nonzero pd_gain makes the detector linear: late less early is pd_gain counts for
    // each step of jittered error, within +-14
    int unsigned pd_gain = 0;

    // Net count (late less early) per nibble of the last cycle driven, zero when invalid
    int pd_net[MaxNibbles];

    // With pd_fixed set the detector gives the same counts in every live cycle
    bit pd_fixed = 1'b0;
    logic [3:0] pd_fixed_early[MaxNibbles];
    logic [3:0] pd_fixed_late[MaxNibbles];

    rng_stream rng;

    // write eye per rank and DQ, pass region against write DQ plus write DQS
    int wr_eye_center[MaxRanks][MaxBits];
    int wr_eye_half[MaxRanks][MaxBits];
    bit wr_eye_jitter[MaxRanks][MaxBits];

    // write leveling, entered while (mr[wl_addr] & wl_mask) != 0. Feedback is one when
    // write DQS lies in the half cycle from the true edge, noisy on the edge code and the
    // code below it.
    byte unsigned wl_addr = 8'd2;
    byte unsigned wl_mask = 8'h02;
    int wl_edge[MaxRanks][MaxNibbles];
    bit wl_dead[MaxRanks][MaxNibbles];
    int unsigned wl_latency = 10;
    longint unsigned wl_due[$];
    logic [MaxNibbles-1:0] wl_queue[$];

    // read gate training, entered while (mr[gate_addr] & gate_mask) != 0. The gate opens at
    // coarse * N + fine codes and samples one at or past the first rising DQS edge at
    // gate_edge, noisy on the edge code and the one below when gate_noise is set.
    byte unsigned gate_addr = 8'd3;
    byte unsigned gate_mask = 8'h01;
    int gate_edge[MaxRanks][MaxNibbles];
    bit gate_dead[MaxRanks][MaxNibbles];
    bit gate_noise = 1'b1;

    // A late-pass nibble samples 1, 0, 1 over and over at gate_edge - 1 until its gate is
    // first sampled at a fine code other than N/2, and zero there afterwards. The coarse
    // stage then passes one step early by noise, and the fine stage sees a clean edge.
    bit gate_late[MaxRanks][MaxNibbles];
    bit gate_late_done[MaxRanks][MaxNibbles];
    int unsigned gate_late_count[MaxRanks][MaxNibbles];
    longint unsigned gate_due[$];
    logic [MaxNibbles-1:0] gate_queue[$];

    // 2D eyes: both half widths shrink by vref_slope codes per Vref setting away from the
    // best one, host Vref per rank and nibble from the delay port, DRAM Vref per rank from
    // the mode register at dram_vref_addr
    bit vref_model = 1'b0;
    int host_vref_start = 0;
    int unsigned vref_slope = 1;
    byte unsigned dram_vref_addr = 8'd10;
    int host_vref_best[MaxRanks][MaxNibbles];
    int dram_vref_best[MaxRanks][MaxNibbles];

    // Tilted 2D eyes: every eye center moves up by vref_tilt codes per Vref setting above
    // the best one
    int vref_tilt = 0;

    // Read and write eyes lose eye_trim codes at their low edge, which gives even widths
    // centered on the true center
    int unsigned eye_trim = 0;
    int unsigned wl_samples;
    int unsigned gate_samples;

    int unsigned read_latency = 24;
    int unsigned settle_cycles = 0;
    int unsigned trcd_cycles = 0;

    // PHY delay codes as written through the port, per-nibble fields in bit 0
    logic [7:0] code[MaxRanks][MaxNibbles][BitsPerNibble][NumFields];
    bit code_written[MaxRanks][MaxNibbles][BitsPerNibble][NumFields];

    // DRAM state
    logic [7:0] mr[MaxRanks][256];
    bit bank_open[MaxRanks][32];
    longint unsigned act_cycle[MaxRanks][32];
    longint unsigned rd_dq_write_cycle[MaxRanks];
    burst_t memory[int];

    // reads in flight
    longint unsigned due_queue[$];
    burst_t data_queue[$];

    // event counts
    int unsigned commands[8];
    int unsigned delay_writes;
    int unsigned reads_in_training;
    int unsigned errors;
    string first_error = "";

    function new(int unsigned subch_index, int unsigned ranks, int unsigned nibbles,
                 int unsigned codes);
      subch = subch_index;
      num_ranks = ranks;
      num_nibbles = nibbles;
      num_bits = nibbles * BitsPerNibble;
      num_codes = codes;
      cycle = 0;
      foreach (mr[r, a]) mr[r][a] = 8'h00;
      foreach (bank_open[r, b]) begin
        bank_open[r][b] = 1'b0;
        act_cycle[r][b] = 0;
      end
      foreach (code_written[r, n, b, f]) begin
        code[r][n][b][f] = 8'h00;
        code_written[r][n][b][f] = 1'b0;
      end
      foreach (rd_dq_write_cycle[r]) rd_dq_write_cycle[r] = 0;
      foreach (eye_center[r, d]) begin
        eye_center[r][d] = 0;
        eye_half[r][d] = 0;
        eye_jitter[r][d] = 1'b1;
      end
      foreach (wr_eye_center[r, d]) begin
        wr_eye_center[r][d] = 0;
        wr_eye_half[r][d] = int'(codes);
        wr_eye_jitter[r][d] = 1'b0;
      end
      foreach (wl_edge[r, n]) begin
        wl_edge[r][n] = 0;
        wl_dead[r][n] = 1'b0;
        gate_edge[r][n] = int'(codes);
        gate_dead[r][n] = 1'b0;
        gate_late[r][n] = 1'b0;
        gate_late_done[r][n] = 1'b0;
        gate_late_count[r][n] = 0;
        host_vref_best[r][n] = 0;
        dram_vref_best[r][n] = 0;
      end
      wl_samples = 0;
      gate_samples = 0;
      foreach (commands[k]) commands[k] = 0;
      foreach (pd_net[n]) pd_net[n] = 0;
      foreach (pd_fixed_early[n]) begin
        pd_fixed_early[n] = '0;
        pd_fixed_late[n] = '0;
      end
      foreach (drift_sign[n]) begin
        drift_sign[n] = 1;
        drift_offset[n] = 0;
        pd_target[n] = 0;
      end
      rng = new(subch_index + 1);
      delay_writes = 0;
      reads_in_training = 0;
      errors = 0;
    endfunction

    function void protocol_error(string what);
      errors++;
      if (first_error == "") first_error = $sformatf("cycle %0d: %s", cycle, what);
    endfunction

    function bit in_training(int unsigned rank);
      return (mr[rank][rtm_addr] & rtm_mask) != 8'h00;
    endfunction

    function logic [15:0] training_pattern(int unsigned rank);
      return {mr[rank][pattern_high_addr], mr[rank][pattern_low_addr]};
    endfunction

    // Steps the eye and the DQS target of one nibble have drifted by
    function int drift(int unsigned nibble);
      longint unsigned age;
      if (drift_period == 0 || cycle < drift_origin) return 0;
      age = cycle - drift_origin + drift_offset[nibble];
      return drift_sign[nibble] * int'(age / drift_period);
    endfunction

    // Code at the PHY, zero until first written
    function int phy_code(int unsigned rank, int unsigned nibble, int unsigned bit_index,
                          dly_field_e field);
      return code_written[rank][nibble][bit_index][field] ?
             int'(code[rank][nibble][bit_index][field]) : 0;
    endfunction

    // One read of one DQ: does it sample good data at its DQ plus DQS phase
    function bit read_passes(int unsigned rank, int unsigned dq);
      int nibble;
      int bit_index;
      int delta;
      int left;
      int right;
      nibble = dq / BitsPerNibble;
      bit_index = dq % BitsPerNibble;
      delta = circ_diff(phy_code(rank, nibble, bit_index, DLY_RD_DQ) +
                        phy_code(rank, nibble, 0, DLY_RD_DQS),
                        eye_center[rank][dq] + drift(nibble) +
                        host_vref_shift(rank, nibble, host_vref_now(rank, nibble)), num_codes);
      left = eye_half[rank][dq] - host_vref_loss(rank, nibble) - int'(eye_trim);
      right = eye_half[rank][dq] - host_vref_loss(rank, nibble);
      if (eye_jitter[rank][dq]) begin
        left += int'(rng.next() % 3) - 1;
        right += int'(rng.next() % 3) - 1;
      end
      return (delta >= -left) && (delta <= right);
    endfunction

    function bit in_wl(int unsigned rank);
      return (mr[rank][wl_addr] & wl_mask) != 8'h00;
    endfunction

    function bit in_gate(int unsigned rank);
      return (mr[rank][gate_addr] & gate_mask) != 8'h00;
    endfunction

    // Half-width lost to a Vref away from the best one
    function int host_vref_loss(int unsigned rank, int unsigned nibble);
      int distance;
      if (!vref_model) return 0;
      distance = (code_written[rank][nibble][0][DLY_HOST_VREF] ?
                  int'(code[rank][nibble][0][DLY_HOST_VREF]) : host_vref_start) -
                 host_vref_best[rank][nibble];
      return ((distance < 0) ? -distance : distance) * int'(vref_slope);
    endfunction

    function int host_vref_now(int unsigned rank, int unsigned nibble);
      return code_written[rank][nibble][0][DLY_HOST_VREF] ?
             int'(code[rank][nibble][0][DLY_HOST_VREF]) : host_vref_start;
    endfunction

    // Eye center shift of a tilted eye at one Vref setting
    function int host_vref_shift(int unsigned rank, int unsigned nibble, int vref);
      if (!vref_model) return 0;
      return (vref - host_vref_best[rank][nibble]) * vref_tilt;
    endfunction

    function int dram_vref_shift(int unsigned rank, int unsigned nibble, int vref);
      if (!vref_model) return 0;
      return (vref - dram_vref_best[rank][nibble]) * vref_tilt;
    endfunction

    function int dram_vref_loss(int unsigned rank, int unsigned nibble);
      int distance;
      if (!vref_model) return 0;
      distance = int'(mr[rank][dram_vref_addr]) - dram_vref_best[rank][nibble];
      return ((distance < 0) ? -distance : distance) * int'(vref_slope);
    endfunction

    // One write of one DQ: does the DRAM latch good data at its DQ plus DQS phase
    function bit write_passes(int unsigned rank, int unsigned dq);
      int nibble;
      int delta;
      int left;
      int right;
      nibble = dq / BitsPerNibble;
      delta = circ_diff(phy_code(rank, nibble, dq % BitsPerNibble, DLY_WR_DQ) +
                        phy_code(rank, nibble, 0, DLY_WR_DQS), wr_eye_center[rank][dq] +
                        dram_vref_shift(rank, nibble, int'(mr[rank][dram_vref_addr])),
                        num_codes);
      right = wr_eye_half[rank][dq] - dram_vref_loss(rank, nibble);
      left = right - int'(eye_trim);
      if (wr_eye_jitter[rank][dq]) begin
        left += int'(rng.next() % 3) - 1;
        right += int'(rng.next() % 3) - 1;
      end
      return (delta >= -left) && (delta <= right);
    endfunction

    // Leveling feedback of one nibble for one WR
    function bit wl_sample(int unsigned rank, int unsigned nibble);
      int delta;
      if (wl_dead[rank][nibble]) return 1'b0;
      delta = circ_diff(phy_code(rank, nibble, 0, DLY_WR_DQS), wl_edge[rank][nibble],
                        num_codes);
      if (delta == 0 || delta == -1) return 1'(rng.next());
      return delta >= 0;
    endfunction

    // Gate sample of one nibble for one RD
    function bit gate_sample(int unsigned rank, int unsigned nibble);
      longint position;
      if (gate_dead[rank][nibble]) return 1'b0;
      position = longint'(phy_code(rank, nibble, 0, DLY_GATE_COARSE)) * num_codes +
                 phy_code(rank, nibble, 0, DLY_GATE_FINE);
      if (gate_late[rank][nibble]) begin
        if (phy_code(rank, nibble, 0, DLY_GATE_FINE) != int'(num_codes / 2))
          gate_late_done[rank][nibble] = 1'b1;
        if (position == gate_edge[rank][nibble] - 1) begin
          if (gate_late_done[rank][nibble]) return 1'b0;
          gate_late_count[rank][nibble]++;
          return gate_late_count[rank][nibble] % 3 != 2;
        end
      end
      if (gate_noise && (position == gate_edge[rank][nibble] ||
                         position == gate_edge[rank][nibble] - 1))
        return 1'(rng.next());
      return position >= gate_edge[rank][nibble];
    endfunction

    // Read DQS error of a nibble in steps, positive when DQS needs more delay
    function int dqs_error(int unsigned nibble);
      return circ_diff(pd_target[nibble] + drift(nibble),
                       phy_code(0, nibble, 0, DLY_RD_DQS), num_codes);
    endfunction

    // Read DQS error with the jitter of this cycle
    function int jittered_error(int unsigned nibble);
      int jitter;
      jitter = int'(rng.range(0, 2 * pd_jitter)) - int'(pd_jitter);
      return circ_diff(pd_target[nibble] + drift(nibble) + jitter,
                       phy_code(0, nibble, 0, DLY_RD_DQS), num_codes);
    endfunction

    // Forced counts of one cycle
    function void pd_forced(pd_force_e force_kind, output bit valid,
                            output logic [MaxNibbles-1:0][3:0] early,
                            output logic [MaxNibbles-1:0][3:0] late);
      valid = 1'b1;
      early = '0;
      late = '0;
      for (int n = 0; n < num_nibbles; n++) begin
        case (force_kind)
          PD_LATE: late[n] = 4'd15;
          PD_EARLY: early[n] = 4'd15;
          default: begin
            early[n] = 4'(rng.range(0, 7));
            late[n] = early[n];
          end
        endcase
      end
      note_net(valid, early, late);
    endfunction

    function void note_net(bit valid, logic [MaxNibbles-1:0][3:0] early,
                           logic [MaxNibbles-1:0][3:0] late);
      for (int n = 0; n < MaxNibbles; n++)
        pd_net[n] = (valid && n < num_nibbles) ? int'(late[n]) - int'(early[n]) : 0;
    endfunction

    // Early and late counts of one cycle of live reads on rank 0
    function void pd_sample(output bit valid, output logic [MaxNibbles-1:0][3:0] early,
                            output logic [MaxNibbles-1:0][3:0] late);
      if (pd_balanced || pd_force != PD_FOLLOW) begin
        pd_forced(pd_balanced ? PD_BALANCED : pd_force, valid, early, late);
        return;
      end
      if (pd_fixed) begin
        valid = 1'b1;
        early = '0;
        late = '0;
        for (int n = 0; n < num_nibbles; n++) begin
          early[n] = pd_fixed_early[n];
          late[n] = pd_fixed_late[n];
        end
        note_net(valid, early, late);
        return;
      end
      valid = rng.percent(pd_live_pct);
      early = '0;
      late = '0;
      for (int n = 0; n < num_nibbles; n++) begin
        int error;
        int net;
        error = !pd_model ? 0 : (pd_jitter != 0) ? jittered_error(n) : dqs_error(n);
        if (pd_gain != 0) begin
          net = int'(pd_gain) * error;
          if (net > 14) net = 14;
          if (net < -14) net = -14;
          if (net >= 0) begin
            late[n] = 4'(7 + (net + 1) / 2);
            early[n] = 4'(int'(late[n]) - net);
          end else begin
            early[n] = 4'(7 + (1 - net) / 2);
            late[n] = 4'(int'(early[n]) + net);
          end
        end else if (error > 0) begin
          late[n] = 4'(rng.range(pd_late_min, pd_late_max));
          early[n] = 4'(rng.range(0, 1));
        end else if (error < 0) begin
          early[n] = 4'(rng.range(pd_late_min, pd_late_max));
          late[n] = 4'(rng.range(0, 1));
        end else begin
          early[n] = 4'(rng.range(0, 7));
          late[n] = 4'(rng.range(0, 7));
        end
      end
      note_net(valid, early, late);
    endfunction

    function int memory_key(cmd_t cmd);
      return (int'(cmd.rank) << 16) | (int'(cmd.bank) << 11) | int'(cmd.column);
    endfunction

    // Training pattern inside the eye, stored or random data elsewhere
    function burst_t read_burst(cmd_t cmd);
      burst_t data;
      logic [15:0] pattern;
      bit training;
      training = in_training(cmd.rank);
      pattern = training_pattern(cmd.rank);
      data = '0;
      if (!training) begin
        if (memory.exists(memory_key(cmd))) data = memory[memory_key(cmd)];
        else for (int i = 0; i < num_bits * BeatsPerBurst; i++) data[i] = 1'(rng.next());
      end
      for (int d = 0; d < num_bits; d++) begin
        bit good;
        good = read_passes(cmd.rank, d);
        for (int b = 0; b < BeatsPerBurst; b++) begin
          if (!good) data[b * num_bits + d] = 1'(rng.next());
          else if (training) data[b * num_bits + d] = pattern[b] ^ 1'(d % 2);
        end
      end
      if (training) reads_in_training++;
      return data;
    endfunction

    // Written data as latched, random outside the write eye
    function burst_t write_burst(cmd_t cmd, burst_t wdata);
      burst_t data;
      data = wdata;
      for (int d = 0; d < num_bits; d++)
        if (!write_passes(cmd.rank, d))
          for (int b = 0; b < BeatsPerBurst; b++) data[b * num_bits + d] = 1'(rng.next());
      return data;
    endfunction

    // MRR value of every device on DQ 4n, bit i on beat i
    function burst_t mrr_burst(cmd_t cmd);
      burst_t data;
      logic [7:0] value;
      data = '0;
      value = mr[cmd.rank][cmd.mr_addr];
      for (int n = 0; n < num_nibbles; n++) begin
        for (int i = 0; i < 8; i++) data[i * num_bits + n * BitsPerNibble] = value[i];
      end
      return data;
    endfunction

    function void take_command(cmd_t cmd, burst_t wdata);
      commands[cmd.kind]++;
      if (cmd.rank >= num_ranks) begin
        protocol_error($sformatf("%s to rank %0d", cmd.kind.name(), cmd.rank));
        return;
      end
      case (cmd.kind)
        CMD_ACT: begin
          if (bank_open[cmd.rank][cmd.bank])
            protocol_error($sformatf("ACT to open bank %0d rank %0d", cmd.bank, cmd.rank));
          bank_open[cmd.rank][cmd.bank] = 1'b1;
          act_cycle[cmd.rank][cmd.bank] = cycle;
        end
        CMD_PRE: begin
          if (cmd.all_banks) begin
            for (int b = 0; b < 32; b++) bank_open[cmd.rank][b] = 1'b0;
          end else begin
            bank_open[cmd.rank][cmd.bank] = 1'b0;
          end
        end
        CMD_WR, CMD_RD: begin
          if (cmd.kind == CMD_WR && in_wl(cmd.rank)) begin
            logic [MaxNibbles-1:0] feedback;
            feedback = '0;
            for (int n = 0; n < num_nibbles; n++) feedback[n] = wl_sample(cmd.rank, n);
            wl_due.push_back(cycle + wl_latency);
            wl_queue.push_back(feedback);
            wl_samples++;
            return;
          end
          if (cmd.kind == CMD_RD && in_gate(cmd.rank)) begin
            logic [MaxNibbles-1:0] dqs;
            dqs = '0;
            for (int n = 0; n < num_nibbles; n++) dqs[n] = gate_sample(cmd.rank, n);
            gate_due.push_back(cycle + read_latency);
            gate_queue.push_back(dqs);
            gate_samples++;
          end
          if (!bank_open[cmd.rank][cmd.bank]) begin
            protocol_error($sformatf("%s to closed bank %0d rank %0d", cmd.kind.name(),
                                     cmd.bank, cmd.rank));
          end else if (cycle - act_cycle[cmd.rank][cmd.bank] < trcd_cycles) begin
            protocol_error($sformatf("%s %0d cycles after ACT, tRCD is %0d", cmd.kind.name(),
                                     cycle - act_cycle[cmd.rank][cmd.bank], trcd_cycles));
          end
          if (cmd.kind == CMD_WR) begin
            memory[memory_key(cmd)] = write_burst(cmd, wdata);
          end else begin
            if (cycle - rd_dq_write_cycle[cmd.rank] < settle_cycles)
              protocol_error($sformatf("RD %0d cycles after a read DQ write, settle is %0d",
                                       cycle - rd_dq_write_cycle[cmd.rank], settle_cycles));
            due_queue.push_back(cycle + read_latency);
            data_queue.push_back(read_burst(cmd));
          end
        end
        CMD_MRW: mr[cmd.rank][cmd.mr_addr] = cmd.mr_data;
        CMD_MRR: begin
          due_queue.push_back(cycle + read_latency);
          data_queue.push_back(mrr_burst(cmd));
        end
        default: ;
      endcase
    endfunction

    function void take_write(dly_write_t write);
      int unsigned bit_index;
      delay_writes++;
      if (write.rank >= num_ranks || write.nibble >= num_nibbles ||
          write.field > DLY_HOST_VREF) begin
        protocol_error($sformatf("delay write out of range: rank %0d nibble %0d field %0d",
                                 write.rank, write.nibble, write.field));
        return;
      end
      bit_index = (write.field == DLY_RD_DQ || write.field == DLY_WR_DQ) ? write.bit_sel : 0;
      code[write.rank][write.nibble][bit_index][write.field] = write.code;
      code_written[write.rank][write.nibble][bit_index][write.field] = 1'b1;
      if (write.field == DLY_RD_DQ) rd_dq_write_cycle[write.rank] = cycle;
    endfunction

    // Burst due in this cycle, if any
    function bit pop_read(output burst_t data);
      data = '0;
      if (due_queue.size() != 0 && due_queue[0] <= cycle) begin
        void'(due_queue.pop_front());
        data = data_queue.pop_front();
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit pop_wl(output logic [MaxNibbles-1:0] feedback);
      feedback = '0;
      if (wl_due.size() != 0 && wl_due[0] <= cycle) begin
        void'(wl_due.pop_front());
        feedback = wl_queue.pop_front();
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit pop_gate(output logic [MaxNibbles-1:0] dqs);
      dqs = '0;
      if (gate_due.size() != 0 && gate_due[0] <= cycle) begin
        void'(gate_due.pop_front());
        dqs = gate_queue.pop_front();
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  plant_model plants[MaxSubch];

endpackage

module coc_plant
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_plant_pkg::*;
#(
  parameter int unsigned SubchIndex = 0,
  parameter int unsigned NumNibbles = 10,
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

  input  logic mstr_req_i,
  input  logic mstr_ack_i,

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

  always @(posedge clk_i) begin
    plant_model model;
    burst_t data;
    logic [MaxNibbles-1:0] samples;
    model = plants[SubchIndex];
    rd_valid_o <= 1'b0;
    wl_valid_o <= 1'b0;
    gate_valid_o <= 1'b0;
    if (model != null) begin
      model.cycle++;
      if (cmd_valid_i && cmd_ready_i && cmd_i.subch == SubchIndex)
        model.take_command(cmd_i, burst_t'(cmd_wdata_i));
      if (dly_valid_i && dly_ready_i && dly_write_i.subch == SubchIndex)
        model.take_write(dly_write_i);
      if (model.pop_read(data)) begin
        rd_valid_o <= 1'b1;
        rd_data_o <= data[DataWidth-1:0];
      end
      if (model.pop_wl(samples)) begin
        wl_valid_o <= 1'b1;
        wl_fb_o <= samples[NumNibbles-1:0];
      end
      if (model.pop_gate(samples)) begin
        gate_valid_o <= 1'b1;
        gate_dqs_o <= samples[NumNibbles-1:0];
      end
    end

    // live reads only outside the PHY-master window
    if (model != null && !mstr_req_i && !mstr_ack_i) begin
      bit valid;
      logic [MaxNibbles-1:0][3:0] early;
      logic [MaxNibbles-1:0][3:0] late;
      model.pd_sample(valid, early, late);
      pd_valid_o <= valid;
      for (int n = 0; n < NumNibbles; n++) begin
        pd_early_o[n] <= early[n];
        pd_late_o[n] <= late[n];
      end
    end else if (model != null && model.pd_in_window) begin
      bit valid;
      logic [MaxNibbles-1:0][3:0] early;
      logic [MaxNibbles-1:0][3:0] late;
      model.pd_forced(model.pd_window_force, valid, early, late);
      pd_valid_o <= valid;
      for (int n = 0; n < NumNibbles; n++) begin
        pd_early_o[n] <= early[n];
        pd_late_o[n] <= late[n];
      end
    end else begin
      if (model != null) model.note_net(1'b0, '0, '0);
      pd_valid_o <= 1'b0;
      pd_early_o <= '0;
      pd_late_o <= '0;
    end
  end

endmodule
