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
  input  logic [NumSubch-1:0][DataWidth-1:0] rd_data_i
);

  always @(posedge clk_i) begin
    if (rst_ni && tlm_model != null) begin
      if (dly_valid_i && dly_ready_i) tlm_model.on_write(dly_write_i);
      if (cmd_valid_i && cmd_ready_i) tlm_model.on_command(cmd_i);
      for (int s = 0; s < NumSubch; s++)
        if (rd_valid_i[s]) tlm_model.on_burst(s, burst_t'(rd_data_i[s]));
    end
  end

endmodule
