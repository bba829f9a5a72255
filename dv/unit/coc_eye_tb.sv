// Unit testbench of coc_eye against an independent model of the eye rule

module coc_eye_tb;
  import coc_pkg::*;

  parameter int unsigned NumSubch = 8;
  parameter int unsigned NumNibbles = 10;
  parameter int unsigned CodeWidth = 7;

  localparam int unsigned NumBits = BitsPerNibble * NumNibbles;
  localparam int unsigned NumCodes = 1 << CodeWidth;
  localparam int unsigned MaxCodes = 1 << MaxCodeWidth;
  localparam int unsigned MaxHysteresis = 7;
  localparam int unsigned MaxMismatchPrints = 20;

  // Cycles allowed for the RAM initialization sweep and for the result stream
  localparam int unsigned InitCycleLimit = 4 * NumSubch * NumNibbles + 256;
  localparam int unsigned ResultCycleLimit = 8 * NumNibbles + 256;
  localparam int unsigned ReadyCycleLimit = 4 * NumNibbles + 64;
  // Costed cycles of a row fold in the specification
  localparam int unsigned RowFoldLimit = NumNibbles + 48;

  typedef logic [MaxCodes-1:0] pattern_t;

  // Interval of one row or stack in the fold model, length 0 when empty
  typedef struct {
    int unsigned start;
    int unsigned length;
  } arc_model_t;

  typedef struct {
    logic empty;
    int unsigned side;
    int unsigned row;
    int unsigned center;
  } fold_expect_t;

  typedef struct {
    logic empty;
    int unsigned center;
    int unsigned width;
    int unsigned start;
  } eye_expect_t;

  // Clock, reset and DUT

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic cmd_valid;
  eye_cmd_t cmd;
  logic [NumBits-1:0] pass;
  logic cmd_ready;
  logic result_valid;
  eye_result_t result;
  logic done;
  logic init_done;

  coc_eye #(
      .NumSubch  (NumSubch),
      .NumNibbles(NumNibbles),
      .CodeWidth (CodeWidth)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_i(cmd),
      .pass_i(pass),
      .cmd_ready_o(cmd_ready),
      .result_valid_o(result_valid),
      .result_o(result),
      .done_o(done),
      .init_done_o(init_done)
  );

  // Loop bounds kept in variables so that Verilator does not unroll the code loops
  int unsigned num_codes = NumCodes;
  int unsigned num_bits = NumBits;
  int unsigned max_bits = MaxBits;

  // Test state

  string test_name = "random";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  longint unsigned cycle_budget = 4_000_000;
  int unsigned mismatches = 0;
  int unsigned bits_checked = 0;
  int unsigned sweeps_checked = 0;
  int unsigned sweeps_abandoned = 0;
  int unsigned overlapped_commands = 0;
  string first_failure = "";

  eye_result_t results[$];
  int unsigned done_count = 0;
  longint unsigned done_cycle = 0;
  longint unsigned accept_cycle = 0;
  int unsigned folds_checked = 0;
  int unsigned rows_folded = 0;
  int unsigned longest_row_fold = 0;
  logic expect_results = 1'b0;

  function automatic void fail(string reason);
    if (first_failure == "") first_failure = reason;
    if (mismatches < MaxMismatchPrints) $display("MISMATCH cycle %0d: %s", cycle, reason);
    mismatches++;
  endfunction

  task automatic finish_test();
    if (first_failure == "" && bits_checked == 0) first_failure = "no result was checked";
    $display(
        "checked %0d sweeps, %0d bit results, %0d sweeps abandoned, %0d commands during results, %0d cycles",
        sweeps_checked, bits_checked, sweeps_abandoned, overlapped_commands, cycle);
    if (rows_folded != 0)
      $display("folded %0d rows, checked %0d fold results, longest row fold %0d cycles",
               rows_folded, folds_checked, longest_row_fold);
    if (first_failure == "") begin
      $display("TEST PASSED: %s seed=%0d", test_name, seed);
      $finish;
    end else begin
      $display("TEST FAILED: %s seed=%0d: %s (%0d mismatches)", test_name, seed, first_failure,
               mismatches);
      $fatal(1);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > cycle_budget) begin
      $display("TEST FAILED: %s seed=%0d: watchdog, %0d cycles used", test_name, seed, cycle);
      $fatal(1);
    end
  end

  // Result monitor

  always @(posedge clk) begin
    if (rst_n) begin
      if (result_valid) begin
        if (!expect_results)
          fail($sformatf("result_valid_o with no finish pending, cycle %0d", cycle));
        results.push_back(result);
      end
      if (done) begin
        if (!expect_results) fail($sformatf("done_o with no finish pending, cycle %0d", cycle));
        done_count <= done_count + 1;
        done_cycle <= cycle;
        expect_results = 1'b0;
      end
      if (cmd_ready && !init_done)
        fail($sformatf("cmd_ready_o before init_done_o, cycle %0d", cycle));
    end else begin
      if (result_valid || done || cmd_ready)
        fail($sformatf("output high in reset, cycle %0d", cycle));
    end
  end

  // Sweeps

  class eye_sweep;
    int unsigned subch;
    int unsigned hysteresis;
    logic edge_search;
    pattern_t pattern[MaxBits];
    int unsigned next_code;
    logic started;
    string label;
    string bit_label[MaxBits];

    function new(int unsigned subch, int unsigned hysteresis, logic edge_search, string label);
      this.subch = subch;
      this.hysteresis = hysteresis;
      this.edge_search = edge_search;
      this.next_code = 0;
      this.started = 1'b0;
      this.label = label;
      for (int b = 0; b < max_bits; b++) begin
        this.pattern[b]   = '0;
        this.bit_label[b] = "";
      end
    endfunction
  endclass

  // A two-dimensional sweep: one pattern per row and bit
  class vref_sweep;
    int unsigned subch;
    int unsigned hysteresis;
    int unsigned rows;
    int unsigned per_row;
    logic shared;
    pattern_t pattern[MaxVrefRows][MaxBits];
    int unsigned row;
    int unsigned next_code;
    logic started;
    string label;

    function new(int unsigned subch, int unsigned hysteresis, int unsigned rows,
                 int unsigned per_row, logic shared, string label);
      this.subch = subch;
      this.hysteresis = hysteresis;
      this.rows = rows;
      this.per_row = per_row;
      this.shared = shared;
      this.row = 0;
      this.next_code = 0;
      this.started = 1'b0;
      this.label = label;
      for (int r = 0; r < int'(MaxVrefRows); r++) begin
        for (int b = 0; b < int'(MaxBits); b++) this.pattern[r][b] = '0;
      end
    endfunction
  endclass

  class eye_bench;
    eye_sweep pending;
    longint unsigned pending_cycle;
    int unsigned pending_done_count;
    logic [MaxSubch-1:0] busy = '0;

    // Random helpers

    function int pick(int low, int high);
      if (high <= low) return low;
      return low + ($urandom % (high - low + 1));
    endfunction

    function pattern_t random_word();
      pattern_t value;
      for (int i = 0; i < MaxCodes / 32; i++) value[i*32+:32] = $urandom;
      return value;
    endfunction

    // Eye rule
    //
    // Written from the rotation definition: rotate after the last failing run
    // of at least H codes, scan once with hysteresis, keep the longest run with
    // ties to the smallest first code, center at start + (len - 1) / 2.

    function logic code_pass(pattern_t pattern, int code);
      return pattern[((code%NumCodes)+NumCodes)%NumCodes];
    endfunction

    function eye_expect_t eye_rule(pattern_t pattern, int unsigned hysteresis);
      eye_expect_t expect_value;
      int rotation = -1;
      int longest_pass = 0;
      int pass_count = 0;
      int fail_count = 0;
      int first = 0;
      int last = 0;
      int best_len = 0;
      int best_start = 0;
      logic open = 1'b0;
      logic any_pass = 1'b0;
      logic any_fail = 1'b0;

      expect_value.empty  = 1'b1;
      expect_value.center = 0;
      expect_value.width  = 0;
      expect_value.start  = 0;

      for (int code = 0; code < num_codes; code++) begin
        if (pattern[code]) any_pass = 1'b1;
        else any_fail = 1'b1;
      end
      if (!any_pass) return expect_value;

      // Last failing run of at least H codes, ending right before a pass
      if (any_fail) begin
        for (int code = 0; code < num_codes; code++) begin
          if (!code_pass(pattern, code) && code_pass(pattern, code + 1)) begin
            int run_len = 0;
            while (run_len < NumCodes && !code_pass(pattern, code - run_len)) run_len++;
            if (run_len >= int'(hysteresis)) rotation = (code + 1) % NumCodes;
          end
        end
      end

      // No such run: the whole circle or nothing
      if (rotation < 0) begin
        if (!any_fail) begin
          longest_pass = NumCodes;
        end else begin
          for (int code = 0; code < num_codes; code++) begin
            int run_len = 0;
            if (code_pass(pattern, code) && !code_pass(pattern, code - 1)) begin
              while (code_pass(pattern, code + run_len)) run_len++;
              if (run_len > longest_pass) longest_pass = run_len;
            end
          end
        end
        if (longest_pass >= int'(hysteresis)) begin
          expect_value.empty  = 1'b0;
          expect_value.center = 0;
          expect_value.width  = NumCodes;
          expect_value.start  = 0;
        end
        return expect_value;
      end

      // Scan of the rotated sweep
      for (int index = 0; index <= num_codes; index++) begin
        logic close_now = 1'b0;
        if (index < NumCodes) begin
          if (code_pass(pattern, rotation + index)) begin
            pass_count++;
            fail_count = 0;
            if (open) begin
              last = index;
            end else if (pass_count >= int'(hysteresis)) begin
              open  = 1'b1;
              first = index - int'(hysteresis) + 1;
              last  = index;
            end
          end else begin
            fail_count++;
            pass_count = 0;
            if (open && fail_count >= int'(hysteresis)) close_now = 1'b1;
          end
        end else begin
          close_now = open;
        end
        if (close_now) begin
          int run_len = last - first + 1;
          int run_start = (rotation + first) % NumCodes;
          open = 1'b0;
          if (run_len > best_len || (run_len == best_len && run_start < best_start)) begin
            best_len   = run_len;
            best_start = run_start;
          end
        end
      end

      if (best_len > 0) begin
        expect_value.empty  = 1'b0;
        expect_value.width  = best_len;
        expect_value.start  = best_start;
        expect_value.center = (best_start + (best_len - 1) / 2) % NumCodes;
      end
      return expect_value;
    endfunction

    // Assumptions where the specification is open
    //
    // The width field is eight bits wide, so a whole-circle width of 256 at
    // CodeWidth 8 cannot be shown. We expect it modulo 256.
    function int unsigned width_field(int unsigned width);
      return width % 256;
    endfunction

    // A transition search reports the 0-to-1 edge, the first code of the run
    // the eye rule picks, in the center field. The width is not checked.
    localparam logic CheckTransitionWidth = 1'b0;
    function eye_expect_t transition_rule(pattern_t pattern, int unsigned hysteresis);
      eye_expect_t expect_value = eye_rule(pattern, hysteresis);
      expect_value.center = expect_value.start;
      return expect_value;
    endfunction

    function string pattern_text(pattern_t pattern);
      string text = "";
      for (int code = 0; code < num_codes; code++) text = {text, pattern[code] ? "1" : "0"};
      return text;
    endfunction

    // Command driver

    task idle_inputs();
      cmd_valid = 1'b0;
      cmd = eye_cmd_t'({$urandom, $urandom});
      pass = NumBits'({$urandom, $urandom});
    endtask

    task send(eye_op_e op, eye_sweep sweep, int unsigned code, logic [NumBits-1:0] pass_bits);
      eye_cmd_t value;
      value = eye_cmd_t'({$urandom, $urandom});
      value.op = op;
      value.subch = subch_id_t'(sweep.subch);
      value.code = code_t'(code);
      value.hysteresis = 3'(sweep.hysteresis);
      value.edge_search = sweep.edge_search;
      value.row = '0;
      value.codes_per_row = '0;
      value.vref_shared = 1'b0;
      value.fold = 1'b0;
      send_value(value, pass_bits);
    endtask

    task send_value(eye_cmd_t value, logic [NumBits-1:0] pass_bits);
      int unsigned waited = 0;
      eye_op_e op = value.op;
      cmd_valid = 1'b1;
      cmd = value;
      pass = pass_bits;
      forever begin
        @(posedge clk);
        if (cmd_ready) begin
          if (expect_results && op == EYE_OP_CODE) overlapped_commands++;
          accept_cycle = cycle;
          break;
        end
        waited++;
        if (waited > ReadyCycleLimit + InitCycleLimit) begin
          fail($sformatf(
               "cmd_ready_o low for %0d cycles on op %s subch %0d code %0d",
               waited,
               op.name(),
               value.subch,
               value.code
               ));
          finish_test();
        end
      end
      @(negedge clk);
      idle_inputs();
      repeat ($urandom % 3) @(negedge clk);
    endtask

    function logic [NumBits-1:0] pass_vector(eye_sweep sweep, int unsigned code);
      logic [NumBits-1:0] bits;
      for (int b = 0; b < num_bits; b++) bits[b] = sweep.pattern[b][code];
      return bits;
    endfunction

    task send_codes(eye_sweep sweep, int unsigned count);
      if (!sweep.started) begin
        send(EYE_OP_START, sweep, 0, pass_vector(sweep, 0) ^ NumBits'($urandom));
        sweep.started = 1'b1;
      end
      for (int i = 0; i < int'(count) && sweep.next_code < num_codes; i++) begin
        send(EYE_OP_CODE, sweep, sweep.next_code, pass_vector(sweep, sweep.next_code));
        sweep.next_code++;
      end
    endtask

    // Finish a sweep and check every bit of every nibble

    task finish_sweep(eye_sweep sweep, logic overlap);
      complete_finish();
      send_codes(sweep, NumCodes);
      results.delete();
      pending_done_count = done_count;
      expect_results = 1'b1;
      send(EYE_OP_FINISH, sweep, 0, NumBits'($urandom));
      pending = sweep;
      pending_cycle = cycle;
      if (!overlap) complete_finish();
    endtask

    // Results of the pending finish, checked once its done_o has been seen
    task complete_finish();
      logic [MaxNibbles-1:0] seen = '0;
      if (pending == null) return;
      while (done_count == pending_done_count) begin
        if (cycle > pending_cycle + ResultCycleLimit) begin
          fail($sformatf(
               "no done_o within %0d cycles of finish, subch %0d", ResultCycleLimit, pending.subch
               ));
          finish_test();
        end
        @(negedge clk);
      end
      if (done_cycle > pending_cycle + ResultCycleLimit)
        fail($sformatf(
             "done_o %0d cycles after finish, subch %0d", done_cycle - pending_cycle, pending.subch
             ));
      if (results.size() != NumNibbles)
        fail($sformatf(
             "subch %0d: %0d results before done_o, expected %0d",
             pending.subch,
             results.size(),
             NumNibbles
             ));

      foreach (results[i]) begin
        int unsigned nibble = results[i].nibble;
        if (nibble >= NumNibbles) begin
          fail($sformatf("result for nibble %0d out of range", nibble));
          continue;
        end
        if (seen[nibble]) fail($sformatf("nibble %0d reported twice", nibble));
        seen[nibble] = 1'b1;
        for (int b = 0; b < BitsPerNibble; b++) check_bit(pending, nibble, b, results[i]);
      end
      busy[pending.subch] = 1'b0;
      pending = null;
      sweeps_checked++;
    endtask

    task check_bit(eye_sweep sweep, int unsigned nibble, int unsigned b, eye_result_t seen);
      int unsigned dq = nibble * BitsPerNibble + b;
      eye_expect_t expect_value;
      logic bad = 1'b0;
      string what;

      expect_value = sweep.edge_search ? transition_rule(sweep.pattern[dq], sweep.hysteresis) :
          eye_rule(sweep.pattern[dq], sweep.hysteresis);
      bits_checked++;

      if (seen.empty[b] !== expect_value.empty) bad = 1'b1;
      if (!expect_value.empty) begin
        if (seen.center[b] !== code_t'(expect_value.center)) bad = 1'b1;
        if ((!sweep.edge_search || CheckTransitionWidth) && seen.width[b] !== code_t'(width_field(
                expect_value.width
            )))
          bad = 1'b1;
      end
      if (!$isunknown(seen.center[b]) && (seen.center[b] >> CodeWidth) != 0) bad = 1'b1;

      if (bad) begin
        string search = "eye search";
        string expected = "empty";
        if (sweep.edge_search) search = "transition search";
        if (!expect_value.empty)
          expected = $sformatf(
              "center %0d width %0d", expect_value.center, width_field(expect_value.width)
          );
        what = $sformatf(
            "%s%s, %s, subch %0d nibble %0d bit %0d H=%0d: expected %s, seen empty %0b center %0d width %0d",
            sweep.label,
            sweep.bit_label[dq],
            search,
            sweep.subch,
            nibble,
            b,
            sweep.hysteresis,
            expected,
            seen.empty[b],
            seen.center[b],
            seen.width[b]
        );
        fail($sformatf("%s, pattern from code 0: %s", what, pattern_text(sweep.pattern[dq])));
      end
    endtask

    // Pattern generators

    function pattern_t put_run(pattern_t pattern, int start, int len, logic value);
      for (int i = 0; i < len; i++) pattern[((start+i)%NumCodes+NumCodes)%NumCodes] = value;
      return pattern;
    endfunction

    function pattern_t eye_pattern(int start, int len);
      return put_run('0, start, len, 1'b1);
    endfunction

    // Short glitches inside and outside an eye
    function pattern_t add_glitches(pattern_t pattern, int unsigned hysteresis, int unsigned count);
      for (int i = 0; i < int'(count); i++) begin
        int start = $urandom % NumCodes;
        int len = (hysteresis > 1) ? pick(1, hysteresis - 1) : 1;
        pattern = put_run(pattern, start, len, ~pattern[start]);
      end
      return pattern;
    endfunction

    function pattern_t random_pattern(int unsigned hysteresis);
      pattern_t pattern;
      case ($urandom % 8)
        0, 1, 2: begin
          pattern = eye_pattern($urandom % NumCodes, pick(1, NumCodes));
        end
        3, 4: begin
          pattern = eye_pattern($urandom % NumCodes, pick(hysteresis, NumCodes / 2));
          pattern = add_glitches(pattern, hysteresis, pick(1, 6));
        end
        5: begin
          int len = pick(1, NumCodes / 4);
          int first = $urandom % NumCodes;
          pattern = eye_pattern(first, len);
          pattern = put_run(pattern, first + len + pick(1, NumCodes / 4), len, 1'b1);
        end
        6: begin
          int unsigned density = pick(1, 15);
          pattern = '0;
          for (int code = 0; code < num_codes; code++) pattern[code] = ($urandom % 16) < density;
        end
        default: begin
          pattern = random_word();
        end
      endcase
      return pattern;
    endfunction

    // Single failing codes at most H-1 apart, and a passing stretch of across
    // codes that wraps past zero
    function pattern_t across_zero_only(int unsigned hysteresis, int unsigned across);
      pattern_t pattern = '1;
      int past = pick(1, across - 1);
      int last_fail = NumCodes - 1 - (across - past);
      for (int code = past; code < last_fail; code += hysteresis) pattern[code] = 1'b0;
      pattern[last_fail] = 1'b0;
      return pattern;
    endfunction

    // Directed cases for one hysteresis value
    function void directed_cases(int unsigned hysteresis, ref pattern_t cases[$],
                                 ref string names[$]);
      int h = hysteresis;
      int quarter = NumCodes / 4;

      // Eye wrapping past zero by 1 to H-1 codes, and the reverse
      for (int tail = 1; tail < int'(h); tail++) begin
        int body = pick(h + 1, quarter);
        cases.push_back(eye_pattern(NumCodes - body, body + tail));
        names.push_back($sformatf("wrap, %0d codes past zero", tail));
        cases.push_back(eye_pattern(NumCodes - tail, body + tail));
        names.push_back($sformatf("wrap, %0d codes below the top", tail));
        cases.push_back(add_glitches(eye_pattern(NumCodes - body, body + tail), h, 1));
        names.push_back($sformatf("wrap, %0d codes past zero, glitch", tail));
      end
      // Split across zero with both parts shorter than H, so no part opens a run alone
      for (int below = 1; below < int'(h); below++) begin
        for (int past = 1; past < int'(h); past++) begin
          cases.push_back(eye_pattern(NumCodes - below, below + past));
          names.push_back($sformatf("split, %0d below the top and %0d past zero", below, past));
        end
      end
      if (h > 1) begin
        cases.push_back(across_zero_only(h, h));
        names.push_back("whole circle, H in a row only across zero");
        cases.push_back(across_zero_only(h, h - 1));
        names.push_back("short fails only, H-1 in a row across zero");
      end
      cases.push_back(eye_pattern(NumCodes - 18, 21));
      names.push_back("wrap, top 18 and 3 past zero");
      cases.push_back(eye_pattern(NumCodes - pick(h, quarter), quarter));
      names.push_back("wrap, long both sides");
      cases.push_back(eye_pattern(0, pick(h, quarter)));
      names.push_back("eye from code zero");
      cases.push_back(eye_pattern(NumCodes - quarter, quarter));
      names.push_back("eye ending at the top code");

      // Glitches shorter than H inside and outside an eye
      if (h > 1) begin
        for (int len = 1; len < int'(h); len++) begin
          int start = pick(0, NumCodes - 1);
          int width = pick(2 * h + len + 2, NumCodes / 2);
          pattern_t pattern = eye_pattern(start, width);
          cases.push_back(put_run(pattern, start + pick(1, width - len - 1), len, 1'b0));
          names.push_back($sformatf("fail glitch of %0d inside", len));
          cases.push_back(put_run(pattern, start + h, len, 1'b0));
          names.push_back($sformatf("fail glitch of %0d right after opening", len));
          cases.push_back(put_run(pattern, start + width - len - 1, len, 1'b0));
          names.push_back($sformatf("fail glitch of %0d before the end", len));
          cases.push_back(put_run(pattern, start + width + pick(h, NumCodes / 4), len, 1'b1));
          names.push_back($sformatf("pass glitch of %0d outside", len));
          cases.push_back(put_run(pattern, start + width + len, len, 1'b1));
          names.push_back($sformatf("pass glitch of %0d close after the eye", len));
          cases.push_back(put_run(pattern, start - 2 * len, len, 1'b1));
          names.push_back($sformatf("pass glitch of %0d close before the eye", len));
          cases.push_back(put_run('0, pick(0, NumCodes - 1), len, 1'b1));
          names.push_back($sformatf("lone pass glitch of %0d", len));
        end
      end
      begin
        int start = pick(0, NumCodes - 1);
        pattern_t pattern = eye_pattern(start, 3 * h + 6);
        cases.push_back(put_run(pattern, start + h + 2, h, 1'b0));
        names.push_back("fail gap of exactly H splits the eye");
        cases.push_back(eye_pattern(pick(0, NumCodes - 1), h));
        names.push_back("eye of exactly H");
        if (h > 1) begin
          cases.push_back(eye_pattern(pick(0, NumCodes - 1), h - 1));
          names.push_back("eye of H-1, empty");
        end
      end

      // Empty, whole circle and ties
      cases.push_back('0);
      names.push_back("all fail");
      cases.push_back('1);
      names.push_back("all pass");
      if (h > 1) begin
        cases.push_back(put_run('1, pick(0, NumCodes - 1), h - 1, 1'b0));
        names.push_back("whole circle with one short fail");
        cases.push_back(put_run(put_run('1, 5, h - 1, 1'b0), NumCodes / 2, h - 1, 1'b0));
        names.push_back("whole circle with two short fails");
      end
      cases.push_back(put_run('1, pick(0, NumCodes - 1), h, 1'b0));
      names.push_back("circle with one fail run of H");
      begin
        int len = pick(h, NumCodes / 4 - h);
        int first = pick(0, NumCodes / 4);
        int second = first + len + pick(h, NumCodes / 4);
        cases.push_back(put_run(eye_pattern(first, len), second, len, 1'b1));
        names.push_back("two equal eyes");
        cases.push_back(put_run(eye_pattern(NumCodes - 3, len), NumCodes / 2, len, 1'b1));
        names.push_back("equal eyes, one wrapping");
        cases.push_back(put_run(eye_pattern(NumCodes - len + 1, len), 10, len, 1'b1));
        names.push_back("equal eyes, one wrapping by one code");
        cases.push_back(
            put_run(
            put_run(eye_pattern(3, len), 3 + len + h, len, 1'b1), NumCodes - len - h, len, 1'b1));
        names.push_back("three equal eyes");
      end
    endfunction

    // Tests

    task reset_dut(int unsigned cycles, logic hold_valid);
      @(negedge clk);
      rst_n = 1'b0;
      idle_inputs();
      cmd_valid = hold_valid;
      repeat (cycles) @(negedge clk);
      rst_n = 1'b1;
      idle_inputs();
    endtask

    task wait_init();
      int unsigned waited = 0;
      while (!init_done) begin
        @(negedge clk);
        waited++;
        if (waited > InitCycleLimit) begin
          fail($sformatf("init_done_o not high within %0d cycles", InitCycleLimit));
          finish_test();
        end
      end
    endtask

    // Interleaved random sweeps on several subchannels
    task run_random(int unsigned total, int unsigned parallel, logic edge_search, logic abandon,
                    logic overlap);
      eye_sweep active[$];
      int unsigned spawned = 0;

      while (spawned < total || active.size() > 0) begin
        while (spawned < total && active.size() < int'(parallel) && busy[NumSubch-1:0] != '1) begin
          int unsigned subch;
          eye_sweep sweep;
          do subch = $urandom % NumSubch; while (busy[subch]);
          sweep = new(subch, pick(1, MaxHysteresis), edge_search, $sformatf("sweep %0d", spawned));
          for (int b = 0; b < num_bits; b++) begin
            if (edge_search) sweep.pattern[b] = step_pattern(sweep.hysteresis);
            else sweep.pattern[b] = random_pattern(sweep.hysteresis);
          end
          busy[subch] = 1'b1;
          active.push_back(sweep);
          spawned++;
        end
        if (active.size() == 0) begin
          complete_finish();
        end else begin
          int index = $urandom % active.size();
          eye_sweep sweep = active[index];

          // An abandoned sweep is dropped and its subchannel starts afresh
          if (abandon && sweep.started && sweep.next_code < NumCodes && ($urandom % 6) == 0) begin
            string label = $sformatf("restart after code %0d, %s", sweep.next_code, sweep.label);
            eye_sweep fresh = new(sweep.subch, pick(1, MaxHysteresis), edge_search, label);
            for (int b = 0; b < num_bits; b++) fresh.pattern[b] = random_pattern(fresh.hysteresis);
            active[index] = fresh;
            sweep = fresh;
            sweeps_abandoned++;
          end

          send_codes(sweep, pick(1, NumCodes / 3));
          if (sweep.next_code == NumCodes && ($urandom % 2) == 0) begin
            finish_sweep(sweep, overlap);
            active.delete(index);
          end
        end
      end
      complete_finish();
    endtask

    task run_directed();
      for (int unsigned h = 1; h <= MaxHysteresis; h++) begin
        pattern_t cases[$];
        string names[$];
        directed_cases(h, cases, names);
        for (int j = 0; j < cases.size(); j++) begin
          eye_sweep sweep = new($urandom % NumSubch, h, 1'b0, "directed");
          eye_sweep other;
          for (int b = 0; b < num_bits; b++) begin
            int index = (j + b) % cases.size();
            sweep.pattern[b]   = cases[index];
            sweep.bit_label[b] = $sformatf(" '%s'", names[index]);
          end
          if (NumSubch > 1) begin
            other = new(
                (sweep.subch + 1 + $urandom % (NumSubch - 1)) % NumSubch,
                pick(
                    1, MaxHysteresis
                ),
                1'b0,
                "neighbour"
            );
            for (int b = 0; b < num_bits; b++) other.pattern[b] = random_pattern(other.hysteresis);
            while (sweep.next_code < NumCodes) begin
              send_codes(sweep, pick(1, NumCodes / 2));
              send_codes(other, pick(1, NumCodes / 2));
            end
            finish_sweep(sweep, 1'b0);
            finish_sweep(other, 1'b0);
          end else begin
            finish_sweep(sweep, 1'b0);
          end
        end
      end
    endtask

    // A clean 0-to-1 step: one failing and one passing run, each at least H long
    function pattern_t step_pattern(int unsigned hysteresis);
      int len = pick(hysteresis, NumCodes - hysteresis);
      return eye_pattern($urandom % NumCodes, len);
    endfunction

    task run_transition();
      eye_sweep sweep;
      run_random(40, 3, 1'b1, 1'b0, 1'b0);
      sweep = new(0, 1, 1'b1, "transition, all fail");
      finish_sweep(sweep, 1'b0);
    endtask

    // Reset in the middle of sweeps, then a command in the first cycle after it
    task run_reset();
      eye_sweep first = new(0, 3, 1'b0, "before reset");
      eye_sweep after;
      for (int b = 0; b < num_bits; b++) first.pattern[b] = random_pattern(3);
      send_codes(first, NumCodes / 2);
      reset_dut(pick(1, 8), 1'b1);
      after = new(0, pick(1, 7), 1'b0, "first sweep after reset");
      for (int b = 0; b < num_bits; b++) after.pattern[b] = random_pattern(after.hysteresis);
      send_codes(after, NumCodes);
      if (!init_done) fail("init_done_o low after the first command was accepted");
      finish_sweep(after, 1'b0);
      run_random(12, 4, 1'b0, 1'b0, 1'b0);
    endtask


    // Fold rule
    //
    // Written from the two-dimensional eye rule: every stack of rows is
    // visited in the order of its top row and then its row count, cut from the
    // top row down, with side min(rows * K, length) and the middle row
    // top - rows / 2. The center comes from the stack's interval when the row
    // count is odd. When it is even, it comes from the interval of the rows
    // below the top row if that one is not empty and its center is a code of
    // the stack's interval. A later stack replaces the best with a larger
    // side, or with an equal nonzero side and a larger sum rows * K + length
    // (the shortest length over the nibbles when shared).

    function arc_model_t row_arc(pattern_t pattern, int unsigned hysteresis);
      eye_expect_t row_eye = eye_rule(pattern, hysteresis);
      arc_model_t arc;
      arc.start  = row_eye.empty ? 0 : row_eye.start;
      arc.length = row_eye.empty ? 0 : row_eye.width;
      return arc;
    endfunction

    // Codes of both intervals as sets. Of several pieces the longest wins,
    // and on a tie the first one met going up from the upper interval's start.
    function arc_model_t cut_model(arc_model_t upper, arc_model_t lower);
      pattern_t upper_codes = '0;
      pattern_t lower_codes = '0;
      pattern_t both;
      arc_model_t piece = '{start: 0, length: 0};
      int best_distance = NumCodes;
      if (upper.length == 0 || lower.length == 0) return piece;
      if (upper.length == NumCodes) return lower;
      if (lower.length == NumCodes) return upper;
      for (int i = 0; i < int'(upper.length); i++) upper_codes[(upper.start+i)%NumCodes] = 1'b1;
      for (int i = 0; i < int'(lower.length); i++) lower_codes[(lower.start+i)%NumCodes] = 1'b1;
      both = upper_codes & lower_codes;
      for (int code = 0; code < num_codes; code++) begin
        if (both[code] && !both[(code+NumCodes-1)%NumCodes]) begin
          int run = 0;
          int distance = (code + NumCodes - int'(upper.start)) % NumCodes;
          while (run < NumCodes && both[(code+run)%NumCodes]) run++;
          if (run > int'(piece.length) || (run == int'(piece.length) && distance < best_distance))
          begin
            piece.start = code;
            piece.length = run;
            best_distance = distance;
          end
        end
      end
      return piece;
    endfunction

    function void fold_model(vref_sweep sweep, ref fold_expect_t expect_value[MaxNibbles]);
      arc_model_t arcs[MaxVrefRows][MaxNibbles];
      int unsigned per_row = (sweep.per_row == 0) ? 1 : sweep.per_row;
      int unsigned shared_best = 0;
      int unsigned shared_best_sum = 0;
      int unsigned best_sum[MaxNibbles];
      logic ever[MaxNibbles];
      logic all_ever = 1'b1;

      for (int n = 0; n < int'(MaxNibbles); n++) begin
        expect_value[n] = '{empty: 1'b1, side: 0, row: 0, center: 0};
        best_sum[n] = 0;
        ever[n] = 1'b0;
      end
      for (int r = 0; r < int'(sweep.rows); r++) begin
        for (int n = 0; n < int'(NumNibbles); n++) begin
          arcs[r][n] = row_arc(sweep.pattern[r][n*BitsPerNibble], sweep.hysteresis);
          if (arcs[r][n].length != 0) ever[n] = 1'b1;
        end
      end
      for (int n = 0; n < int'(NumNibbles); n++) all_ever &= ever[n];

      for (int top = 0; top < int'(sweep.rows); top++) begin
        arc_model_t running[MaxNibbles];
        arc_model_t below_top[MaxNibbles];
        for (int n = 0; n < int'(NumNibbles); n++) running[n] = arcs[top][n];
        for (int count = 1; count <= top + 1; count++) begin
          int unsigned side[MaxNibbles];
          int unsigned center[MaxNibbles];
          int unsigned smallest = '1;
          int unsigned shortest = '1;
          int unsigned height = count * per_row;
          int unsigned middle = top - count / 2;
          if (count > 1) begin
            for (int n = 0; n < int'(NumNibbles); n++) begin
              running[n] = cut_model(running[n], arcs[top-count+1][n]);
              below_top[n] = (count == 2) ? arcs[top-1][n] :
                  cut_model(below_top[n], arcs[top-count+1][n]);
            end
          end
          for (int n = 0; n < int'(NumNibbles); n++) begin
            side[n] = (running[n].length < height) ? running[n].length : height;
            center[n] = (running[n].length == 0) ? 0 :
                (running[n].start + (running[n].length - 1) / 2) % NumCodes;
            if (count % 2 == 0 && below_top[n].length != 0) begin
              int unsigned below_center =
                  (below_top[n].start + (below_top[n].length - 1) / 2) % NumCodes;
              if (((below_center + NumCodes - running[n].start) % NumCodes) < running[n].length)
                center[n] = below_center;
            end
            if (side[n] < smallest) smallest = side[n];
            if (running[n].length < shortest) shortest = running[n].length;
          end
          if (sweep.shared) begin
            if (smallest > shared_best ||
                (smallest == shared_best && smallest != 0 &&
                 height + shortest > shared_best_sum)) begin
              shared_best = smallest;
              shared_best_sum = height + shortest;
              for (int n = 0; n < int'(NumNibbles); n++)
                expect_value[n] = '{empty: 1'b0, side: side[n], row: middle, center: center[n]};
            end
          end else begin
            for (int n = 0; n < int'(NumNibbles); n++) begin
              if (side[n] > expect_value[n].side ||
                  (side[n] == expect_value[n].side && side[n] != 0 &&
                   height + running[n].length > best_sum[n])) begin
                expect_value[n] = '{empty: 1'b0, side: side[n], row: middle, center: center[n]};
                best_sum[n] = height + running[n].length;
              end
            end
          end
        end
      end

      // A shared fold with no square flags the nibbles that never passed, or all
      for (int n = 0; n < int'(NumNibbles); n++) begin
        if (sweep.shared) expect_value[n].empty = (shared_best == 0) && (!ever[n] || all_ever);
        else expect_value[n].empty = (expect_value[n].side == 0);
      end
    endfunction

    // Driver of the two-dimensional sweeps

    task vref_send(vref_sweep sweep, eye_op_e op, int unsigned code,
                   logic [NumBits-1:0] pass_bits, logic fold);
      eye_cmd_t value;
      value = eye_cmd_t'({$urandom, $urandom});
      value.op = op;
      value.subch = subch_id_t'(sweep.subch);
      value.code = code_t'(code);
      value.hysteresis = 3'(sweep.hysteresis);
      value.edge_search = 1'b0;
      value.row = 8'(sweep.row);
      value.codes_per_row = 8'(sweep.per_row);
      value.vref_shared = sweep.shared;
      value.fold = fold;
      send_value(value, pass_bits);
    endtask

    function logic [NumBits-1:0] vref_pass(vref_sweep sweep, int unsigned code);
      logic [NumBits-1:0] bits;
      for (int b = 0; b < num_bits; b++) bits[b] = sweep.pattern[sweep.row][b][code];
      return bits;
    endfunction

    task wait_done(longint unsigned from, int unsigned limit, string what);
      while (done_count == pending_done_count) begin
        if (cycle > from + limit) begin
          fail($sformatf("no done_o within %0d cycles of %s", limit, what));
          finish_test();
        end
        @(negedge clk);
      end
    endtask

    // A row command folds the row and pulses done with no results
    task vref_row_end(vref_sweep sweep);
      longint unsigned start;
      complete_finish();
      results.delete();
      pending_done_count = done_count;
      expect_results = 1'b1;
      vref_send(sweep, EYE_OP_ROW, 0, NumBits'($urandom), 1'b0);
      start = accept_cycle;
      wait_done(start, RowFoldLimit, $sformatf("row %0d of %s", sweep.row, sweep.label));
      if (done_cycle - start > longest_row_fold) longest_row_fold = int'(done_cycle - start);
      if (done_cycle > start + RowFoldLimit)
        fail($sformatf("row %0d of %s folded in %0d cycles, over the costed %0d", sweep.row,
                       sweep.label, done_cycle - start, RowFoldLimit));
      if (results.size() != 0)
        fail($sformatf("row %0d of %s streamed %0d results", sweep.row, sweep.label,
                       results.size()));
      rows_folded++;
    endtask

    task vref_advance(vref_sweep sweep, int unsigned count);
      for (int i = 0; i < int'(count) && sweep.row < sweep.rows; i++) begin
        if (!sweep.started) begin
          vref_send(sweep, EYE_OP_START, 0, NumBits'($urandom), 1'b0);
          sweep.started = 1'b1;
        end
        vref_send(sweep, EYE_OP_CODE, sweep.next_code, vref_pass(sweep, sweep.next_code), 1'b0);
        sweep.next_code++;
        if (sweep.next_code == NumCodes) begin
          vref_row_end(sweep);
          sweep.row++;
          sweep.next_code = 0;
          sweep.started = 1'b0;
        end
      end
    endtask

    // Fold result, checked against the model and, where given, a hand value
    task vref_finish(vref_sweep sweep, logic check_hand, fold_expect_t hand);
      fold_expect_t expect_value[MaxNibbles];
      logic [MaxNibbles-1:0] seen = '0;
      complete_finish();
      results.delete();
      pending_done_count = done_count;
      expect_results = 1'b1;
      vref_send(sweep, EYE_OP_FINISH, 0, NumBits'($urandom), 1'b1);
      wait_done(accept_cycle, ResultCycleLimit, $sformatf("the fold finish of %s", sweep.label));
      fold_model(sweep, expect_value);
      if (check_hand && (expect_value[0].empty !== hand.empty || (!hand.empty &&
          (expect_value[0].side != hand.side || expect_value[0].row != hand.row ||
           expect_value[0].center != hand.center))))
        fail($sformatf("%s: the model gives empty %0b side %0d row %0d center %0d against %0b %0d %0d %0d",
                       sweep.label, expect_value[0].empty, expect_value[0].side,
                       expect_value[0].row, expect_value[0].center, hand.empty, hand.side,
                       hand.row, hand.center));
      if (results.size() != NumNibbles)
        fail($sformatf("%s: %0d fold results, expected %0d", sweep.label, results.size(),
                       NumNibbles));
      foreach (results[i]) begin
        int unsigned nibble = results[i].nibble;
        fold_expect_t want;
        logic bad = 1'b0;
        if (nibble >= NumNibbles) begin
          fail($sformatf("fold result for nibble %0d out of range", nibble));
          continue;
        end
        if (seen[nibble]) fail($sformatf("fold result for nibble %0d twice", nibble));
        seen[nibble] = 1'b1;
        want = expect_value[nibble];
        bits_checked++;
        for (int b = 0; b < BitsPerNibble; b++) begin
          if (results[i].empty[b] !== want.empty) bad = 1'b1;
          if (!want.empty) begin
            if (results[i].center[b] !== code_t'(want.center)) bad = 1'b1;
            if (results[i].width[b] !== code_t'(width_field(want.side))) bad = 1'b1;
          end
        end
        if (!want.empty && results[i].best_row !== 8'(want.row)) bad = 1'b1;
        if (bad)
          fail($sformatf(
               "%s, subch %0d nibble %0d, %0d rows, K %0d, %s, H=%0d: expected empty %0b side %0d row %0d center %0d, seen empty %b side %0d row %0d center %0d",
               sweep.label, sweep.subch, nibble, sweep.rows, sweep.per_row,
               sweep.shared ? "shared" : "per nibble", sweep.hysteresis, want.empty, want.side,
               want.row, want.center, results[i].empty, results[i].width[0],
               results[i].best_row, results[i].center[0]));
      end
      folds_checked++;
    endtask

    // Region generators

    function int distance_of(int a, int b);
      return (a > b) ? a - b : b - a;
    endfunction

    function pattern_t diamond_row(int center, int width, int middle, int slope, int drift,
                                   int row);
      int row_width = width - slope * distance_of(row, middle);
      if (row_width <= 0) return '0;
      return eye_pattern(center + drift * row - row_width / 2, row_width);
    endfunction

    function void fill_vref(vref_sweep sweep, int unsigned mode);
      int empty_nibble = $urandom % NumNibbles;
      int base_center = $urandom % NumCodes;
      for (int n = 0; n < int'(NumNibbles); n++) begin
        int center = (mode == 1 && ($urandom % 2) == 0) ? base_center : $urandom % NumCodes;
        int width = pick(sweep.hysteresis, NumCodes / 2);
        int middle = pick(0, sweep.rows - 1);
        int slope = pick(0, 6);
        int drift = pick(-2, 2);
        int long_width = pick(NumCodes / 2 + 1, NumCodes - 2);
        for (int r = 0; r < int'(sweep.rows); r++) begin
          pattern_t composite;
          case (mode)
            0: composite = diamond_row(center, width, middle, slope, drift, r);
            1: composite = eye_pattern(center - width / 2, width);
            2: composite = random_pattern(sweep.hysteresis);
            3: composite = eye_pattern(center + r * (NumCodes / 3 + 1), long_width);
            4: composite = (n == empty_nibble) ? '0 :
                diamond_row(center, width, middle, slope, drift, r);
            5: composite = ((r + n) % 2 == 0) ? eye_pattern(center - width / 2, width) : '0;
            default: begin
              composite = diamond_row(center, width, middle, slope, drift, r);
              if (($urandom % 8) == 0) composite = '1;
              else if (($urandom % 8) == 0) composite = '0;
              else composite = add_glitches(composite, sweep.hysteresis, pick(0, 3));
            end
          endcase
          sweep.pattern[r][n*BitsPerNibble] = composite;
          for (int b = 1; b < BitsPerNibble; b++)
            sweep.pattern[r][n*BitsPerNibble+b] = random_word();
        end
      end
    endfunction

    function int unsigned random_rows();
      int unsigned choice = $urandom % 10;
      if (choice < 7) return pick(1, 8);
      if (choice < 9) return pick(9, 16);
      return pick(17, MaxVrefRows);
    endfunction

    function int unsigned random_per_row();
      case ($urandom % 8)
        0: return 0;
        1: return 1;
        2: return 255;
        3: return pick(1, 64);
        default: return 1 << pick(1, 4);
      endcase
    endfunction

    function vref_sweep new_vref(int unsigned subch, string label);
      vref_sweep sweep = new(subch, pick(1, MaxHysteresis), random_rows(), random_per_row(),
                             ($urandom % 2) == 1, label);
      int unsigned mode = $urandom % 7;
      sweep.label = $sformatf("%s, region %0d", label, mode);
      fill_vref(sweep, mode);
      return sweep;
    endfunction

    // Interleaved two-dimensional sweeps on several subchannels, some dropped
    // and started again from row 0, some fold results asked for twice
    task run_fold(int unsigned total, int unsigned parallel);
      vref_sweep active[$];
      int unsigned spawned = 0;
      fold_expect_t none = '{empty: 1'b0, side: 0, row: 0, center: 0};

      while (spawned < total || active.size() > 0) begin
        while (spawned < total && active.size() < int'(parallel) && busy[NumSubch-1:0] != '1) begin
          int unsigned subch;
          do subch = $urandom % NumSubch; while (busy[subch]);
          busy[subch] = 1'b1;
          active.push_back(new_vref(subch, $sformatf("vref sweep %0d", spawned)));
          spawned++;
        end
        begin
          int index = $urandom % active.size();
          vref_sweep sweep = active[index];
          if ((sweep.row > 0 || sweep.next_code > 0) && ($urandom % 40) == 0) begin
            sweep = new_vref(sweep.subch, $sformatf("restart of %s at row %0d code %0d",
                                                    sweep.label, sweep.row, sweep.next_code));
            active[index] = sweep;
            sweeps_abandoned++;
          end
          vref_advance(sweep, pick(1, NumCodes / 2));
          if (sweep.row == sweep.rows) begin
            vref_finish(sweep, 1'b0, none);
            if (($urandom % 3) == 0) vref_finish(sweep, 1'b0, none);
            busy[sweep.subch] = 1'b0;
            active.delete(index);
          end
        end
      end
    endtask

    task run_one_vref(vref_sweep sweep, logic check_hand, fold_expect_t hand);
      vref_advance(sweep, sweep.rows * NumCodes);
      vref_finish(sweep, check_hand, hand);
    endtask

    // Every region kind in both modes, the largest row count, and two cases
    // with values worked out by hand from the specification
    task run_fold_directed();
      fold_expect_t none = '{empty: 1'b0, side: 0, row: 0, center: 0};
      int unsigned scale = NumCodes / 64;
      for (int unsigned mode = 0; mode < 7; mode++) begin
        for (int shared = 0; shared < 2; shared++) begin
          vref_sweep sweep = new($urandom % NumSubch, pick(1, MaxHysteresis), random_rows(),
                                 random_per_row(), shared[0], "");
          sweep.label = $sformatf("directed region %0d, %s", mode, shared ? "shared" : "per nibble");
          fill_vref(sweep, mode);
          run_one_vref(sweep, 1'b0, none);
        end
      end
      for (int shared = 0; shared < 2; shared++) begin
        vref_sweep sweep = new($urandom % NumSubch, pick(1, MaxHysteresis), MaxVrefRows,
                               pick(1, 8), shared[0], "");
        sweep.label = $sformatf("%0d rows, %s", MaxVrefRows, shared ? "shared" : "per nibble");
        fill_vref(sweep, 0);
        run_one_vref(sweep, 1'b0, none);
      end

      // Five rows at K 4: the stack of rows 0 to 3 gives side 16 at row 1, code 47
      begin
        vref_sweep sweep = new($urandom % NumSubch, 1, 5, 4, 1'b0, "worked example");
        int starts[5] = '{40, 38, 36, 39, 50};
        int ends[5] = '{55, 57, 60, 58, 52};
        for (int r = 0; r < 5; r++) begin
          for (int b = 0; b < num_bits; b++)
            sweep.pattern[r][b] = eye_pattern(starts[r], ends[r] - starts[r] + 1);
        end
        run_one_vref(sweep, 1'b1, '{empty: 1'b0, side: 16, row: 1, center: 47});
      end

      // Two pieces of equal length: the one at the upper row's start wins,
      // so rows 0 and 1 train at row 0 with side 10 and center 4 (scaled)
      begin
        vref_sweep sweep = new($urandom % NumSubch, 1, 2, 6 * scale, 1'b0, "equal pieces");
        for (int b = 0; b < num_bits; b++) begin
          sweep.pattern[1][b] = eye_pattern(0, 40 * scale);
          sweep.pattern[0][b] = eye_pattern(30 * scale, 44 * scale);
        end
        run_one_vref(sweep, 1'b1, '{empty: 1'b0, side: 10 * scale, row: 0,
                                    center: (10 * scale - 1) / 2});
      end

      // A diamond symmetric about row 3.5 at K 4: six stacks reach side 16,
      // rows 2 to 5 and 1 to 6 tie on the largest sum 40, and rows 2 to 5 win
      // on the smaller top row, so the nibble trains at row 3. Shared, the
      // other nibbles pass 8 codes more on every row and follow nibble 0.
      for (int shared = 0; shared < 2; shared++) begin
        vref_sweep sweep = new($urandom % NumSubch, pick(1, MaxHysteresis), 8, 4, shared[0],
                               shared ? "shared diamond" : "diamond");
        int steps[8] = '{0, 1, 2, 3, 3, 2, 1, 0};
        for (int r = 0; r < 8; r++) begin
          for (int b = 0; b < num_bits; b++) begin
            int wider = (b < BitsPerNibble) ? 0 : 4;
            sweep.pattern[r][b] = eye_pattern(NumCodes / 2 - 4 * (1 + steps[r]) - wider,
                                              8 * (1 + steps[r]) + 2 * wider);
          end
        end
        run_one_vref(sweep, 1'b1, '{empty: 1'b0, side: 16, row: 3, center: NumCodes / 2 - 1});
      end

      // Eight equal rows of 16 codes at K 4: the stack of all rows has the
      // largest sum, so the nibble trains at row 3, the lower middle row
      for (int shared = 0; shared < 2; shared++) begin
        vref_sweep sweep = new($urandom % NumSubch, pick(1, MaxHysteresis), 8, 4, shared[0],
                               shared ? "shared equal rows" : "equal rows");
        for (int r = 0; r < 8; r++) begin
          for (int b = 0; b < num_bits; b++) begin
            int wider = (b < BitsPerNibble) ? 0 : (b / BitsPerNibble) % 3;
            sweep.pattern[r][b] = eye_pattern(NumCodes / 2 - 8 - wider, 16 + 2 * wider);
          end
        end
        run_one_vref(sweep, 1'b1, '{empty: 1'b0, side: 16, row: 3, center: NumCodes / 2 - 1});
      end

      // A tilted eye at K 4, row r passing codes 40 + 4r to 71 + 4r: nine
      // stacks tie at side 16 and sum 36, and rows 0 to 3 win on the smaller
      // top row. The code comes from rows 0 to 2 (48 to 71), so row 1 trains
      // at 59 against its middle 59.5. At a tilt of 5 codes a row the stacks
      // of four rows win alone, and rows 0 to 2 (50 to 71) give row 1 code 60
      // against 60.5. Shared, the other nibbles pass 4 codes more on each
      // side and follow nibble 0.
      for (int tilt = 4; tilt <= 5; tilt++) begin
        for (int shared = 0; shared < 2; shared++) begin
          vref_sweep sweep = new($urandom % NumSubch, pick(1, MaxHysteresis), 8, 4, shared[0], "");
          sweep.label = $sformatf("tilted eye %0d a row, %s", tilt,
                                  shared ? "shared" : "per nibble");
          for (int r = 0; r < 8; r++) begin
            for (int b = 0; b < num_bits; b++) begin
              int wider = (b < BitsPerNibble) ? 0 : 4;
              sweep.pattern[r][b] = eye_pattern(40 + tilt * r - wider, 32 + 2 * wider);
            end
          end
          run_one_vref(sweep, 1'b1, '{empty: 1'b0, side: 16, row: 1, center: 55 + tilt});
        end
      end

      // Six rows of N - 2 codes at K 255: every stack has the same side, and
      // the sum rises with every row up to 6 * 255, far past one circle, so
      // rows 0 to 5 win and train at row 2
      for (int shared = 0; shared < 2; shared++) begin
        vref_sweep sweep = new($urandom % NumSubch, 1, 6, 255, shared[0],
                               shared ? "shared tall stacks" : "tall stacks");
        for (int r = 0; r < 6; r++) begin
          for (int b = 0; b < num_bits; b++) sweep.pattern[r][b] = eye_pattern(1, NumCodes - 2);
        end
        run_one_vref(sweep, 1'b1, '{empty: 1'b0, side: NumCodes - 2, row: 2,
                                    center: NumCodes / 2 - 1});
      end

      // Every nibble passes, but never on one row together: all flagged empty
      begin
        vref_sweep sweep = new($urandom % NumSubch, 1, 4, 4, 1'b1, "no shared row");
        for (int r = 0; r < 4; r++) begin
          for (int b = 0; b < num_bits; b++)
            sweep.pattern[r][b] = ((b / BitsPerNibble) % 2 == r % 2) ? eye_pattern(8, 20) : '0;
        end
        run_one_vref(sweep, 1'b1, '{empty: 1'b1, side: 0, row: 0, center: 0});
      end
    endtask

  endclass

  initial begin
    eye_bench bench;
    bench = new;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // Assert reset with an edge, so that asynchronous resets act before the first clock
    #1 rst_n = 1'b0;
    bench.idle_inputs();
    bench.reset_dut(5, 1'b0);
    bench.wait_init();

    case (test_name)
      "random": bench.run_random(NumSubch * 24, 4, 1'b0, 1'b0, 1'b0);
      "overlap": begin
        if (NumSubch < 2) fail("the overlap test needs at least two subchannels");
        bench.run_random(NumSubch * 24, 4, 1'b0, 1'b0, 1'b1);
        if (overlapped_commands == 0) fail("no command was accepted while results streamed");
      end
      "restart": begin
        bench.run_random(NumSubch * 24, 4, 1'b0, 1'b1, 1'b0);
        if (sweeps_abandoned == 0) fail("no sweep was abandoned");
      end
      "directed": bench.run_directed();
      "transition": bench.run_transition();
      "reset": bench.run_reset();
      "fold": bench.run_fold(NumSubch * 3, 3);
      "fold_directed": bench.run_fold_directed();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(negedge clk);
    finish_test();
  end

endmodule
