// Transaction-level reference model of read centering

module coc_tlm
  import coc_pkg::*;
  import coc_tb_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7,
  localparam int unsigned NumBits = BitsPerNibble * NumNibbles,
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits,
  localparam int unsigned NumCodes = 1 << CodeWidth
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

  // Sweep step as programmed in the table
  logic [15:0] sweep_pattern;
  int unsigned sweep_threshold;
  int unsigned sweep_bursts;
  int unsigned sweep_hyst;

  // Read DQ codes at the PHY, as seen on the delay port
  int rd_dq_code[NumSubch][NumRanks][NumBits];
  bit fresh[NumSubch][NumRanks][NumBits];

  // Per code, the error sum and burst count of its latest measurement
  int unsigned error_sum[NumSubch][NumRanks][NumBits][NumCodes];
  int unsigned burst_count[NumSubch][NumRanks][NumBits][NumCodes];

  // Last read DQ write of each bit since the job began
  int last_write[NumSubch][NumRanks][NumBits];
  int unsigned rd_dq_writes[NumSubch];

  // Reads in flight, in issue order per subchannel
  typedef struct packed {
    logic is_read;
    logic [RankIdWidth-1:0] rank;
    logic [NumBits-1:0] known;
    logic [NumBits-1:0][7:0] code;
  } snapshot_t;

  snapshot_t in_flight[NumSubch][$];
  int unsigned stray_bursts;

  function automatic void set_sweep(logic [15:0] pattern, int unsigned threshold,
                                    int unsigned bursts, int unsigned hyst);
    sweep_pattern = pattern;
    sweep_threshold = threshold;
    sweep_bursts = bursts;
    sweep_hyst = hyst;
  endfunction

  function automatic void job_begin(int unsigned subch);
    for (int r = 0; r < NumRanks; r++) begin
      for (int d = 0; d < NumBits; d++) begin
        last_write[subch][r][d] = -1;
        for (int c = 0; c < NumCodes; c++) begin
          error_sum[subch][r][d][c] = 0;
          burst_count[subch][r][d][c] = 0;
        end
      end
    end
    rd_dq_writes[subch] = 0;
  endfunction

  function automatic int get_last_write(int unsigned subch, int unsigned rank, int unsigned dq);
    return last_write[subch][rank][dq];
  endfunction

  // Centre prediction of one bit, or a reason it cannot be made
  function automatic eye_t predict(int unsigned subch, int unsigned rank, int unsigned dq,
                                   output string issue);
    bit pass[];
    eye_t eye;
    issue = "";
    pass = new[NumCodes];
    for (int c = 0; c < NumCodes; c++) begin
      if (burst_count[subch][rank][dq][c] < sweep_bursts && issue == "")
        issue = $sformatf("code %0d measured with %0d of %0d bursts", c,
                          burst_count[subch][rank][dq][c], sweep_bursts);
      pass[c] = error_sum[subch][rank][dq][c] <= sweep_threshold;
    end
    eye = eye_rule(pass, int'(sweep_hyst));
    return eye;
  endfunction

  function automatic string pass_string(int unsigned subch, int unsigned rank, int unsigned dq);
    string text;
    text = "";
    for (int c = 0; c < NumCodes; c++) begin
      if (burst_count[subch][rank][dq][c] < sweep_bursts) text = {text, "?"};
      else text = {text, (error_sum[subch][rank][dq][c] <= sweep_threshold) ? "1" : "."};
    end
    return text;
  endfunction

  // Compare of one returned burst against the fixed pattern
  function automatic void take_burst(int unsigned subch, snapshot_t snap,
                                     logic [DataWidth-1:0] data);
    for (int d = 0; d < NumBits; d++) begin
      int unsigned errors;
      int code;
      if (snap.known[d]) begin
        code = int'(snap.code[d]);
        if (burst_count[subch][snap.rank][d][code] < sweep_bursts) begin
          errors = 0;
          for (int b = 0; b < BeatsPerBurst; b++) begin
            if (data[b * NumBits + d] != (sweep_pattern[b] ^ 1'(d % 2))) errors++;
          end
          error_sum[subch][snap.rank][d][code] += errors;
          burst_count[subch][snap.rank][d][code]++;
        end
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (dly_valid_i && dly_ready_i && dly_write_i.field == DLY_RD_DQ &&
          dly_write_i.subch < NumSubch && dly_write_i.rank < NumRanks &&
          dly_write_i.nibble < NumNibbles) begin
        int d;
        d = int'(dly_write_i.nibble) * BitsPerNibble + int'(dly_write_i.bit_sel);
        rd_dq_code[dly_write_i.subch][dly_write_i.rank][d] = int'(dly_write_i.code) % NumCodes;
        fresh[dly_write_i.subch][dly_write_i.rank][d] = 1'b1;
        last_write[dly_write_i.subch][dly_write_i.rank][d] = int'(dly_write_i.code);
        rd_dq_writes[dly_write_i.subch]++;
      end

      // the first read after a write starts a new measurement of that code
      if (cmd_valid_i && cmd_ready_i && cmd_i.subch < NumSubch && cmd_i.rank < NumRanks &&
          (cmd_i.kind == CMD_RD || cmd_i.kind == CMD_MRR)) begin
        snapshot_t snap;
        snap.is_read = cmd_i.kind == CMD_RD;
        snap.rank = cmd_i.rank;
        for (int d = 0; d < NumBits; d++) begin
          int code;
          code = rd_dq_code[cmd_i.subch][cmd_i.rank][d];
          snap.known[d] = code >= 0;
          snap.code[d] = 8'(code);
          if (snap.is_read && code >= 0 && fresh[cmd_i.subch][cmd_i.rank][d]) begin
            fresh[cmd_i.subch][cmd_i.rank][d] = 1'b0;
            error_sum[cmd_i.subch][cmd_i.rank][d][code] = 0;
            burst_count[cmd_i.subch][cmd_i.rank][d][code] = 0;
          end
        end
        in_flight[cmd_i.subch].push_back(snap);
      end

      for (int s = 0; s < NumSubch; s++) begin
        if (rd_valid_i[s]) begin
          if (in_flight[s].size() == 0) begin
            stray_bursts++;
          end else begin
            snapshot_t snap;
            snap = in_flight[s].pop_front();
            if (snap.is_read) take_burst(s, snap, rd_data_i[s]);
          end
        end
      end
    end
  end

  initial begin
    stray_bursts = 0;
    set_sweep(16'h0000, 0, 1, 1);
    for (int s = 0; s < NumSubch; s++) begin
      rd_dq_writes[s] = 0;
      for (int r = 0; r < NumRanks; r++) begin
        for (int d = 0; d < NumBits; d++) begin
          rd_dq_code[s][r][d] = -1;
          fresh[s][r][d] = 1'b0;
          last_write[s][r][d] = -1;
        end
      end
    end
  end

endmodule
