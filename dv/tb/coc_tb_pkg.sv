// Testbench knobs, shared model state and reference functions

package coc_tb_pkg;
  import coc_pkg::*;

  // Verdict
  string test_name = "none";
  int unsigned test_seed = 0;
  bit verdict_given = 1'b0;

  // Kept in a class so that Verilator calls it rather than inlining it at every site
  class verdict;
    static function void pass();
      if (!verdict_given) begin
        verdict_given = 1'b1;
        $display("TEST PASSED: %s seed=%0d", test_name, test_seed);
      end
    endfunction

    static function void fail(string reason);
      if (!verdict_given) begin
        verdict_given = 1'b1;
        $display("TEST FAILED: %s seed=%0d: %s", test_name, test_seed, reason);
      end
      $fatal(1, "test stopped");
    endfunction
  endclass

  function automatic void tb_pass();
    verdict::pass();
  endfunction

  function automatic void tb_fail(string reason);
    verdict::fail(reason);
  endfunction

  // Output changes between rising edges of the clock, seen by the bench top
  bit edge_watch_on = 1'b0;
  int unsigned edge_faults = 0;
  longint unsigned edge_changes = 0;
  string edge_fault_text = "";

  localparam int unsigned MaxDataWidth = BeatsPerBurst * MaxBits;
  typedef logic [MaxDataWidth-1:0] burst_t;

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

  // Random stream of its own, so that one subchannel's draws never shift another's
  class rng_stream;
    int unsigned state;

    function new(int unsigned seed = 1);
      reseed(seed);
    endfunction

    function void reseed(int unsigned seed);
      state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
      if (state == 0) state = 32'h1234_5678;
      void'(next());
      void'(next());
    endfunction

    // xorshift32
    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return (hi <= lo) ? lo : lo + (next() % (hi - lo + 1));
    endfunction

    function bit percent(int unsigned pct);
      return (next() % 100) < pct;
    endfunction
  endclass

  // Memory-controller side of one DFI handshake
  typedef enum int {
    MC_GOOD,
    MC_DELAY,
    MC_STICK_LOW,
    MC_DROP_EARLY,
    MC_STICK_HIGH,
    MC_LATE,
    MC_CHAOS
  } mc_mode_e;

  class mc_cfg;
    mc_mode_e mode = MC_GOOD;
    int unsigned ack_min = 2;
    int unsigned ack_max = 16;
    int unsigned release_min = 1;
    int unsigned release_max = 8;
    int unsigned delay_cycles = 1000;
    int unsigned drop_after = 100;

    // late acknowledge after a withdrawal, in cycles after the first low request cycle
    int unsigned late_delay = 1;
    int unsigned late_hold = 4;

    // percent of cycles with the acknowledge high in the chaos mode
    int unsigned chaos_pct = 10;

    // With ack_from_rise the good mode counts its delay from the first cycle of the request,
    // so a delay of one acknowledges in the cycle after the request rises
    bit ack_from_rise = 1'b0;

    // set by a test to drop a held acknowledge at the next edge
    bit drop_now;

    rng_stream rng;

    int unsigned grants;
    int unsigned releases;
    int unsigned withdrawn;
    int unsigned crossed;
    int unsigned drops;

    function new();
      rng = new(1);
      clear_counts();
    endfunction

    function void clear_counts();
      grants = 0;
      releases = 0;
      withdrawn = 0;
      crossed = 0;
      drops = 0;
      drop_now = 1'b0;
    endfunction
  endclass

  mc_cfg mstr_mc[MaxSubch];
  mc_cfg upd_mc[MaxSubch];

  // Backpressure, percent of cycles with ready high
  int unsigned cmd_ready_pct = 100;
  int unsigned dly_ready_pct = 100;

  // Ready override for directed cases: 0 random, 1 held low, 2 held high
  int unsigned dly_ready_force = 0;
  int unsigned cmd_ready_force = 0;
  rng_stream backpressure_rng = new(1);

  // One delay write taken by the PHY
  typedef struct {
    longint cycle;
    dly_write_t write;
  } taken_write_t;

  // PHY side of the delay port. A hold keeps dly_ready_i low for the writes of one
  // subchannel, or for every write, and ends after a number of cycles in which a write
  // it covers was on offer, or when the test ends it. The hold is judged on whatever
  // write is on offer in each cycle, because the block may replace an offered write
  // without a transfer.
  class phy_delay_port;
    longint cycle;
    bit hold_on;
    bit hold_all;
    int unsigned hold_subch;
    int unsigned hold_cycles;
    int unsigned count_target;
    bit turn_only;
    bit other_before;
    int unsigned held;
    longint hold_first;
    longint hold_last;

    // every write taken while recording, with its cycle
    bit record_on;
    taken_write_t taken[$];
    int unsigned taken_count[MaxSubch];

    function new();
      cycle = 0;
      record_on = 1'b0;
      clear();
    endfunction

    function void clear();
      hold_on = 1'b0;
      hold_all = 1'b0;
      turn_only = 1'b0;
      other_before = 1'b0;
      held = 0;
      hold_first = -1;
      hold_last = -1;
      taken.delete();
      foreach (taken_count[s]) taken_count[s] = 0;
    endfunction

    // cycles 0 keeps the hold until end_hold()
    function void hold(int unsigned subch, int unsigned cycles);
      hold_on = 1'b1;
      hold_all = 1'b0;
      hold_subch = subch;
      hold_cycles = cycles;
      count_target = 0;
      turn_only = 1'b0;
      held = 0;
      hold_first = -1;
      hold_last = -1;
    endfunction

    // held until the port-stall model counts `target` cycles in the window of `subch`
    function void hold_to_count(int unsigned subch, int unsigned target);
      hold(subch, 0);
      count_target = target;
    endfunction

    // One refusal of a write of `subch`, made only in a cycle that follows a cycle with a
    // write of another subchannel on offer, so in its turn while the two sources alternate
    function void refuse_in_turn(int unsigned subch);
      hold(subch, 1);
      turn_only = 1'b1;
    endfunction

    function void hold_port(int unsigned cycles);
      hold(0, cycles);
      hold_all = 1'b1;
    endfunction

    function void end_hold();
      hold_on = 1'b0;
    endfunction

    function bit covers(int unsigned subch);
      return hold_on && (hold_all || subch == hold_subch) && (!turn_only || other_before);
    endfunction

    // Called at each clock edge with the port as it was in the cycle that ends
    function void sample(logic rst_n, logic valid, logic ready, dly_write_t write);
      cycle++;
      if (!rst_n) return;
      if (valid && !ready && covers(write.subch)) begin
        held++;
        if (hold_first < 0) hold_first = cycle;
        hold_last = cycle;
        if (hold_cycles != 0 && held >= hold_cycles) hold_on = 1'b0;
      end
      if (valid && ready) begin
        if (write.subch < MaxSubch) taken_count[write.subch]++;
        if (record_on) taken.push_back('{cycle, write});
      end
      other_before = valid && write.subch != hold_subch;
    endfunction
  endclass

  phy_delay_port dly_phy = new();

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
