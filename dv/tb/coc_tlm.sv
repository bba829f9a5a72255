// Transaction-level reference model of read centering

package coc_tlm_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;

  class read_snapshot;
    bit is_read;
    int unsigned rank;
    int code[];
  endclass

  class rd_center_model;
    int unsigned num_subch;
    int unsigned num_ranks;
    int unsigned num_bits;
    int unsigned num_codes;

    // sweep step as programmed in the table
    logic [15:0] pattern;
    int unsigned threshold;
    int unsigned bursts;
    int unsigned hyst;

    // read DQ code at the PHY per subchannel, rank and DQ, as seen on the delay port
    int rd_dq_code[];
    bit fresh[];
    int last_write[];

    // per code, error sum and burst count of its latest measurement
    int unsigned error_sum[];
    int unsigned burst_count[];

    read_snapshot in_flight[MaxSubch][$];
    int unsigned stray_bursts;

    function new(int unsigned subchs, int unsigned ranks, int unsigned nibbles,
                 int unsigned codes);
      num_subch = subchs;
      num_ranks = ranks;
      num_bits = nibbles * BitsPerNibble;
      num_codes = codes;
      rd_dq_code = new[subchs * ranks * num_bits];
      fresh = new[subchs * ranks * num_bits];
      last_write = new[subchs * ranks * num_bits];
      error_sum = new[subchs * ranks * num_bits * codes];
      burst_count = new[subchs * ranks * num_bits * codes];
      foreach (rd_dq_code[i]) begin
        rd_dq_code[i] = -1;
        fresh[i] = 1'b0;
        last_write[i] = -1;
      end
      stray_bursts = 0;
      set_sweep(16'h0000, 0, 1, 1);
    endfunction

    function int unsigned lane(int unsigned subch, int unsigned rank, int unsigned dq);
      return (subch * num_ranks + rank) * num_bits + dq;
    endfunction

    function void set_sweep(logic [15:0] sweep_pattern, int unsigned sweep_threshold,
                            int unsigned sweep_bursts, int unsigned sweep_hyst);
      pattern = sweep_pattern;
      threshold = sweep_threshold;
      bursts = sweep_bursts;
      hyst = sweep_hyst;
    endfunction

    function void job_begin(int unsigned subch);
      for (int r = 0; r < num_ranks; r++) begin
        for (int d = 0; d < num_bits; d++) begin
          last_write[lane(subch, r, d)] = -1;
          for (int c = 0; c < num_codes; c++) begin
            error_sum[lane(subch, r, d) * num_codes + c] = 0;
            burst_count[lane(subch, r, d) * num_codes + c] = 0;
          end
        end
      end
    endfunction

    function int get_last_write(int unsigned subch, int unsigned rank, int unsigned dq);
      return last_write[lane(subch, rank, dq)];
    endfunction

    function void on_write(dly_write_t write);
      int unsigned index;
      if (write.field != DLY_RD_DQ || write.subch >= num_subch || write.rank >= num_ranks ||
          write.nibble >= num_bits / BitsPerNibble)
        return;
      index = lane(write.subch, write.rank, write.nibble * BitsPerNibble + write.bit_sel);
      rd_dq_code[index] = int'(write.code) % num_codes;
      fresh[index] = 1'b1;
      last_write[index] = int'(write.code);
    endfunction

    // The first read after a write starts a new measurement of that code
    function void on_command(cmd_t cmd);
      read_snapshot snap;
      if (cmd.subch >= num_subch || cmd.rank >= num_ranks) return;
      if (cmd.kind != CMD_RD && cmd.kind != CMD_MRR) return;
      snap = new();
      snap.is_read = cmd.kind == CMD_RD;
      snap.rank = cmd.rank;
      snap.code = new[num_bits];
      for (int d = 0; d < num_bits; d++) begin
        int unsigned index;
        int code;
        index = lane(cmd.subch, cmd.rank, d);
        code = rd_dq_code[index];
        snap.code[d] = code;
        if (snap.is_read && code >= 0 && fresh[index]) begin
          fresh[index] = 1'b0;
          error_sum[index * num_codes + code] = 0;
          burst_count[index * num_codes + code] = 0;
        end
      end
      in_flight[cmd.subch].push_back(snap);
    endfunction

    // Compare of one returned burst against the fixed pattern
    function void on_burst(int unsigned subch, burst_t data);
      read_snapshot snap;
      if (in_flight[subch].size() == 0) begin
        stray_bursts++;
        return;
      end
      snap = in_flight[subch].pop_front();
      if (!snap.is_read) return;
      for (int d = 0; d < num_bits; d++) begin
        int unsigned slot;
        int unsigned errors;
        if (snap.code[d] >= 0) begin
          slot = lane(subch, snap.rank, d) * num_codes + snap.code[d];
          if (burst_count[slot] < bursts) begin
            errors = 0;
            for (int b = 0; b < BeatsPerBurst; b++)
              if (data[b * num_bits + d] != (pattern[b] ^ 1'(d % 2))) errors++;
            error_sum[slot] += errors;
            burst_count[slot]++;
          end
        end
      end
    endfunction

    // Reads cut by a reset return their data while the block ignores it
    function void drop_in_flight();
      foreach (in_flight[s]) in_flight[s].delete();
    endfunction

    // Centre of one bit, or the reason it cannot be predicted
    function eye_t predict(int unsigned subch, int unsigned rank, int unsigned dq,
                           output string issue);
      bit pass[];
      int unsigned base;
      issue = "";
      pass = new[num_codes];
      base = lane(subch, rank, dq) * num_codes;
      for (int c = 0; c < num_codes; c++) begin
        if (burst_count[base + c] < bursts && issue == "")
          issue = $sformatf("code %0d measured with %0d of %0d bursts", c,
                            burst_count[base + c], bursts);
        pass[c] = error_sum[base + c] <= threshold;
      end
      return eye_rule(pass, int'(hyst));
    endfunction

    function string pass_string(int unsigned subch, int unsigned rank, int unsigned dq);
      string text;
      int unsigned base;
      text = "";
      base = lane(subch, rank, dq) * num_codes;
      for (int c = 0; c < num_codes; c++) begin
        if (burst_count[base + c] < bursts) text = {text, "?"};
        else text = {text, (error_sum[base + c] <= threshold) ? "1" : "."};
      end
      return text;
    endfunction
  endclass

  rd_center_model tlm_model;

  // Reference model of the training kinds: the codes the PHY holds, as seen on the delay
  // port, and per code the data compares, leveling feedback and gate samples that came
  // back. Predictions apply the specification's rules to these measurements.
  class dq_snapshot;
    bit is_read;
    int unsigned rank;
    int field_index;
    int code[];
    longint key[];
  endclass

  class nibble_snapshot;
    int unsigned rank;
    longint position[MaxNibbles];
  endclass

  class train_model;
    int unsigned num_subch;
    int unsigned num_ranks;
    int unsigned num_nibbles;
    int unsigned num_bits;
    int unsigned num_codes;

    // table choices told by the test
    byte unsigned wl_addr;
    byte unsigned wl_mask;
    byte unsigned gate_addr;
    byte unsigned gate_mask;
    logic [15:0] pattern;
    int unsigned threshold;
    int unsigned bursts;
    int unsigned hyst;

    // codes at the PHY per subchannel, rank, nibble, bit and field, -1 until written
    int code[];
    bit wl_on[MaxSubch][MaxRanks];
    bit gate_on[MaxSubch][MaxRanks];

    // DQ sweeps of read DQ (index 0) and write DQ (index 1): the field last written picks
    // which one a read measures
    int active_field[MaxSubch];
    bit dq_fresh[];
    int unsigned dq_errors[];
    int unsigned dq_bursts[];
    dq_snapshot dq_flight[MaxSubch][$];

    // leveling feedback per write DQS code
    bit wl_fresh[];
    int unsigned wl_ones[];
    int unsigned wl_count[];
    nibble_snapshot wl_flight[MaxSubch][$];

    // gate samples per gate position coarse * N + fine, the latest measurement of each
    // position and its first complete one. Fine step 0 and fine step N sit on the coarse
    // sample points of c1 - 1 and c1, so the coarse stage reads the first measurement and
    // the fine stage the latest.
    bit gate_fresh[];
    int unsigned gate_ones[longint];
    int unsigned gate_count[longint];
    int unsigned gate_first_ones[longint];
    int unsigned gate_first_count[longint];
    nibble_snapshot gate_flight[MaxSubch][$];

    // 2D rows: read DQS sweeps (0) keyed by the nibble's host Vref, write DQ sweeps (1)
    // by the rank's DRAM Vref, both per bit and code
    byte unsigned vref_addr;
    int dram_vref[MaxSubch][MaxRanks];
    bit row_fresh[];
    int unsigned row_errors[longint];
    int unsigned row_bursts[longint];

    int unsigned stray;

    function new(int unsigned subchs, int unsigned ranks, int unsigned nibbles,
                 int unsigned codes);
      num_subch = subchs;
      num_ranks = ranks;
      num_nibbles = nibbles;
      num_bits = nibbles * BitsPerNibble;
      num_codes = codes;
      code = new[subchs * ranks * num_bits * NumFields];
      dq_fresh = new[2 * subchs * ranks * num_bits];
      dq_errors = new[2 * subchs * ranks * num_bits * codes];
      dq_bursts = new[2 * subchs * ranks * num_bits * codes];
      wl_fresh = new[subchs * ranks * nibbles];
      wl_ones = new[subchs * ranks * nibbles * codes];
      wl_count = new[subchs * ranks * nibbles * codes];
      gate_fresh = new[subchs * ranks * nibbles];
      row_fresh = new[2 * subchs * ranks * num_bits];
      vref_addr = 8'd242;
      foreach (dram_vref[s, r]) dram_vref[s][r] = -1;
      foreach (code[i]) code[i] = -1;
      foreach (wl_on[s, r]) begin
        wl_on[s][r] = 1'b0;
        gate_on[s][r] = 1'b0;
      end
      foreach (active_field[s]) active_field[s] = -1;
      stray = 0;
      clear();
    endfunction

    // Forget every measurement, before a job
    function void clear();
      foreach (dq_fresh[i]) dq_fresh[i] = 1'b0;
      foreach (dq_errors[i]) begin
        dq_errors[i] = 0;
        dq_bursts[i] = 0;
      end
      foreach (wl_fresh[i]) wl_fresh[i] = 1'b0;
      foreach (gate_fresh[i]) gate_fresh[i] = 1'b0;
      foreach (wl_ones[i]) begin
        wl_ones[i] = 0;
        wl_count[i] = 0;
      end
      gate_ones.delete();
      gate_count.delete();
      gate_first_ones.delete();
      gate_first_count.delete();
      foreach (row_fresh[i]) row_fresh[i] = 1'b0;
      row_errors.delete();
      row_bursts.delete();
    endfunction

    function longint row_key(int row_kind, int unsigned subch, int unsigned rank,
                             int unsigned dq, int vref, int phase);
      return ((longint'(dq_lane(row_kind, subch, rank, dq)) * 257 + vref + 1) * num_codes) +
             phase;
    endfunction

    function void set_sweep(logic [15:0] sweep_pattern, int unsigned sweep_threshold,
                            int unsigned sweep_bursts, int unsigned sweep_hyst);
      pattern = sweep_pattern;
      threshold = sweep_threshold;
      bursts = sweep_bursts;
      hyst = sweep_hyst;
    endfunction

    function int unsigned code_index(int unsigned subch, int unsigned rank, int unsigned dq,
                                     dly_field_e field);
      return ((subch * num_ranks + rank) * num_bits + dq) * NumFields + int'(field);
    endfunction

    function int phy_code(int unsigned subch, int unsigned rank, int unsigned nibble,
                          int unsigned bit_index, dly_field_e field);
      return code[code_index(subch, rank, nibble * BitsPerNibble + bit_index, field)];
    endfunction

    function int unsigned dq_lane(int field_index, int unsigned subch, int unsigned rank,
                                  int unsigned dq);
      return ((field_index * num_subch + subch) * num_ranks + rank) * num_bits + dq;
    endfunction

    function int unsigned nibble_lane(int unsigned subch, int unsigned rank,
                                      int unsigned nibble);
      return (subch * num_ranks + rank) * num_nibbles + nibble;
    endfunction

    function longint gate_key(int unsigned subch, int unsigned rank, int unsigned nibble,
                              longint position);
      return longint'(nibble_lane(subch, rank, nibble)) * num_codes * num_codes + position;
    endfunction

    function void on_write(dly_write_t write);
      int unsigned bit_index;
      int unsigned lane;
      if (write.subch >= num_subch || write.rank >= num_ranks || write.nibble >= num_nibbles)
        return;
      bit_index = (write.field == DLY_RD_DQ || write.field == DLY_WR_DQ) ? write.bit_sel : 0;
      code[code_index(write.subch, write.rank, write.nibble * BitsPerNibble + bit_index,
                      write.field)] = int'(write.code) % num_codes;
      lane = nibble_lane(write.subch, write.rank, write.nibble);
      case (write.field)
        DLY_RD_DQ, DLY_WR_DQ: begin
          int field_index;
          field_index = (write.field == DLY_WR_DQ) ? 1 : 0;
          active_field[write.subch] = field_index;
          dq_fresh[dq_lane(field_index, write.subch, write.rank,
                           write.nibble * BitsPerNibble + bit_index)] = 1'b1;
          if (field_index == 1)
            row_fresh[dq_lane(1, write.subch, write.rank,
                              write.nibble * BitsPerNibble + bit_index)] = 1'b1;
        end
        DLY_RD_DQS, DLY_HOST_VREF: begin
          if (write.field == DLY_RD_DQS) active_field[write.subch] = 2;
          for (int b = 0; b < BitsPerNibble; b++)
            row_fresh[dq_lane(0, write.subch, write.rank,
                              write.nibble * BitsPerNibble + b)] = 1'b1;
        end
        DLY_WR_DQS: wl_fresh[lane] = 1'b1;
        DLY_GATE_COARSE, DLY_GATE_FINE: gate_fresh[lane] = 1'b1;
        default: ;
      endcase
    endfunction

    function void on_command(cmd_t cmd);
      int unsigned s;
      s = cmd.subch;
      if (s >= num_subch || cmd.rank >= num_ranks) return;
      case (cmd.kind)
        CMD_MRW: begin
          if (cmd.mr_addr == wl_addr) wl_on[s][cmd.rank] = (cmd.mr_data & wl_mask) != 0;
          if (cmd.mr_addr == gate_addr) gate_on[s][cmd.rank] = (cmd.mr_data & gate_mask) != 0;
          if (cmd.mr_addr == vref_addr) begin
            dram_vref[s][cmd.rank] = cmd.mr_data;
            for (int d = 0; d < num_bits; d++) row_fresh[dq_lane(1, s, cmd.rank, d)] = 1'b1;
          end
        end
        CMD_WR: begin
          if (wl_on[s][cmd.rank]) begin
            nibble_snapshot snap;
            snap = new();
            snap.rank = cmd.rank;
            for (int n = 0; n < num_nibbles; n++) begin
              int unsigned lane;
              int phase;
              lane = nibble_lane(s, cmd.rank, n);
              phase = phy_code(s, cmd.rank, n, 0, DLY_WR_DQS);
              snap.position[n] = phase;
              if (wl_fresh[lane] && phase >= 0) begin
                wl_fresh[lane] = 1'b0;
                wl_ones[lane * num_codes + phase] = 0;
                wl_count[lane * num_codes + phase] = 0;
              end
            end
            wl_flight[s].push_back(snap);
          end
        end
        CMD_RD, CMD_MRR: begin
          dq_snapshot snap;
          snap = new();
          snap.is_read = cmd.kind == CMD_RD && active_field[s] >= 0;
          snap.rank = cmd.rank;
          snap.field_index = active_field[s];
          snap.code = new[num_bits];
          snap.key = new[num_bits];
          for (int d = 0; d < num_bits; d++) begin
            int phase;
            int unsigned lane;
            snap.key[d] = -1;
            if (snap.is_read && snap.field_index >= 1) begin
              int vref;
              int row_phase;
              int row_kind;
              row_kind = (snap.field_index == 2) ? 0 : 1;
              row_phase = (snap.field_index == 2) ?
                          phy_code(s, cmd.rank, d / BitsPerNibble, 0, DLY_RD_DQS) :
                          code[code_index(s, cmd.rank, d, DLY_WR_DQ)];
              vref = (snap.field_index == 2) ?
                     phy_code(s, cmd.rank, d / BitsPerNibble, 0, DLY_HOST_VREF) :
                     dram_vref[s][cmd.rank];
              if (row_phase >= 0) begin
                snap.key[d] = row_key(row_kind, s, cmd.rank, d, vref, row_phase);
                if (row_fresh[dq_lane(row_kind, s, cmd.rank, d)] ||
                    !row_bursts.exists(snap.key[d])) begin
                  row_fresh[dq_lane(row_kind, s, cmd.rank, d)] = 1'b0;
                  row_errors[snap.key[d]] = 0;
                  row_bursts[snap.key[d]] = 0;
                end
              end
            end
            phase = (snap.is_read && snap.field_index <= 1) ?
                    code[code_index(s, cmd.rank, d, (snap.field_index == 1) ? DLY_WR_DQ
                                                                            : DLY_RD_DQ)] :
                    -1;
            snap.code[d] = phase;
            if (phase >= 0) begin
              lane = dq_lane(snap.field_index, s, cmd.rank, d);
              if (dq_fresh[lane]) begin
                dq_fresh[lane] = 1'b0;
                dq_errors[lane * num_codes + phase] = 0;
                dq_bursts[lane * num_codes + phase] = 0;
              end
            end
          end
          dq_flight[s].push_back(snap);
          if (cmd.kind == CMD_RD && gate_on[s][cmd.rank]) begin
            nibble_snapshot gate_snap;
            gate_snap = new();
            gate_snap.rank = cmd.rank;
            for (int n = 0; n < num_nibbles; n++) begin
              int coarse;
              int fine;
              int unsigned lane;
              longint position;
              coarse = phy_code(s, cmd.rank, n, 0, DLY_GATE_COARSE);
              fine = phy_code(s, cmd.rank, n, 0, DLY_GATE_FINE);
              gate_snap.position[n] = -1;
              if (coarse < 0 || fine < 0) continue;
              position = longint'(coarse) * num_codes + fine;
              gate_snap.position[n] = position;
              lane = nibble_lane(s, cmd.rank, n);
              if (gate_fresh[lane]) begin
                gate_fresh[lane] = 1'b0;
                gate_ones[gate_key(s, cmd.rank, n, position)] = 0;
                gate_count[gate_key(s, cmd.rank, n, position)] = 0;
              end
            end
            gate_flight[s].push_back(gate_snap);
          end
        end
        default: ;
      endcase
    endfunction

    // Compare of one returned burst against the fixed pattern of the specification
    function void on_burst(int unsigned subch, burst_t data);
      dq_snapshot snap;
      if (dq_flight[subch].size() == 0) begin
        stray++;
        return;
      end
      snap = dq_flight[subch].pop_front();
      if (!snap.is_read) return;
      for (int d = 0; d < num_bits; d++) begin
        int unsigned slot;
        int unsigned errors;
        if (snap.key[d] >= 0 && row_bursts[snap.key[d]] < bursts) begin
          errors = 0;
          for (int b = 0; b < BeatsPerBurst; b++)
            if (data[b * num_bits + d] != (pattern[b] ^ 1'(d % 2))) errors++;
          row_errors[snap.key[d]] += errors;
          row_bursts[snap.key[d]]++;
        end
        if (snap.code[d] < 0) continue;
        slot = dq_lane(snap.field_index, subch, snap.rank, d) * num_codes + snap.code[d];
        if (dq_bursts[slot] < bursts) begin
          errors = 0;
          for (int b = 0; b < BeatsPerBurst; b++)
            if (data[b * num_bits + d] != (pattern[b] ^ 1'(d % 2))) errors++;
          dq_errors[slot] += errors;
          dq_bursts[slot]++;
        end
      end
    endfunction

    function void on_wl(int unsigned subch, logic [MaxNibbles-1:0] feedback);
      nibble_snapshot snap;
      if (wl_flight[subch].size() == 0) begin
        stray++;
        return;
      end
      snap = wl_flight[subch].pop_front();
      for (int n = 0; n < num_nibbles; n++) begin
        int unsigned slot;
        if (snap.position[n] < 0) continue;
        slot = nibble_lane(subch, snap.rank, n) * num_codes + int'(snap.position[n]);
        if (wl_count[slot] < bursts) begin
          wl_ones[slot] += feedback[n];
          wl_count[slot]++;
        end
      end
    endfunction

    function void on_gate(int unsigned subch, logic [MaxNibbles-1:0] dqs);
      nibble_snapshot snap;
      if (gate_flight[subch].size() == 0) begin
        stray++;
        return;
      end
      snap = gate_flight[subch].pop_front();
      for (int n = 0; n < num_nibbles; n++) begin
        longint key;
        if (snap.position[n] < 0) continue;
        key = gate_key(subch, snap.rank, n, snap.position[n]);
        if (!gate_count.exists(key)) begin
          gate_ones[key] = 0;
          gate_count[key] = 0;
        end
        if (gate_count[key] < bursts) begin
          gate_ones[key] += dqs[n];
          gate_count[key]++;
          if (gate_count[key] == bursts && !gate_first_count.exists(key)) begin
            gate_first_ones[key] = gate_ones[key];
            gate_first_count[key] = gate_count[key];
          end
        end
      end
    endfunction

    // Per-bit center of a read DQ or write DQ sweep
    function eye_t predict_dq(dly_field_e field, int unsigned subch, int unsigned rank,
                              int unsigned dq, output string issue);
      bit pass[];
      int unsigned base;
      issue = "";
      pass = new[num_codes];
      base = dq_lane((field == DLY_WR_DQ) ? 1 : 0, subch, rank, dq) * num_codes;
      for (int c = 0; c < num_codes; c++) begin
        if (dq_bursts[base + c] < bursts && issue == "")
          issue = $sformatf("code %0d measured with %0d of %0d bursts", c, dq_bursts[base + c],
                            bursts);
        pass[c] = dq_errors[base + c] <= threshold;
      end
      return eye_rule(pass, int'(hyst));
    endfunction

    function string dq_string(dly_field_e field, int unsigned subch, int unsigned rank,
                              int unsigned dq);
      string text;
      int unsigned base;
      text = "";
      base = dq_lane((field == DLY_WR_DQ) ? 1 : 0, subch, rank, dq) * num_codes;
      for (int c = 0; c < num_codes; c++) begin
        if (dq_bursts[base + c] < bursts) text = {text, "?"};
        else text = {text, (dq_errors[base + c] <= threshold) ? "1" : "."};
      end
      return text;
    endfunction

    // The fault a DQ sweep of one rank records: the first nibble in order with an empty
    // bit, a dead lane (bit 0) when all four are empty, else an empty eye at its first
    // empty bit. Returns 0 when every bit has an eye.
    function bit predict_dq_fault(dly_field_e field, int unsigned subch, int unsigned rank,
                                  output err_cause_e cause, output int unsigned nibble,
                                  output int unsigned bit_index);
      cause = ERR_EMPTY_EYE;
      nibble = 0;
      bit_index = 0;
      for (int n = 0; n < int'(num_nibbles); n++) begin
        int empties;
        int first;
        empties = 0;
        first = -1;
        for (int b = 0; b < BitsPerNibble; b++) begin
          eye_t eye;
          string issue;
          eye = predict_dq(field, subch, rank, n * BitsPerNibble + b, issue);
          if (issue == "" && eye.empty) begin
            empties++;
            if (first < 0) first = b;
          end
        end
        if (empties != 0) begin
          cause = (empties == BitsPerNibble) ? ERR_DEAD_LANE : ERR_EMPTY_EYE;
          nibble = n;
          bit_index = (empties == BitsPerNibble) ? 0 : first;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // The first nibble of a leveling sweep with no edge, a dead lane
    function bit predict_wl_fault(int unsigned subch, int unsigned rank,
                                  output int unsigned nibble);
      nibble = 0;
      for (int n = 0; n < int'(num_nibbles); n++) begin
        eye_t eye;
        string issue;
        eye = predict_wl(subch, rank, n, issue);
        if (issue == "" && eye.empty) begin
          nibble = n;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Write-leveling edge: the first code of the longest run of majority-one codes
    function eye_t predict_wl(int unsigned subch, int unsigned rank, int unsigned nibble,
                              output string issue);
      bit pass[];
      int unsigned base;
      issue = "";
      pass = new[num_codes];
      base = nibble_lane(subch, rank, nibble) * num_codes;
      for (int c = 0; c < num_codes; c++) begin
        if (wl_count[base + c] < bursts && issue == "")
          issue = $sformatf("write DQS %0d has %0d of %0d samples", c, wl_count[base + c],
                            bursts);
        pass[c] = 2 * wl_ones[base + c] > wl_count[base + c];
      end
      return eye_rule(pass, int'(hyst));
    endfunction

    function string wl_string(int unsigned subch, int unsigned rank, int unsigned nibble);
      string text;
      int unsigned base;
      text = "";
      base = nibble_lane(subch, rank, nibble) * num_codes;
      for (int c = 0; c < num_codes; c++) begin
        if (wl_count[base + c] < bursts) text = {text, "?"};
        else text = {text, (2 * wl_ones[base + c] > wl_count[base + c]) ? "1" : "."};
      end
      return text;
    endfunction

    // Gate position of step k of a stage: the coarse stage samples k * N + N/2, the fine
    // stage starts half a cycle ahead of the coarse edge's sample point
    function longint gate_position(bit fine_stage, int coarse_edge, int step);
      if (fine_stage) return longint'(coarse_edge) * num_codes - num_codes / 2 + step;
      return longint'(step) * num_codes + num_codes / 2;
    endfunction

    // First step k of a stage whose steps k to k + H - 1 all pass on a strict majority of
    // ones, -1 when there is none
    function int gate_stage_edge(int unsigned subch, int unsigned rank, int unsigned nibble,
                                 bit fine_stage, int coarse_edge, int steps,
                                 output string issue);
      issue = "";
      for (int k = 0; k + int'(hyst) - 1 < steps; k++) begin
        bit all_pass;
        all_pass = 1'b1;
        for (int j = 0; j < int'(hyst); j++) begin
          int state;
          state = gate_step_pass(subch, rank, nibble, fine_stage, coarse_edge, k + j);
          if (state < 0) begin
            issue = $sformatf("%s step %0d (position %0d) not measured",
                              fine_stage ? "fine" : "coarse", k + j,
                              gate_position(fine_stage, coarse_edge, k + j));
            return -1;
          end
          if (state == 0) all_pass = 1'b0;
        end
        if (all_pass) return k;
      end
      return -1;
    endfunction

    // One step of a stage: 1 on a strict majority of ones, 0 without, -1 when not measured
    function int gate_step_pass(int unsigned subch, int unsigned rank, int unsigned nibble,
                                bit fine_stage, int coarse_edge, int step);
      longint key;
      key = gate_key(subch, rank, nibble, gate_position(fine_stage, coarse_edge, step));
      if (!fine_stage) begin
        if (!gate_first_count.exists(key)) return -1;
        return (2 * gate_first_ones[key] > gate_first_count[key]) ? 1 : 0;
      end
      if (!gate_count.exists(key) || gate_count[key] < bursts) return -1;
      return (2 * gate_ones[key] > gate_count[key]) ? 1 : 0;
    endfunction

    function string gate_string(int unsigned subch, int unsigned rank, int unsigned nibble,
                                bit fine_stage, int coarse_edge, int steps);
      string text;
      text = "";
      for (int k = 0; k < steps; k++)
        case (gate_step_pass(subch, rank, nibble, fine_stage, coarse_edge, k))
          1: text = {text, "1"};
          0: text = {text, "."};
          default: text = {text, "?"};
        endcase
      return text;
    endfunction

    // Gate pair by the two-stage search: the coarse edge c1 (a dead lane at step 0 or with
    // none), then the fine edge k over N + 2H - 1 steps from c1 * N - N/2. Returns 1 with the
    // committed pair, 0 for a dead lane, and 0 with an issue when steps were not measured.
    function bit predict_gate(int unsigned subch, int unsigned rank, int unsigned nibble,
                              output int coarse_edge, output int coarse, output int fine,
                              output string issue);
      int step;
      longint position;
      coarse = -1;
      fine = -1;
      coarse_edge = gate_stage_edge(subch, rank, nibble, 1'b0, 0, num_codes, issue);
      if (issue != "" || coarse_edge <= 0) return 1'b0;
      step = gate_stage_edge(subch, rank, nibble, 1'b1, coarse_edge, num_codes + 2 * hyst - 1,
                             issue);
      if (issue != "" || step < 0) return 1'b0;
      position = gate_position(1'b1, coarse_edge, step);
      coarse = int'(position / num_codes);
      fine = int'(position % num_codes);
      return 1'b1;
    endfunction

    // Composite row interval of one nibble: every bit passes. Read rows sweep read DQS
    // codes, write rows sweep write DQ at q_b + c - N/2 around each bit's committed code.
    function eye_t row_interval(int row_kind, int unsigned subch, int unsigned rank,
                                int unsigned nibble, int vref, int unsigned base[MaxBits],
                                output string issue);
      bit pass[];
      issue = "";
      pass = new[num_codes];
      for (int c = 0; c < int'(num_codes); c++) begin
        pass[c] = 1'b1;
        for (int b = 0; b < BitsPerNibble; b++) begin
          int unsigned d;
          int phase;
          longint key;
          d = nibble * BitsPerNibble + b;
          phase = (row_kind == 0) ? c : (int'(base[d]) + c + int'(num_codes / 2)) %
                                        int'(num_codes);
          key = row_key(row_kind, subch, rank, d, vref, phase);
          if (!row_bursts.exists(key) || row_bursts[key] < bursts) begin
            if (issue == "")
              issue = $sformatf("nibble %0d Vref %0d code %0d not measured", nibble, vref, c);
            pass[c] = 1'b0;
          end else if (row_errors[key] > threshold) begin
            pass[c] = 1'b0;
          end
        end
      end
      return eye_rule(pass, int'(hyst));
    endfunction

    // Cut of two arcs on the circle: empty if either is, the other one if one is whole,
    // else the longer common piece, the one at the start of j on a tie
    function eye_t cut_arcs(eye_t j, eye_t i);
      eye_t result;
      int best_start;
      int best_len;
      int run_start;
      int run_len;
      result.empty = 1'b1;
      result.start = 0;
      result.width = 0;
      result.center = 0;
      if (j.empty || i.empty) return result;
      if (i.width >= int'(num_codes)) return j;
      if (j.width >= int'(num_codes)) return i;
      best_start = 0;
      best_len = 0;
      run_len = 0;
      run_start = 0;
      for (int k = 0; k <= j.width; k++) begin
        bit common;
        int c;
        c = (j.start + k) % int'(num_codes);
        common = (k < j.width) &&
                 ((((c - i.start) % int'(num_codes)) + int'(num_codes)) % int'(num_codes) <
                  i.width);
        if (common) begin
          if (run_len == 0) run_start = c;
          run_len++;
        end else if (run_len != 0) begin
          if (run_len > best_len) begin
            best_len = run_len;
            best_start = run_start;
          end
          run_len = 0;
        end
      end
      if (best_len == 0) return result;
      result.empty = 1'b0;
      result.start = best_start;
      result.width = best_len;
      return result;
    endfunction

    // Fold of the rows by the largest square, equal sides broken by the larger k*K plus
    // length of J. Returns the chosen row and, per nibble, the timing code and side on the
    // chosen stack. shared picks one stack for every nibble by the smallest nibble side,
    // and its sum takes the smallest length of J. The code is the middle of J(a, b) for an
    // odd height k. For an even one it is the middle of J(a, b - 1), whose rows center on
    // row b - k/2, when that lies in J(a, b), and the middle of J(a, b) otherwise.
    function bit fold_rows(int row_kind, int unsigned subch, int unsigned rank, int first_row,
                           int row_count, int row_step, int codes_per_row, bit shared,
                           int unsigned base[MaxBits], output int chosen_row,
                           output int nibble_row[MaxNibbles], output int center[MaxNibbles],
                           output int side[MaxNibbles], output string issue);
      eye_t rows[MaxNibbles][$];
      int best_side[MaxNibbles];
      int best_sum[MaxNibbles];
      int best_row[MaxNibbles];
      int best_rank_side;
      int best_rank_sum;
      int modulus;
      modulus = (row_kind == 0) ? int'(num_codes) : 256;
      issue = "";
      chosen_row = -1;
      for (int n = 0; n < int'(num_nibbles); n++) begin
        best_side[n] = 0;
        best_sum[n] = 0;
        best_row[n] = -1;
        center[n] = -1;
        side[n] = 0;
        for (int r = 0; r < row_count; r++) begin
          string row_issue;
          rows[n].push_back(row_interval(row_kind, subch, rank, n,
                                         (first_row + r * row_step) % modulus, base,
                                         row_issue));
          if (row_issue != "" && issue == "") issue = $sformatf("row %0d: %s", r, row_issue);
        end
      end
      best_rank_side = 0;
      best_rank_sum = 0;
      for (int b = 0; b < row_count; b++) begin
        eye_t stack[MaxNibbles];
        eye_t lower[MaxNibbles];
        eye_t middle[MaxNibbles];
        for (int n = 0; n < int'(num_nibbles); n++) stack[n] = rows[n][b];
        for (int a = b; a >= 0; a--) begin
          int k;
          int rank_side;
          int rank_width;
          int nibble_side[MaxNibbles];
          int nibble_sum;
          k = b - a + 1;
          rank_side = 1 << 30;
          rank_width = 1 << 30;
          for (int n = 0; n < int'(num_nibbles); n++) begin
            if (a < b) begin
              stack[n] = cut_arcs(stack[n], rows[n][a]);
              lower[n] = (a == b - 1) ? rows[n][a] : cut_arcs(lower[n], rows[n][a]);
            end
            middle[n] = stack[n];
            if (k % 2 == 0 && !lower[n].empty && !stack[n].empty) begin
              int lower_code;
              lower_code = (lower[n].start + (lower[n].width - 1) / 2) % int'(num_codes);
              if ((lower_code - stack[n].start + int'(num_codes)) % int'(num_codes) <
                  stack[n].width)
                middle[n] = lower[n];
            end
            nibble_side[n] = stack[n].empty ? 0 :
                             ((k * codes_per_row < stack[n].width) ? k * codes_per_row :
                              stack[n].width);
            if (nibble_side[n] < rank_side) rank_side = nibble_side[n];
            if ((stack[n].empty ? 0 : stack[n].width) < rank_width)
              rank_width = stack[n].empty ? 0 : stack[n].width;

            // equal sides go to the larger k*K plus length of J
            nibble_sum = k * codes_per_row + (stack[n].empty ? 0 : stack[n].width);
            if (!shared && (nibble_side[n] > best_side[n] ||
                            (nibble_side[n] == best_side[n] && nibble_side[n] > 0 &&
                             nibble_sum > best_sum[n]))) begin
              best_side[n] = nibble_side[n];
              best_sum[n] = nibble_sum;
              best_row[n] = b - k / 2;
              center[n] = (middle[n].start + (middle[n].width - 1) / 2) % int'(num_codes);
              side[n] = nibble_side[n];
            end
          end
          if (shared && (rank_side > best_rank_side ||
                         (rank_side == best_rank_side && rank_side > 0 &&
                          k * codes_per_row + rank_width > best_rank_sum))) begin
            best_rank_side = rank_side;
            best_rank_sum = k * codes_per_row + rank_width;
            chosen_row = b - k / 2;
            for (int n = 0; n < int'(num_nibbles); n++) begin
              center[n] = (middle[n].start + (middle[n].width - 1) / 2) % int'(num_codes);
              side[n] = nibble_side[n];
            end
          end
        end
      end
      for (int n = 0; n < int'(num_nibbles); n++) nibble_row[n] = shared ? chosen_row : best_row[n];
      if (!shared) begin
        for (int n = 0; n < int'(num_nibbles); n++) if (best_side[n] == 0) center[n] = -1;
        return 1'b1;
      end
      return best_rank_side > 0;
    endfunction
  endclass

  train_model train_tlm;

  // The fence flag may follow the cause by a register stage or two. This is our
  // assumption, since the specification gives the cycle of the fence but not of the flag.
  localparam int unsigned FenceFlagLatency = 2;

  // The specification's bound from a missed acknowledge change to the fence
  localparam int unsigned FenceBound = 2048;

  // Event that starts the clock of a predicted fence
  typedef enum int {
    REF_MSTR_RISE,
    REF_MSTR_FALL,
    REF_UPD_FALL,
    REF_MSTR_ACK_DROP,
    REF_UPD_ACK_RISE,
    REF_MSTR_ACK_FALL,
    REF_UPD_ACK_DROP,
    REF_PORT_STALL
  } fence_ref_e;

  // Predicted fences: which subchannel, which cause, and the latest cycle of the flag
  class fence_model;
    int unsigned num_subch;
    bit armed[MaxSubch];
    fence_ref_e reference[MaxSubch];
    err_cause_e cause[MaxSubch];
    int unsigned allowance[MaxSubch];
    longint ref_cycle[MaxSubch];
    longint deadline[MaxSubch];
    longint fence_cycle[MaxSubch];
    bit fenced_q[MaxSubch];
    bit mstr_req_q[MaxSubch];
    bit mstr_ack_q[MaxSubch];
    bit upd_req_q[MaxSubch];
    bit upd_ack_q[MaxSubch];
    string error;

    function new(int unsigned subchs);
      num_subch = subchs;
      clear();
    endfunction

    function void clear();
      for (int s = 0; s < MaxSubch; s++) begin
        armed[s] = 1'b0;
        ref_cycle[s] = -1;
        deadline[s] = -1;
        fence_cycle[s] = -1;
        fenced_q[s] = 1'b0;
        mstr_req_q[s] = 1'b0;
        mstr_ack_q[s] = 1'b0;
        upd_req_q[s] = 1'b0;
        upd_ack_q[s] = 1'b0;
      end
      error = "";
    endfunction

    // The fence must follow the next reference event within the allowance
    function void predict(int unsigned subch, err_cause_e fence_cause, fence_ref_e ref_event,
                          int unsigned ref_allowance);
      armed[subch] = 1'b1;
      cause[subch] = fence_cause;
      reference[subch] = ref_event;
      allowance[subch] = ref_allowance;
      ref_cycle[subch] = -1;
      deadline[subch] = -1;
      fence_cycle[subch] = -1;
    endfunction

    function void complain(string what);
      if (error == "") error = what;
    endfunction

    // A port stall is counted by the test, which starts the clock when the count passes
    // the limit
    function void reference_seen(int unsigned subch, longint cycle);
      if (!armed[subch] || ref_cycle[subch] >= 0) return;
      ref_cycle[subch] = cycle;
      deadline[subch] = cycle + allowance[subch] + FenceFlagLatency;
    endfunction

    function longint latency(int unsigned subch);
      return (fence_cycle[subch] < 0 || ref_cycle[subch] < 0) ? -1 :
             fence_cycle[subch] - ref_cycle[subch];
    endfunction

    function void sample(longint cycle, logic [MaxSubch-1:0] mstr_req,
                         logic [MaxSubch-1:0] mstr_ack, logic [MaxSubch-1:0] upd_req,
                         logic [MaxSubch-1:0] upd_ack, logic [MaxSubch-1:0] fenced);
      for (int s = 0; s < num_subch; s++) begin
        // a sequencer fence follows the end of whichever window found the fault, so every
        // acknowledge fall restarts its clock and only the latency is checked
        if (armed[s] && reference[s] == REF_MSTR_ACK_FALL && !mstr_ack[s] && mstr_ack_q[s])
          ref_cycle[s] = cycle;
        if (armed[s] && ref_cycle[s] < 0) begin
          bit seen;
          case (reference[s])
            REF_MSTR_RISE: seen = mstr_req[s] && !mstr_req_q[s];
            REF_MSTR_FALL: seen = !mstr_req[s] && mstr_req_q[s];
            REF_UPD_FALL: seen = !upd_req[s] && upd_req_q[s];
            REF_MSTR_ACK_DROP: seen = !mstr_ack[s] && mstr_ack_q[s] && mstr_req[s];
            REF_UPD_ACK_RISE: seen = upd_ack[s] && !upd_ack_q[s];
            REF_MSTR_ACK_FALL: seen = 1'b0;
            REF_UPD_ACK_DROP: seen = !upd_ack[s] && upd_ack_q[s] && upd_req[s];
            REF_PORT_STALL: seen = 1'b0;
            default: seen = 1'b0;
          endcase
          if (seen) begin
            ref_cycle[s] = cycle;
            deadline[s] = cycle + allowance[s] + FenceFlagLatency;
          end
        end

        if (fenced[s] && !fenced_q[s]) begin
          if (!armed[s])
            complain($sformatf("subch %0d fenced at cycle %0d with no fence predicted", s, cycle));
          else if (ref_cycle[s] < 0)
            complain($sformatf("subch %0d fenced at cycle %0d before its cause (%s)", s, cycle,
                               reference[s].name()));
          else fence_cycle[s] = cycle;
          armed[s] = 1'b0;
        end

        if (armed[s] && deadline[s] >= 0 && cycle > deadline[s])
          complain($sformatf("subch %0d not fenced by cycle %0d (%s at cycle %0d, allowance %0d)",
                             s, deadline[s], reference[s].name(), ref_cycle[s], allowance[s]));

        fenced_q[s] = fenced[s];
        mstr_req_q[s] = mstr_req[s];
        mstr_ack_q[s] = mstr_ack[s];
        upd_req_q[s] = upd_req[s];
        upd_ack_q[s] = upd_ack[s];
      end
    endfunction
  endclass

  // Delay-write stall cycles by the rule of Port stalls, seen at the pins. The sequencer
  // and tracking each have one slot at the port, and a write of a subchannel comes from
  // the sequencer while its PHY-master handshake is up. A write waits from its first
  // cycle on offer until it transfers, also in cycles in which the other source's write
  // is on offer, and each cycle it waits counts for its own window, except its first
  // cycle on offer when the other source was not on offer in the cycle before, and the
  // cycle right after a transfer of its own source. A write stops waiting when it is
  // dropped: in the fence cycle after its window's count passed the limit (`dropping`),
  // or once its window is no longer live.
  localparam int SourceSeq = 0;
  localparam int SourceTrack = 1;

  class dly_stall_rule;
    bit waiting[2];
    int unsigned waiting_subch[2];
    bit transfer_before[2];
    int offered_before;

    // windows that count in the cycle last sampled, by subchannel
    bit counts[MaxSubch];

    function new();
      clear();
    endfunction

    function void clear();
      for (int x = 0; x < 2; x++) begin
        waiting[x] = 1'b0;
        waiting_subch[x] = 0;
        transfer_before[x] = 1'b0;
      end
      offered_before = -1;
      foreach (counts[s]) counts[s] = 1'b0;
    endfunction

    // One cycle of the port, sampled at the edge that ends it
    function void sample(logic [MaxSubch-1:0] mstr_req, logic [MaxSubch-1:0] mstr_ack,
                         logic [MaxSubch-1:0] upd_req, logic [MaxSubch-1:0] upd_ack,
                         logic dly_valid, logic dly_ready, int unsigned dly_subch,
                         logic [MaxSubch-1:0] dropping);
      int offered;
      foreach (counts[s]) counts[s] = 1'b0;
      offered = -1;
      if (dly_valid && dly_subch < MaxSubch)
        offered = (mstr_req[dly_subch] || mstr_ack[dly_subch]) ? SourceSeq : SourceTrack;
      for (int x = 0; x < 2; x++) begin
        bit on_offer;
        bit live;
        bit waits;
        bit first;
        int unsigned subch;
        on_offer = offered == x;
        subch = on_offer ? dly_subch : waiting_subch[x];
        live = ((x == SourceSeq) ? mstr_req[subch] && mstr_ack[subch] :
                                   upd_req[subch] && upd_ack[subch]) && !dropping[subch];
        waits = on_offer ? !dly_ready : waiting[x] && live;
        first = on_offer && (!waiting[x] || waiting_subch[x] != dly_subch);
        if (waits && !transfer_before[x] && !(first && offered_before != 1 - x))
          counts[subch] = 1'b1;
        transfer_before[x] = on_offer && dly_ready;
        if (on_offer) begin
          waiting[x] = !dly_ready;
          waiting_subch[x] = dly_subch;
        end else if (!live) begin
          waiting[x] = 1'b0;
        end
      end
      offered_before = offered;
    endfunction
  endclass

  // Port stalls counted at the pins by the rule of Port stalls, one count per window: a
  // slice from its request rise to its fall, a PHY-update window from its acknowledge
  // rise to its request fall. A cycle counts for a window when its command is on offer
  // with cmd_ready_i low, or when a write of the window waits by the delay-write rule
  // above. A write of another window never counts for it. When a count passes the
  // limit latched at the window's start, the model predicts the port-stall fence of
  // that subchannel alone.
  // The fence follows a count past the limit in the next cycle
  localparam int unsigned StallFenceAllowance = 1;

  class port_stall_model;
    int unsigned num_subch;
    int unsigned port_stall;
    bit predict_on;
    bit trace;
    fence_model fences;
    longint label;

    bit slice_open[MaxSubch];
    bit upd_open[MaxSubch];
    bit upd_ack_q[MaxSubch];
    dly_stall_rule dly_rule;
    longint count[MaxSubch];
    longint limit[MaxSubch];
    longint window_start[MaxSubch];
    longint passed_at[MaxSubch];

    // figures per subchannel since the last clear
    int unsigned windows[MaxSubch];
    int unsigned stalled_windows[MaxSubch];
    longint worst_count[MaxSubch];
    int unsigned passes[MaxSubch];

    function new(int unsigned subchs);
      num_subch = subchs;
      port_stall = 16;
      predict_on = 1'b0;
      trace = $test$plusargs("stall_trace");
      fences = null;
      label = 0;
      dly_rule = new();
      on_reset();
      clear_figures();
    endfunction

    function void on_reset();
      dly_rule.clear();
      for (int s = 0; s < MaxSubch; s++) begin
        slice_open[s] = 1'b0;
        upd_open[s] = 1'b0;
        upd_ack_q[s] = 1'b0;
        count[s] = 0;
        limit[s] = port_stall;
        window_start[s] = -1;
        passed_at[s] = -1;
      end
    endfunction

    function void clear_figures();
      for (int s = 0; s < MaxSubch; s++) begin
        windows[s] = 0;
        stalled_windows[s] = 0;
        worst_count[s] = 0;
        passes[s] = 0;
      end
    endfunction

    function void close_window(int unsigned s);
      if (trace) $display("stall model: cycle %0d subch %0d window from %0d closed, count %0d",
                          label, s, window_start[s], count[s]);
      windows[s]++;
      if (count[s] != 0) stalled_windows[s]++;
      if (count[s] > worst_count[s]) worst_count[s] = count[s];
      window_start[s] = -1;
    endfunction

    function void open_window(int unsigned s);
      if (trace) $display("stall model: cycle %0d subch %0d window opened", label, s);
      count[s] = 0;
      limit[s] = port_stall;
      window_start[s] = label;
      passed_at[s] = -1;
    endfunction

    // Windows fenced for a port stall in the cycle of `label`, which drop their write
    function logic [MaxSubch-1:0] dropping_now();
      logic [MaxSubch-1:0] mask;
      mask = '0;
      for (int s = 0; s < num_subch; s++) mask[s] = passed_at[s] >= 0 && passed_at[s] == label - 1;
      return mask;
    endfunction

    // One cycle of the ports, sampled at the edge that ends it
    function void sample(logic rst_n, logic [MaxSubch-1:0] mstr_req,
                         logic [MaxSubch-1:0] mstr_ack, logic [MaxSubch-1:0] upd_req,
                         logic [MaxSubch-1:0] upd_ack, logic cmd_valid, logic cmd_ready,
                         int unsigned cmd_subch, logic dly_valid, logic dly_ready,
                         int unsigned dly_subch);
      if (!rst_n) begin
        on_reset();
        label++;
        return;
      end
      dly_rule.sample(mstr_req, mstr_ack, upd_req, upd_ack, dly_valid, dly_ready, dly_subch,
                      dropping_now());
      for (int s = 0; s < num_subch; s++) begin
        bit counts;

        // windows
        if (mstr_req[s] && !slice_open[s]) open_window(s);
        if (!mstr_req[s] && slice_open[s]) close_window(s);
        slice_open[s] = mstr_req[s];
        if (upd_req[s] && upd_ack[s] && !upd_ack_q[s] && !upd_open[s]) begin
          open_window(s);
          upd_open[s] = 1'b1;
        end
        if (!upd_req[s] && upd_open[s]) begin
          close_window(s);
          upd_open[s] = 1'b0;
        end
        upd_ack_q[s] = upd_ack[s];

        // stall cycles of the window
        counts = dly_rule.counts[s] || (slice_open[s] && cmd_valid && !cmd_ready && cmd_subch == s);
        if ((slice_open[s] || upd_open[s]) && counts) begin
          count[s]++;
          if (trace)
            $display("stall model: cycle %0d subch %0d %s window from %0d counts %0d", label, s,
                     slice_open[s] ? "slice" : "update", window_start[s], count[s]);
          if (count[s] == limit[s] + 1 && passed_at[s] < 0) begin
            passed_at[s] = label;
            passes[s]++;
            if (predict_on && fences != null) begin
              fences.predict(s, ERR_PORT_STALL, REF_PORT_STALL, StallFenceAllowance);
              fences.reference_seen(s, label);
            end
          end
        end
      end
      label++;
    endfunction
  endclass

  port_stall_model stall_model;

  // One delay write as seen at the port
  typedef struct {
    longint cycle;
    int unsigned rank;
    int unsigned nibble;
    int unsigned bit_sel;
    dly_field_e field;
    int unsigned code;
    bit tracking;
  } port_write_t;

  // What a run leaves on each subchannel, kept to compare a faulty run with a clean one
  class run_record;
    port_write_t writes[MaxSubch][$];
    int unsigned tracking_writes[MaxSubch];
    int unsigned update_count[MaxSubch];
    int unsigned refusal_count[MaxSubch];
    logic [31:0] status_before[MaxSubch];
    logic [31:0] status_after[MaxSubch];
    int unsigned final_code[MaxSubch][MaxRanks][MaxNibbles];
    longint start_cycle;

    function new();
      for (int s = 0; s < MaxSubch; s++) begin
        tracking_writes[s] = 0;
        update_count[s] = 0;
        refusal_count[s] = 0;
      end
    endfunction

    function void add(int unsigned subch, port_write_t write);
      writes[subch].push_back(write);
      if (write.tracking) tracking_writes[subch]++;
    endfunction

    // Codes, queues and update counts of one subchannel against a clean run
    function string compare(run_record clean, int unsigned subch, int unsigned ranks,
                            int unsigned nibbles);
      int unsigned common;
      if (tracking_writes[subch] * 100 <= clean.tracking_writes[subch] * 99 &&
          clean.tracking_writes[subch] != 0)
        return $sformatf("subch %0d: %0d tracking writes against %0d in the clean run", subch,
                         tracking_writes[subch], clean.tracking_writes[subch]);
      if (clean.tracking_writes[subch] == 0)
        return $sformatf("subch %0d: no tracking writes in the clean run", subch);
      if (status_before[subch][13:8] != clean.status_before[subch][13:8] ||
          status_after[subch][13:8] != clean.status_after[subch][13:8] ||
          status_after[subch][13:8] != status_before[subch][13:8])
        return $sformatf("subch %0d: queue levels 0x%02h then 0x%02h, clean run 0x%02h then 0x%02h",
                         subch, status_before[subch][13:8], status_after[subch][13:8],
                         clean.status_before[subch][13:8], clean.status_after[subch][13:8]);
      // code sequence of every rank, nibble and field, so that a move landing one batch
      // later is not taken for a different code
      for (int r = 0; r < ranks; r++) begin
        for (int n = 0; n < nibbles; n++) begin
          int unsigned mine[$];
          int unsigned theirs[$];
          foreach (writes[subch][i])
            if (writes[subch][i].rank == r && writes[subch][i].nibble == n &&
                writes[subch][i].tracking)
              mine.push_back(writes[subch][i].code);
          foreach (clean.writes[subch][i])
            if (clean.writes[subch][i].rank == r && clean.writes[subch][i].nibble == n &&
                clean.writes[subch][i].tracking)
              theirs.push_back(clean.writes[subch][i].code);
          common = (mine.size() < theirs.size()) ? mine.size() : theirs.size();
          for (int i = 0; i < common; i++)
            if (mine[i] != theirs[i])
              return $sformatf("subch %0d rank %0d nibble %0d: move %0d wrote %0d, clean run %0d",
                               subch, r, n, i, mine[i], theirs[i]);
          if (int'(theirs.size()) - int'(mine.size()) > 1)
            return $sformatf("subch %0d rank %0d nibble %0d: %0d moves, clean run %0d", subch, r,
                             n, mine.size(), theirs.size());
        end
      end
      return "";
    endfunction
  endclass


  // Grants of the engine predicted from the Scheduling section's round robin, deficits,
  // budgets and eligibility. Settings and submits are taken from the APB writes that
  // complete without pslverr, job ends from the job-done interrupt, charges from the
  // DFI pins. Readings where the specification leaves a choice open:
  //  - A visit credits the quantum before the deficit is tested, so a new job (deficit 0)
  //    is granted at its first visit and a pass needs deficit plus quantum not positive.
  //  - The candidate may be chosen at any cycle between the previous grant and this
  //    one, so a subchannel whose eligibility or readiness changed in that time may be
  //    granted or passed over. Every other choice is exact.
  //  - Budget windows start at the release of reset, which the synchronizer delays by a
  //    few cycles. Each of BudgetPhases origins is kept, and a limit is checked against
  //    the largest one.
  //  - While a subchannel has no job its deficit stays 0, and a window is charged to the
  //    deficit only while the job it was opened for is in hand, so a cleanup window is not
  //    taken from a job submitted meanwhile.
  //  - Readiness is an open PHY-update window (request and acknowledge high).
  //  - A grant that passes over a candidate unable to raise its request is a stand-in
  //    grant. The round-robin pointer stays on the candidate, and the stand-in is the first
  //    ready subchannel after the second pointer, which moves past each stand-in. The
  //    stand-in is credited its quantum like any grant, and passes are not credited.
  //  - A grant to a subchannel that may have been the candidate is taken as its turn.
  //  - A dirty record after a lost window makes a subchannel eligible without a job. The
  //    test that loses the window sets dirty and clears it when the cleanup has run.
  //  - Stall cycles of a slice are counted at the pins, from the request rise to its fall:
  //    a cycle with a command of the owner on offer and cmd_ready_i low, or with a write
  //    of the owner waiting by the delay-write rule of the port-stall model.
  //  - A job end inside a slice (Job ends inside a slice) is seen as the rise of the
  //    job-done interrupt, a few cycles after the sequencer's test, so the cycles left
  //    at the test are known within ChainSlack. The next job starts in the slice when
  //    the head job of the queues was submitted before the test, the slice did not
  //    begin with a cleanup, and both the pass start of a new kind with the two
  //    hand-off cycles and then its first prologue with the epilogue and 16 cycles
  //    fit. The scan between the
  //    two checks takes at most the pass start. A start is seen as a command of the
  //    owner after the job end, so a job whose first prologue has none is not judged,
  //    and a job end reported with the release counts as one with no start. Where the
  //    figures leave it open either is accepted.
  localparam int unsigned BudgetPhases = 4;
  // swing past slice_min and the port-stall limit: the 16-cycle tail margin and the
  // 16-cycle overrun margin
  localparam int unsigned DeficitSwing = 32;
  localparam int unsigned OverrunMargin = 16;
  localparam int unsigned ChainSlack = 4;
  localparam int unsigned ChainHandoff = 2;

  // Register reset values that the scheduling rules read
  localparam int unsigned ResetQuantumUnit = 135;
  localparam int unsigned ResetBudgetWindow = 65536;
  localparam int unsigned ResetSliceMin = 444;
  localparam int unsigned ResetReleaseAllow = 64;
  localparam int unsigned ResetPortStall = 16;
  localparam int unsigned ResetWeight = 4;
  localparam int unsigned ResetBudget = 65536;
  localparam int unsigned ResetSliceMax = 4096;
  localparam int unsigned ResetAckTimeout = 64;
  localparam int unsigned ResetReleaseTimeout = 32;
  localparam int unsigned ResetDataTimeout = 32;

  localparam int unsigned NumClasses = 3;
  localparam int unsigned StepEntries = 32;

  // A job as submitted, with the cycle its submit completed
  typedef struct {
    logic [NumKinds-1:0] kinds;
    logic [MaxRanks-1:0] ranks;
    longint at;
  } job_word_t;

  // What a job end inside a slice must be followed by
  typedef enum int {CHAIN_NONE, CHAIN_NO, CHAIN_YES, CHAIN_OPEN} chain_e;

  class grant_model;
    int unsigned num_subch;
    int unsigned num_nibbles;
    bit active;
    bit trace;

    // with defer set, a disagreement is recorded and the run goes on
    bit defer;
    int unsigned limit_overruns;
    int unsigned deferred;
    string first_deferred;

    // settings as written at the APB
    bit engine_enable;
    int unsigned quantum_unit;
    int unsigned budget_window;
    int unsigned slice_min;
    int unsigned release_allow;
    int unsigned port_stall;
    bit page_enable[MaxSubch];
    int unsigned weight[MaxSubch];
    int unsigned budget[MaxSubch];
    int unsigned slice_max[MaxSubch];
    int unsigned ack_timeout[MaxSubch];
    int unsigned release_timeout[MaxSubch];
    bit irq_job_only[MaxSubch];
    int unsigned data_timeout[MaxSubch];
    logic [63:0] step_entry[NumKinds][StepEntries];
    logic [31:0] step_low;

    // queues, deficits and budgets
    int unsigned outstanding[MaxSubch];
    job_word_t queued[MaxSubch][NumClasses][$];
    job_word_t active_job[MaxSubch];
    bit has_active[MaxSubch];
    bit dirty[MaxSubch];
    longint deficit[MaxSubch];
    longint used[MaxSubch][BudgetPhases];
    longint used_window[MaxSubch][BudgetPhases];
    longint reset_release;

    // decision window since the previous grant: 0 seen low, 1 seen high
    bit [1:0] wait_seen[MaxSubch];
    bit [1:0] ready_seen[MaxSubch];
    int rr_last;
    int stand_in_last;
    int owner;
    bit first_grant;

    // slice under way
    longint rise_cycle[MaxSubch];
    longint limit_high[MaxSubch];
    longint stall_cycles[MaxSubch];
    longint worst_stall[MaxSubch];
    dly_stall_rule dly_rule;
    bit req_q[MaxSubch];
    bit ack_q[MaxSubch];
    bit window_for_job[MaxSubch];
    bit irq_q[MaxSubch];
    bit fenced_q[MaxSubch];

    // job ends inside a slice, and the start expected after each
    bit slice_cleanup[MaxSubch];
    chain_e chain_expect[MaxSubch];
    bit chain_seen[MaxSubch];
    int tried_class[MaxSubch];
    longint chain_end_at[MaxSubch];
    string chain_why[MaxSubch];
    int unsigned chain_counts[4];
    int unsigned chains_started;
    longint last_rise[MaxSubch];
    longint last_fall[MaxSubch];
    longint now_cycle;

    // APB write in flight
    bit apb_busy;

    // figures
    int unsigned grants;
    int unsigned exact;
    int unsigned open_choices;
    int unsigned substitutes;
    bit last_substitute;
    int unsigned limit_checks;
    longint worst_limit_margin;
    int unsigned slices_of[MaxSubch];
    string error;

    function new(int unsigned subchs);
      num_subch = subchs;
      num_nibbles = MaxNibbles;
      trace = 1'b0;
      active = 1'b0;
      defer = 1'b0;
      reset_release = 0;
      reset_settings();
      for (int s = 0; s < MaxSubch; s++) begin
        req_q[s] = 1'b0;
        ack_q[s] = 1'b0;
        window_for_job[s] = 1'b0;
        irq_q[s] = 1'b0;
        fenced_q[s] = 1'b0;
      end
      apb_busy = 1'b0;
      start();
    endfunction

    // Fresh state at a reset; the settings return to their reset values
    function void on_reset(longint cycle);
      reset_settings();
      reset_release = cycle;
      start();
    endfunction

    function void reset_settings();
      engine_enable = 1'b0;
      quantum_unit = ResetQuantumUnit;
      budget_window = ResetBudgetWindow;
      slice_min = ResetSliceMin;
      release_allow = ResetReleaseAllow;
      port_stall = ResetPortStall;
      for (int s = 0; s < MaxSubch; s++) begin
        page_enable[s] = 1'b0;
        weight[s] = ResetWeight;
        budget[s] = ResetBudget;
        slice_max[s] = ResetSliceMax;
        ack_timeout[s] = ResetAckTimeout;
        release_timeout[s] = ResetReleaseTimeout;
        irq_job_only[s] = 1'b0;
        data_timeout[s] = ResetDataTimeout;
      end
      foreach (step_entry[k, e]) step_entry[k][e] = '0;
      step_low = '0;
    endfunction

    function void start();
      if (dly_rule == null) dly_rule = new();
      dly_rule.clear();
      for (int s = 0; s < MaxSubch; s++) begin
        outstanding[s] = 0;
        dirty[s] = 1'b0;
        deficit[s] = 0;
        rise_cycle[s] = -1;
        limit_high[s] = 0;
        stall_cycles[s] = 0;
        worst_stall[s] = 0;
        slices_of[s] = 0;
        for (int p = 0; p < BudgetPhases; p++) begin
          used[s][p] = 0;
          used_window[s][p] = -1;
        end
        wait_seen[s] = 2'b00;
        ready_seen[s] = 2'b00;
        foreach (queued[s][c]) queued[s][c].delete();
        has_active[s] = 1'b0;
        slice_cleanup[s] = 1'b0;
        chain_expect[s] = CHAIN_NONE;
        chain_seen[s] = 1'b0;
        tried_class[s] = -1;
        last_rise[s] = -1;
        last_fall[s] = -1;
      end
      foreach (chain_counts[i]) chain_counts[i] = 0;
      chains_started = 0;
      now_cycle = 0;
      rr_last = -1;
      stand_in_last = -1;
      owner = -1;
      first_grant = 1'b1;
      grants = 0;
      exact = 0;
      open_choices = 0;
      substitutes = 0;
      limit_checks = 0;
      limit_overruns = 0;
      deferred = 0;
      first_deferred = "";
      worst_limit_margin = 1 << 30;
      error = "";
    endfunction

    function void complain(string what);
      if (defer) begin
        deferred++;
        if (first_deferred == "") first_deferred = what;
      end else if (error == "") begin
        error = what;
      end
    endfunction

    function int unsigned clamp(int unsigned value, int unsigned limit);
      return (value > limit) ? limit : value;
    endfunction

    // the most a request may stay high past its limit
    function longint overrun();
      return longint'(OverrunMargin) + port_stall;
    endfunction

    // slice maximum clamped so that an overrun never reaches the ownership watchdog
    function longint slice_max_clamped(int unsigned s);
      longint top;
      top = longint'(SliceMaxCycles) - overrun();
      return (slice_max[s] > top) ? top : longint'(slice_max[s]);
    endfunction

    function longint quantum(int unsigned s);
      longint q;
      q = longint'(weight[s]) * quantum_unit;
      return (q > slice_max_clamped(s)) ? slice_max_clamped(s) : q;
    endfunction

    // one quantum plus the deficit swing
    function longint deficit_cap(int unsigned s);
      return quantum(s) + slice_min + DeficitSwing + port_stall;
    endfunction

    // budget kept back at a grant for the release and the overrun
    function longint budget_reserve(int unsigned s);
      longint release_part;
      release_part = (release_timeout[s] > release_allow) ? release_timeout[s] : release_allow;
      return release_part + overrun();
    endfunction

    function longint window_of(longint cycle, int unsigned phase);
      longint t;
      t = cycle - reset_release - phase;
      if (budget_window == 0 || t < 0) return -1;
      return t / budget_window;
    endfunction

    function longint budget_left(int unsigned s, int unsigned phase, longint cycle);
      longint spent;
      spent = (used_window[s][phase] == window_of(cycle, phase)) ? used[s][phase] : 0;
      return longint'(budget[s]) - spent;
    endfunction

    // Budget rule of eligibility: 0 fails at every origin, 1 holds at every one, 2 depends
    function int budget_state(int unsigned s, longint cycle);
      bit ok_seen;
      bit bad_seen;
      ok_seen = 1'b0;
      bad_seen = 1'b0;
      for (int p = 0; p < BudgetPhases; p++) begin
        // every term signed, so that an overspent budget compares below the need
        if (budget_left(s, p, cycle) >=
            budget_reserve(s) + longint'(ack_timeout[s]) + longint'(slice_min))
          ok_seen = 1'b1;
        else bad_seen = 1'b1;
      end
      return ok_seen && bad_seen ? 2 : int'(ok_seen);
    endfunction

    // Eligible apart from readiness
    function int waiting(int unsigned s, longint cycle, bit fenced);
      if (!engine_enable || !page_enable[s] || weight[s] == 0 || fenced ||
          (outstanding[s] == 0 && !dirty[s]))
        return 0;
      return budget_state(s, cycle);
    endfunction

    function bit sure(bit [1:0] seen);
      return seen == 2'b10;
    endfunction

    function bit maybe(bit [1:0] seen);
      return seen[1];
    endfunction

    // APB writes that complete without an error
    function void on_apb(logic psel, logic penable, logic pwrite, logic [15:0] paddr,
                         logic [31:0] pwdata, logic [3:0] pstrb, logic pready, logic pslverr);
      int unsigned s;
      logic [7:0] offset;
      if (!(psel && penable && pready && pwrite) || pslverr || pstrb != 4'hF) return;
      if (paddr[15:12] == 4'h2) begin
        int unsigned kind;
        int unsigned entry;
        kind = paddr[11:8];
        entry = paddr[7:3];
        if (!paddr[2]) step_low = pwdata;
        else if (kind < NumKinds) step_entry[kind][entry] = {pwdata, step_low};
        return;
      end
      if (paddr[15:8] == 8'h00) begin
        case (paddr[7:0])
          8'h08: engine_enable = pwdata[0];
          8'h10: quantum_unit = pwdata[11:0];
          8'h14: budget_window = pwdata[19:0];
          8'h18: slice_min = pwdata[11:0];
          8'h1C: release_allow = pwdata[9:0];
          8'h24: port_stall = pwdata[9:0];
          default: ;
        endcase
        return;
      end
      if (paddr[15:12] != 4'h1 || paddr[11:8] >= num_subch) return;
      s = paddr[11:8];
      offset = paddr[7:0];
      case (offset)
        8'h00: page_enable[s] = pwdata[0];
        8'h04, 8'h08, 8'h0C: begin
          // a fenced page takes no submits
          if (!fenced_q[s]) begin
            job_word_t job;
            job.kinds = pwdata[NumKinds-1:0];
            job.ranks = pwdata[8 +: MaxRanks];
            job.at = now_cycle;
            outstanding[s]++;
            if (!has_active[s]) begin
              active_job[s] = job;
              has_active[s] = 1'b1;
            end else begin
              queued[s][offset[3:2] - 1].push_back(job);
            end
          end
        end
        8'h10: weight[s] = pwdata[7:0];
        8'h14: budget[s] = pwdata[19:0];
        8'h18: slice_max[s] = clamp(pwdata[12:0], SliceMaxCycles);
        8'h1C: begin
          ack_timeout[s] = clamp(pwdata[11:0], 2000);
          release_timeout[s] = clamp(pwdata[27:16], 2000);
          if (ack_timeout[s] == 0) ack_timeout[s] = 1;
          if (release_timeout[s] == 0) release_timeout[s] = 1;
        end
        8'h28: data_timeout[s] = pwdata[15:0];
        8'h4C: irq_job_only[s] = pwdata[3:0] == 4'h2;
        default: ;
      endcase
    endfunction

    // First subchannel in round-robin order after `from` that can be chosen, with the
    // ones before it that might be; returns the set as a mask
    function logic [MaxSubch-1:0] scan(int from, bit need_ready, output bit found);
      logic [MaxSubch-1:0] mask;
      mask = '0;
      found = 1'b0;
      for (int k = 1; k <= num_subch; k++) begin
        int s;
        bit yes;
        bit may;
        s = (from + k) % num_subch;
        yes = sure(wait_seen[s]) && (!need_ready || sure(ready_seen[s]));
        may = maybe(wait_seen[s]) && (!need_ready || maybe(ready_seen[s]));
        if (yes) begin
          mask[s] = 1'b1;
          found = 1'b1;
          break;
        end
        if (may) mask[s] = 1'b1;
      end
      return mask;
    endfunction

    // Subchannels that may have been able to raise their request
    function logic [MaxSubch-1:0] ready_mask();
      logic [MaxSubch-1:0] mask;
      mask = '0;
      for (int s = 0; s < num_subch; s++) mask[s] = maybe(ready_seen[s]);
      return mask;
    endfunction

    function void on_grant(int unsigned j, longint cycle);
      logic [MaxSubch-1:0] candidates;
      logic [MaxSubch-1:0] allowed;
      bit found;
      bit as_candidate;
      longint limit;
      longint budget_term;

      grants++;
      slices_of[j]++;
      if (!maybe(wait_seen[j]))
        complain($sformatf("cycle %0d: subch %0d granted while not eligible (job %0d, fenced %0d, enabled %0d/%0d, budget %0d)",
                           cycle, j, outstanding[j], fenced_q[j], engine_enable, page_enable[j],
                           budget_state(j, cycle)));

      // the candidate at its turn, or else a stand-in that can raise its request
      if (first_grant || rr_last < 0) begin
        allowed = MaxSubch'((1 << num_subch) - 1);
        candidates = allowed;
      end else begin
        candidates = scan(rr_last, 1'b0, found);
        allowed = candidates & ready_mask();
      end
      as_candidate = allowed[j];
      if (!as_candidate) allowed = scan(stand_in_last, 1'b1, found);
      if (!allowed[j])
        complain($sformatf("cycle %0d: subch %0d granted, the model allows %b (pointer after %0d, stand-in pointer after %0d, old owner %0d)",
                           cycle, j, allowed, rr_last, stand_in_last, owner));
      if ($countones(allowed) == 1) exact++;
      else open_choices++;
      if (!as_candidate) substitutes++;
      last_substitute = !as_candidate;
      if (as_candidate) rr_last = j;
      stand_in_last = j;
      owner = j;
      first_grant = 1'b0;

      // credit, then the limit against every budget origin
      deficit[j] += quantum(j);
      if (deficit[j] > deficit_cap(j)) deficit[j] = deficit_cap(j);
      limit = 0;
      for (int p = 0; p < BudgetPhases; p++) begin
        longint term;
        term = budget_left(j, p, cycle) - budget_reserve(j);
        if (term > limit) limit = term;
      end
      budget_term = limit;
      limit = slice_max_clamped(j);
      if (deficit[j] < limit) limit = deficit[j];
      if (budget_term < limit) limit = budget_term;
      limit_high[j] = limit;
      if (trace)
        $display("grant model: cycle %0d grant %0d limit %0d deficit %0d allowed %b%s", cycle,
                 j, limit, deficit[j], allowed, as_candidate ? "" : " substitute");
      if (trace)
        for (int s = 0; s < num_subch; s++)
          $display("grant model:   subch %0d jobs %0d budget state %0d seen %b ready %b", s,
                   outstanding[s], budget_state(s, cycle), wait_seen[s], ready_seen[s]);

      // a new decision window opens
      for (int s = 0; s < MaxSubch; s++) begin
        wait_seen[s] = 2'b00;
        ready_seen[s] = 2'b00;
      end
    endfunction

    function void sample(longint cycle, logic rst_n, logic [MaxSubch-1:0] mstr_req,
                         logic [MaxSubch-1:0] mstr_ack, logic [MaxSubch-1:0] upd_req,
                         logic [MaxSubch-1:0] upd_ack, logic [MaxSubch-1:0] fenced,
                         logic [MaxSubch-1:0] irq);
      if (!rst_n) begin
        on_reset(cycle + 1);
        return;
      end

      now_cycle = cycle;

      // job ends and fences
      for (int s = 0; s < num_subch; s++) begin
        if (irq_job_only[s] && irq[s] && !irq_q[s] && outstanding[s] > 0) begin
          outstanding[s]--;
          job_end(s, cycle, mstr_req[s], fenced[s]);
        end
        if (fenced[s] && !fenced_q[s]) begin
          outstanding[s] = 0;
          window_for_job[s] = 1'b0;
          foreach (queued[s][c]) queued[s][c].delete();
          has_active[s] = 1'b0;
          chain_expect[s] = CHAIN_NONE;
        end
        irq_q[s] = irq[s];
        fenced_q[s] = fenced[s];
      end

      // a rise is the grant of the cycle before, judged on what was seen up to then
      for (int s = 0; s < num_subch; s++) begin
        if (mstr_req[s] && !req_q[s]) begin
          last_rise[s] = cycle;
          window_for_job[s] = outstanding[s] > 0;
          slice_cleanup[s] = dirty[s] || !has_active[s];
          chain_expect[s] = CHAIN_NONE;
        end
        if (active && mstr_req[s] && !req_q[s]) begin
          rise_cycle[s] = cycle;
          stall_cycles[s] = 0;
          on_grant(s, cycle - 1);
        end
      end

      // the deficit pays for the request, the budget for the request and the release
      for (int s = 0; s < num_subch; s++) begin
        if (mstr_req[s] && outstanding[s] > 0 && window_for_job[s]) deficit[s]--;
        if (mstr_req[s] || mstr_ack[s]) begin
          for (int p = 0; p < BudgetPhases; p++) begin
            longint w;
            w = window_of(cycle, p);
            if (w != used_window[s][p]) begin
              used_window[s][p] = w;
              used[s][p] = 0;
            end
            used[s][p]++;
          end
        end
        if (outstanding[s] == 0) deficit[s] = 0;

        // the request stays high at most the slice limit plus its stall cycles, and never
        // past the overrun margin
        if (!mstr_req[s] && req_q[s]) begin
          last_fall[s] = cycle;
          chain_close(s);
        end
        if (!mstr_req[s] && req_q[s] && active && rise_cycle[s] >= 0) begin
          longint margin;
          longint stalls;
          stalls = (stall_cycles[s] > overrun()) ? overrun() : stall_cycles[s];
          margin = limit_high[s] + stalls - (cycle - rise_cycle[s]);
          limit_checks++;
          if (stall_cycles[s] > worst_stall[s]) worst_stall[s] = stall_cycles[s];
          if (margin < worst_limit_margin) worst_limit_margin = margin;
          if (margin < 0) begin
            limit_overruns++;
            complain($sformatf("cycle %0d: subch %0d request high %0d cycles from its rise at %0d, model limit %0d and %0d stall cycles",
                               cycle, s, cycle - rise_cycle[s], rise_cycle[s], limit_high[s],
                               stall_cycles[s]));
          end
          rise_cycle[s] = -1;
        end
        req_q[s] = mstr_req[s];
        ack_q[s] = mstr_ack[s];
      end

      // eligibility and readiness seen in this decision window
      for (int s = 0; s < num_subch; s++) begin
        int state;
        bit ready;
        state = waiting(s, cycle, fenced[s]);
        if (state == 2) wait_seen[s] = 2'b11;
        else wait_seen[s][state] = 1'b1;
        ready = !(upd_req[s] && upd_ack[s]);
        ready_seen[s][ready] = 1'b1;
      end
    endfunction

    // Cost of one table entry, and of a kind's prologue or epilogue with its table RAM
    // cycle for every eight entries
    function longint entry_cost(logic [63:0] entry, int unsigned s);
      return 1 + longint'(entry[15:0]) + ((entry[63:60] == 4'd2) ? longint'(data_timeout[s]) : 0);
    endfunction

    function longint part_cost(int unsigned kind, int unsigned s, bit epilogue);
      longint cost;
      int unsigned count;
      bit counting;
      cost = 0;
      count = 0;
      counting = !epilogue;
      for (int e = 0; e < StepEntries; e++) begin
        logic [3:0] op;
        op = step_entry[kind][e][63:60];
        if (op == 4'd0) break;
        if (op == 4'd7) begin
          if (!epilogue) break;
          counting = 1'b1;
          continue;
        end
        if (!epilogue && (op == 4'd5 || op == 4'd6)) break;
        if (counting) begin
          cost += entry_cost(step_entry[kind][e], s);
          count++;
        end
      end
      return cost + (count + 7) / 8;
    endfunction

    // The second test of a start: the first kind's prologue, its epilogue and 16 cycles
    function longint start_cost(job_word_t job, int unsigned s);
      for (int k = 0; k < NumKinds; k++)
        if (job.kinds[k]) return part_cost(k, s, 1'b0) + part_cost(k, s, 1'b1) + 16;
      return 0;
    endfunction

    // A start is seen by the first command of its prologue
    function bit start_visible(job_word_t job);
      for (int k = 0; k < NumKinds; k++)
        if (job.kinds[k]) begin
          for (int e = 0; e < StepEntries; e++) begin
            logic [3:0] op;
            op = step_entry[k][e][63:60];
            if (op == 4'd0 || op == 4'd5 || op == 4'd6 || op == 4'd7) return 1'b0;
            if (op == 4'd1 || op == 4'd2 || op == 4'd3) return 1'b1;
          end
          return 1'b0;
        end
      return 1'b0;
    endfunction

    // The pass start of a new kind or rank with the two hand-off cycles
    function longint chain_start_cycles();
      return 32 + 2 * longint'(num_nibbles) + 24 + ChainHandoff;
    endfunction

    // A job end: the next job of the queues becomes the active one, and inside a slice
    // the start of that job in the same slice is predicted from the cycles left
    function void job_end(int unsigned s, longint cycle, bit req, bit fenced);
      int head_class;
      longint left;
      longint need;
      longint at;
      bit window;
      chain_close(s);
      head_class = -1;
      for (int c = 0; c < NumClasses; c++)
        if (queued[s][c].size() != 0) begin
          head_class = c;
          break;
        end
      has_active[s] = 1'b0;
      window_for_job[s] = outstanding[s] > 0;
      tried_class[s] = head_class;
      if (head_class >= 0) begin
        active_job[s] = queued[s][head_class].pop_front();
        has_active[s] = 1'b1;
      end
      // an end reported with the release is judged at the fall, and nothing can follow it
      window = req_q[s];
      at = cycle;
      if (!window && last_fall[s] >= 0 && cycle - last_fall[s] <= ChainSlack + 2) at = last_fall[s];
      else if (!window) return;
      if (!active || last_rise[s] < 0) return;

      chain_end_at[s] = cycle;
      chain_seen[s] = 1'b0;
      left = limit_high[s] - (at - last_rise[s]);
      need = has_active[s] ? start_cost(active_job[s], s) : 0;
      if (head_class < 0 || !engine_enable || !page_enable[s] || fenced || slice_cleanup[s]) begin
        chain_expect[s] = CHAIN_NO;
        chain_why[s] = $sformatf("no job to start (queued %0d, cleanup slice %0d)",
                                 head_class >= 0, slice_cleanup[s]);
      end else if (active_job[s].at + 2 * longint'(ChainSlack) >= cycle) begin
        chain_expect[s] = CHAIN_OPEN;
        chain_why[s] = "next job submitted around the test";
      end else if (!start_visible(active_job[s])) begin
        chain_expect[s] = CHAIN_OPEN;
        chain_why[s] = "no command in the next job's first prologue";
      end else if (left >= chain_start_cycles() + need) begin
        chain_expect[s] = CHAIN_YES;
        chain_why[s] = $sformatf("%0d cycles left, pass start %0d and first prologue with exit %0d",
                                 left, chain_start_cycles(), need);
      end else if (left + ChainSlack < chain_start_cycles() || left + ChainSlack < need + ChainHandoff) begin
        chain_expect[s] = CHAIN_NO;
        chain_why[s] = $sformatf("%0d cycles left, pass start %0d and first prologue with exit %0d",
                                 left, chain_start_cycles(), need);
      end else begin
        chain_expect[s] = CHAIN_OPEN;
        chain_why[s] = "cycles left within the test's uncertainty";
      end
      if (trace)
        $display("grant model: cycle %0d subch %0d job end, %0d left, expect %s (%s)", cycle, s,
                 left, chain_expect[s].name(), chain_why[s]);
      if (!window) chain_close(s);
    endfunction

    // Judge the last job end of a slice by what followed it. A job that did not start
    // goes back to its queue, and the head in class order at the slice end is the next
    // active job, which can be a later submit of an earlier class.
    function void chain_close(int unsigned s);
      if (chain_expect[s] == CHAIN_NONE) return;
      if (!chain_seen[s] && has_active[s] && tried_class[s] >= 0) begin
        queued[s][tried_class[s]].push_front(active_job[s]);
        for (int c = 0; c < NumClasses; c++)
          if (queued[s][c].size() != 0) begin
            active_job[s] = queued[s][c].pop_front();
            break;
          end
      end
      tried_class[s] = -1;
      chain_counts[chain_expect[s]]++;
      if (chain_seen[s]) chains_started++;
      if (chain_expect[s] == CHAIN_YES && !chain_seen[s])
        complain($sformatf("cycle %0d: subch %0d started no job after the job end at %0d, the model expects one: %s",
                           now_cycle, s, chain_end_at[s], chain_why[s]));
      if (chain_expect[s] == CHAIN_NO && chain_seen[s])
        complain($sformatf("cycle %0d: subch %0d went on after the job end at %0d, the model expects the slice to end: %s",
                           now_cycle, s, chain_end_at[s], chain_why[s]));
      chain_expect[s] = CHAIN_NONE;
    endfunction

    // Port stalls of the owner seen at the pins, before the sample of the same cycle,
    // and the owner's commands after a job end inside its slice
    function void note_ports(logic [MaxSubch-1:0] mstr_req, logic [MaxSubch-1:0] mstr_ack,
                             logic [MaxSubch-1:0] upd_req, logic [MaxSubch-1:0] upd_ack,
                             logic cmd_valid, logic cmd_ready, int unsigned cmd_subch,
                             logic dly_valid, logic dly_ready, int unsigned dly_subch);
      if (cmd_valid && cmd_ready && cmd_subch < num_subch && req_q[cmd_subch] &&
          chain_expect[cmd_subch] != CHAIN_NONE)
        chain_seen[cmd_subch] = 1'b1;
      dly_rule.sample(mstr_req, mstr_ack, upd_req, upd_ack, dly_valid, dly_ready, dly_subch,
                      (stall_model == null) ? '0 : stall_model.dropping_now());
      for (int s = 0; s < num_subch; s++)
        if (req_q[s] && ((cmd_valid && !cmd_ready && cmd_subch == s) || dly_rule.counts[s]))
          stall_cycles[s]++;
    endfunction

    function void report(string what);
      $display("GRANT_MODEL %s grants=%0d exact=%0d open=%0d substitutes=%0d limit_checks=%0d worst_limit_margin=%0d limit_overruns=%0d disagreements=%0d",
               what, grants, exact, open_choices, substitutes, limit_checks,
               (limit_checks == 0) ? 0 : worst_limit_margin, limit_overruns, deferred);
      $display("GRANT_MODEL %s job_ends_in_slice=%0d next_job_started=%0d expected_start=%0d expected_end=%0d open=%0d",
               what, chain_counts[CHAIN_NO] + chain_counts[CHAIN_YES] + chain_counts[CHAIN_OPEN],
               chains_started, chain_counts[CHAIN_YES], chain_counts[CHAIN_NO],
               chain_counts[CHAIN_OPEN]);
      if (first_deferred != "") $display("GRANT_MODEL first disagreement: %s", first_deferred);
    endfunction
  endclass

endpackage

module coc_tlm
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_tlm_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic cmd_valid_i,
  input  logic cmd_ready_i,
  input  cmd_t cmd_i,

  input  logic dly_valid_i,
  input  logic dly_ready_i,
  input  dly_write_t dly_write_i,

  input  logic [NumSubch-1:0] rd_valid_i,
  input  logic [NumSubch-1:0][DataWidth-1:0] rd_data_i,
  input  logic [NumSubch-1:0] wl_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0] wl_fb_i,
  input  logic [NumSubch-1:0] gate_valid_i,
  input  logic [NumSubch-1:0][NumNibbles-1:0] gate_dqs_i
);

  always @(posedge clk_i) begin
    if (!rst_ni && tlm_model != null) tlm_model.drop_in_flight();
    if (rst_ni && tlm_model != null) begin
      if (dly_valid_i && dly_ready_i) tlm_model.on_write(dly_write_i);
      if (cmd_valid_i && cmd_ready_i) tlm_model.on_command(cmd_i);
      for (int s = 0; s < NumSubch; s++)
        if (rd_valid_i[s]) tlm_model.on_burst(s, burst_t'(rd_data_i[s]));
    end
    if (rst_ni && train_tlm != null) begin
      if (dly_valid_i && dly_ready_i) train_tlm.on_write(dly_write_i);
      if (cmd_valid_i && cmd_ready_i) train_tlm.on_command(cmd_i);
      for (int s = 0; s < NumSubch; s++) begin
        if (rd_valid_i[s]) train_tlm.on_burst(s, burst_t'(rd_data_i[s]));
        if (wl_valid_i[s]) train_tlm.on_wl(s, MaxNibbles'(wl_fb_i[s]));
        if (gate_valid_i[s]) train_tlm.on_gate(s, MaxNibbles'(gate_dqs_i[s]));
      end
    end
  end

endmodule
