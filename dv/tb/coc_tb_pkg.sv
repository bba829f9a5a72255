// Testbench knobs, shared model state and reference functions

package coc_tb_pkg;
  import coc_pkg::*;

  // Verdict
  string test_name = "none";
  int unsigned test_seed = 0;
  bit verdict_given = 1'b0;

  function automatic void tb_pass();
    if (!verdict_given) begin
      verdict_given = 1'b1;
      $display("TEST PASSED: %s seed=%0d", test_name, test_seed);
    end
  endfunction

  function automatic void tb_fail(string reason);
    if (!verdict_given) begin
      verdict_given = 1'b1;
      $display("TEST FAILED: %s seed=%0d: %s", test_name, test_seed, reason);
    end
    $fatal(1, "test stopped");
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    return (hi <= lo) ? lo : lo + ($urandom % (hi - lo + 1));
  endfunction

  // Signed circular difference a - b, in [-n/2, n/2)
  function automatic int circ_diff(int a, int b, int n);
    int d;
    d = ((a - b) % n + n) % n;
    if (d >= n / 2) d -= n;
    return d;
  endfunction

  function automatic int circ_dist(int a, int b, int n);
    int d;
    d = circ_diff(a, b, n);
    return (d < 0) ? -d : d;
  endfunction

  // Plant of one subchannel (DRAM and PHY analog side)
  class plant_cfg;
    int unsigned num_ranks;
    int unsigned num_nibbles;
    int unsigned num_codes;

    // read eye per rank and DQ, pass region is center +- half on the circle
    int eye_center[MaxRanks][MaxBits];
    int eye_half[MaxRanks][MaxBits];
    bit eye_jitter[MaxRanks][MaxBits];

    // read training mode, entered while (mr[rtm_addr] & rtm_mask) != 0
    byte unsigned rtm_addr = 8'd25;
    byte unsigned rtm_mask = 8'h01;
    byte unsigned pattern_low_addr = 8'd26;
    byte unsigned pattern_high_addr = 8'd27;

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

    // event counts
    int unsigned commands[8];
    int unsigned delay_writes;
    int unsigned reads_in_training;
    int unsigned errors;
    string first_error = "";

    function new(int unsigned ranks, int unsigned nibbles, int unsigned codes);
      num_ranks = ranks;
      num_nibbles = nibbles;
      num_codes = codes;
      foreach (mr[r, a]) mr[r][a] = 8'h00;
      foreach (bank_open[r, b]) bank_open[r][b] = 1'b0;
      foreach (code_written[r, n, b, f]) code_written[r][n][b][f] = 1'b0;
      foreach (rd_dq_write_cycle[r]) rd_dq_write_cycle[r] = 0;
      foreach (eye_center[r, d]) begin
        eye_center[r][d] = 0;
        eye_half[r][d] = 0;
        eye_jitter[r][d] = 1'b1;
      end
    endfunction

    function void protocol_error(string what);
      errors++;
      if (first_error == "") first_error = what;
    endfunction

    function bit in_training(int unsigned rank);
      return (mr[rank][rtm_addr] & rtm_mask) != 8'h00;
    endfunction

    function logic [15:0] training_pattern(int unsigned rank);
      return {mr[rank][pattern_high_addr], mr[rank][pattern_low_addr]};
    endfunction

    // One read of one DQ: does it return good data at its current code
    function bit read_passes(int unsigned rank, int unsigned dq);
      int nibble;
      int bit_index;
      int delta;
      int left;
      int right;
      nibble = dq / BitsPerNibble;
      bit_index = dq % BitsPerNibble;
      if (!code_written[rank][nibble][bit_index][DLY_RD_DQ]) return 1'b0;
      delta = circ_diff(int'(code[rank][nibble][bit_index][DLY_RD_DQ]),
                        eye_center[rank][dq], num_codes);
      left = eye_half[rank][dq];
      right = eye_half[rank][dq];
      if (eye_jitter[rank][dq]) begin
        left += int'($urandom % 3) - 1;
        right += int'($urandom % 3) - 1;
      end
      return (delta >= -left) && (delta <= right);
    endfunction
  endclass

  // Memory-controller side of one DFI handshake
  typedef enum int {
    MC_GOOD,
    MC_DELAY,
    MC_REFUSE,
    MC_DROP_EARLY,
    MC_STICK
  } mc_mode_e;

  class mc_cfg;
    mc_mode_e mode = MC_GOOD;
    int unsigned ack_min = 2;
    int unsigned ack_max = 16;
    int unsigned release_min = 1;
    int unsigned release_max = 8;
    int unsigned delay_cycles = 1000;
    int unsigned drop_after = 100;

    int unsigned grants;
    int unsigned releases;
    int unsigned withdrawn;
  endclass

  plant_cfg plants[MaxSubch];
  mc_cfg mstr_mc[MaxSubch];
  mc_cfg upd_mc[MaxSubch];

  // Backpressure, percent of cycles with ready high
  int unsigned cmd_ready_pct = 100;
  int unsigned dly_ready_pct = 100;

  // Eye rule on the circle of codes
  typedef struct {
    bit empty;
    int center;
    int width;
    int start;
  } eye_t;

  function automatic eye_t eye_rule(input bit pass[], input int hyst);
    eye_t result;
    int n;
    int origin;
    int fail_len;
    int pass_count;
    int fail_count;
    bit run_open;
    int run_first;
    int run_last;
    int best_len;
    int best_start;
    n = pass.size();
    result.empty = 1'b1;
    result.center = 0;
    result.width = 0;
    result.start = 0;

    // rotate to just after the last run of hyst or more failures
    origin = -1;
    for (int i = 0; i < n; i++) begin
      if (!pass[i] && pass[(i + 1) % n]) begin
        fail_len = 0;
        while (fail_len < n && !pass[((i - fail_len) % n + n) % n]) fail_len++;
        if (fail_len >= hyst) origin = (i + 1) % n;
      end
    end

    // no such run: the whole circle or nothing
    if (origin < 0) begin
      for (int i = 0; i < n; i++) begin
        bit all_pass;
        all_pass = 1'b1;
        for (int k = 0; k < hyst; k++) if (!pass[(i + k) % n]) all_pass = 1'b0;
        if (all_pass) begin
          result.empty = 1'b0;
          result.width = n;
          return result;
        end
      end
      return result;
    end

    // single scan of the rotated sweep
    pass_count = 0;
    fail_count = 0;
    run_open = 1'b0;
    run_first = 0;
    run_last = 0;
    best_len = 0;
    best_start = 0;
    for (int k = 0; k <= n; k++) begin
      bit close_run;
      close_run = 1'b0;
      if (k == n) begin
        close_run = run_open;
      end else if (pass[(origin + k) % n]) begin
        fail_count = 0;
        if (!run_open) begin
          pass_count++;
          if (pass_count >= hyst) begin
            run_open = 1'b1;
            run_first = k - hyst + 1;
          end
        end
        if (run_open) run_last = k;
      end else begin
        pass_count = 0;
        if (run_open) begin
          fail_count++;
          if (fail_count >= hyst) close_run = 1'b1;
        end
      end
      if (close_run) begin
        int len;
        int start;
        len = run_last - run_first + 1;
        start = (origin + run_first) % n;
        if (len > best_len || (len == best_len && start < best_start)) begin
          best_len = len;
          best_start = start;
        end
        run_open = 1'b0;
        fail_count = 0;
        pass_count = 0;
      end
    end

    if (best_len > 0) begin
      result.empty = 1'b0;
      result.width = best_len;
      result.start = best_start;
      result.center = (best_start + (best_len - 1) / 2) % n;
    end
    return result;
  endfunction

  // Step-table entries, laid out by the interface specification
  function automatic logic [63:0] step_end();
    return 64'd0;
  endfunction

  function automatic logic [63:0] step_epilogue();
    return {4'd7, 60'd0};
  endfunction

  function automatic logic [63:0] step_wait(int unsigned wait_cycles);
    return {4'd4, 44'd0, 16'(wait_cycles)};
  endfunction

  function automatic logic [63:0] step_mrw(int unsigned mr_index, int unsigned wait_cycles);
    logic [63:0] entry;
    entry = '0;
    entry[63:60] = 4'd1;
    entry[20:16] = 5'(mr_index);
    entry[15:0] = 16'(wait_cycles);
    return entry;
  endfunction

  function automatic logic [63:0] step_mrr(int unsigned mr_index, int unsigned dest,
                                           int unsigned wait_cycles);
    logic [63:0] entry;
    entry = step_mrw(mr_index, wait_cycles);
    entry[63:60] = 4'd2;
    entry[22:21] = 2'(dest);
    return entry;
  endfunction

  function automatic logic [63:0] step_cmd(cmd_kind_e kind, bit all_banks, int unsigned bank,
                                           int unsigned row, int unsigned wait_cycles);
    logic [63:0] entry;
    entry = '0;
    entry[63:60] = 4'd3;
    entry[42:40] = 3'(kind);
    entry[39] = all_banks;
    entry[38:34] = 5'(bank);
    entry[33:16] = 18'(row);
    entry[15:0] = 16'(wait_cycles);
    return entry;
  endfunction

  function automatic logic [63:0] step_sweep(dly_field_e field, bit prbs, bit write_first,
                                             int unsigned hyst, int unsigned threshold,
                                             int unsigned bursts, int unsigned burst_gap,
                                             int unsigned settle, logic [15:0] pattern);
    logic [63:0] entry;
    entry = '0;
    entry[63:60] = 4'd5;
    entry[55:53] = 3'(field);
    entry[52] = prbs;
    entry[51] = write_first;
    entry[50:48] = 3'(hyst);
    entry[47:40] = 8'(threshold);
    entry[39:32] = 8'(bursts);
    entry[31:24] = 8'(burst_gap);
    entry[23:16] = 8'(settle);
    entry[15:0] = pattern;
    return entry;
  endfunction

endpackage
