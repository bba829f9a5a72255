// Unit testbench of coc_cmp against an independent model of the compare datapath

module coc_cmp_tb;
  import coc_pkg::*;

  parameter int unsigned NumSubch = 8;
  parameter int unsigned NumNibbles = 10;

  localparam int unsigned NumBits = BitsPerNibble * NumNibbles;
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits;
  localparam int unsigned DataWords = (DataWidth + 31) / 32;
  localparam int unsigned ErrorLimit = 4095;
  localparam int unsigned MaxMismatchPrints = 20;

  // Assumptions where the specification is open
  //
  // The unit answers within these latencies, counted from the last counted
  // burst (done_o), from the end of the data timeout (timeout_o) and from the
  // captured burst (mrr_valid_o). The first WR of a step may transfer two
  // cycles after start_i. We drive no owner burst in the start cycle, keep
  // step_i stable until the next start and name the MRR owner in step_i.subch.
  // The step's last burst command transfers once per step, in a cycle after
  // start_i (issued_i), and the data timeout counts from it or from the last
  // counted burst, whichever is later. A step that times out may raise done_o
  // only together with timeout_o, and its pass_o is not checked. An output in
  // the cycle of a clear was registered before it and still counts.
  localparam int unsigned DoneLatencyMax = 16;
  localparam int unsigned TimeoutLatencyMax = 8;
  localparam int unsigned MrrLatencyMax = 16;
  localparam int unsigned WriteLeadCycles = 2;

  typedef logic [DataWidth-1:0] burst_t;
  typedef logic [NumBits-1:0] bits_t;

  typedef enum int {
    EV_DONE,
    EV_TIMEOUT,
    EV_MRR
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    longint unsigned cycle;
    bits_t pass;
    logic [NumNibbles-1:0][MrDataWidth-1:0] mrr;
  } event_t;

  // Where a clear cuts a step or MRR
  typedef enum int {
    CUT_NONE,
    CUT_AT_START,
    CUT_BEFORE_DATA,
    CUT_BETWEEN,
    CUT_AFTER_ISSUE,
    CUT_PIPELINE
  } cut_e;
  localparam int unsigned CutKinds = 6;

  // One cycle of a step or MRR, counted from its start
  typedef struct {
    logic valid;
    burst_t data;
    logic [NumNibbles-1:0] sample;
    logic issued;
    logic advance;
    burst_t wdata;
  } slot_t;

  // Clock, reset and DUT

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  page_cfg_t [NumSubch-1:0] page_cfg;
  logic [NumSubch-1:0] rd_valid;
  logic [NumSubch-1:0][DataWidth-1:0] rd_data;
  logic [NumSubch-1:0] wl_valid;
  logic [NumSubch-1:0][NumNibbles-1:0] wl_fb;
  logic [NumSubch-1:0] gate_valid;
  logic [NumSubch-1:0][NumNibbles-1:0] gate_dqs;
  logic start;
  cmp_step_t step;
  logic done;
  bits_t pass;
  logic timeout;
  logic issued;
  logic clear = 1'b0;
  logic wr_advance;
  burst_t wdata;
  logic mrr_start;
  logic mrr_valid;
  logic [NumNibbles-1:0][MrDataWidth-1:0] mrr_data;

  coc_cmp #(
      .NumSubch  (NumSubch),
      .NumNibbles(NumNibbles)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .data_timeout_i(page_cfg[step.subch].data_timeout),
      .rd_valid_i(rd_valid),
      .rd_data_i(rd_data),
      .wl_valid_i(wl_valid),
      .wl_fb_i(wl_fb),
      .gate_valid_i(gate_valid),
      .gate_dqs_i(gate_dqs),
      .start_i(start),
      .step_i(step),
      .done_o(done),
      .pass_o(pass),
      .timeout_o(timeout),
      .issued_i(issued),
      .clear_i(clear),
      .wr_advance_i(wr_advance),
      .wdata_o(wdata),
      .mrr_start_i(mrr_start),
      .mrr_valid_o(mrr_valid),
      .mrr_data_o(mrr_data)
  );

  // Loop bounds kept in variables so that Verilator does not unroll the bit loops
  int unsigned num_bits = NumBits;
  int unsigned num_beats = BeatsPerBurst;
  int unsigned num_nibbles = NumNibbles;
  int unsigned num_mr_bits = MrDataWidth;

  // Test state

  string test_name = "random";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  longint unsigned cycle_budget = 2_000_000;
  int unsigned mismatches = 0;
  int unsigned steps_checked = 0;
  int unsigned timeouts_checked = 0;
  int unsigned mrrs_checked = 0;
  int unsigned writes_checked = 0;
  int unsigned worst_done_latency = 0;
  string first_failure = "";
  event_t events[$];

  function automatic void fail(string reason);
    if (first_failure == "") first_failure = reason;
    if (mismatches < MaxMismatchPrints) $display("MISMATCH cycle %0d: %s", cycle, reason);
    mismatches++;
  endfunction

  task automatic finish_test();
    if (first_failure == "" && steps_checked + timeouts_checked + mrrs_checked == 0)
      first_failure = "nothing was checked";
    $display(
        "checked %0d steps, %0d timeouts, %0d MRRs, %0d write bursts, done latency up to %0d, %0d cycles",
        steps_checked, timeouts_checked, mrrs_checked, writes_checked, worst_done_latency, cycle);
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

  // Output monitor

  always @(posedge clk) begin
    if (rst_n) begin
      if (done || timeout || mrr_valid) begin
        event_t item;
        item.cycle = cycle;
        item.pass  = pass;
        item.mrr   = mrr_data;
        if (done) begin
          item.kind = EV_DONE;
          events.push_back(item);
        end
        if (timeout) begin
          item.kind = EV_TIMEOUT;
          events.push_back(item);
        end
        if (mrr_valid) begin
          item.kind = EV_MRR;
          events.push_back(item);
        end
      end
    end else if (done || timeout || mrr_valid) begin
      fail("output high in reset");
    end
  end

  // Pattern model
  //
  // PRBS-15, x^15 + x^14 + 1: n = s[14] ^ s[13], output n, s = {s[13:0], n}.
  // The beat pattern of a burst is 16 successive outputs, p[0] first.

  class pattern_gen;
    pattern_e kind;
    logic [PatternWidth-1:0] pattern;
    logic [14:0] state;

    function new(pattern_e kind, logic [PatternWidth-1:0] pattern);
      this.kind = kind;
      this.pattern = pattern;
      this.state = (pattern[14:0] == '0) ? 15'd1 : pattern[14:0];
    endfunction

    function logic [BeatsPerBurst-1:0] next_beats();
      logic [BeatsPerBurst-1:0] beats;
      if (kind == PAT_FIXED) return pattern;
      for (int b = 0; b < num_beats; b++) begin
        logic n = state[14] ^ state[13];
        beats[b] = n;
        state = {state[13:0], n};
      end
      return beats;
    endfunction
  endclass

  // Read errors of one step, spread at random over its beats
  class bit_flips;
    int unsigned slots_left[NumBits];
    int unsigned errors_left[NumBits];
    int unsigned rate[NumBits];

    function new(int unsigned threshold, int unsigned bursts);
      for (int d = 0; d < num_bits; d++) begin
        slots_left[d] = bursts * BeatsPerBurst;
        rate[d] = 0;
        case ($urandom % 5)
          0: errors_left[d] = 0;
          1: errors_left[d] = threshold;
          2: errors_left[d] = threshold + 1;
          3: errors_left[d] = $urandom % (2 * threshold + 3);
          default: begin
            errors_left[d] = 0;
            rate[d] = $urandom % 7;
          end
        endcase
        if (errors_left[d] > slots_left[d]) errors_left[d] = slots_left[d];
      end
    endfunction

    function burst_t apply(burst_t data);
      for (int d = 0; d < num_bits; d++) begin
        for (int b = 0; b < num_beats; b++) begin
          logic flip;
          if (rate[d] != 0) flip = ($urandom % 64) < rate[d];
          else flip = ($urandom % slots_left[d]) < errors_left[d];
          if (flip) begin
            data[b*NumBits+d] = ~data[b*NumBits+d];
            if (errors_left[d] > 0) errors_left[d]--;
          end
          slots_left[d]--;
        end
      end
      return data;
    endfunction
  endclass

  typedef struct {
    int unsigned subch;
    pattern_e kind;
    logic [PatternWidth-1:0] pattern;
    int unsigned bursts;
    int unsigned threshold;
    logic write_first;
    int unsigned max_gap;
    int stop_after;
    int unsigned exact_gap;
    logic use_exact_gap;
    int unsigned issue_stall;
  } step_plan_t;

  // Driven inputs of the coming cycle
  int unsigned owner = 0;
  cmp_src_e owner_source = CMP_SRC_READ;
  logic owner_valid_next = 1'b0;
  burst_t owner_data_next;
  logic [NumNibbles-1:0] owner_sample_next = '0;
  logic check_wdata_next = 1'b0;
  burst_t wdata_expected_next;
  burst_t wdata_seen;

  class cmp_bench;

    // Random helpers

    function int unsigned pick(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + ($urandom % (high - low + 1));
    endfunction

    function burst_t random_burst();
      logic [DataWords*32-1:0] value;
      for (int i = 0; i < DataWords; i++) value[i*32+:32] = $urandom;
      return value[DataWidth-1:0];
    endfunction

    // Beat b of DQ d sits at bit b*NumBits + d and carries p[b] ^ d[0]
    function burst_t expand(logic [BeatsPerBurst-1:0] beats);
      burst_t data;
      for (int b = 0; b < num_beats; b++)
      for (int d = 0; d < num_bits; d++) data[b*NumBits+d] = beats[b] ^ d[0];
      return data;
    endfunction

    // Error count of one burst against its expected data, accumulated with saturation
    function void accumulate(ref int unsigned errors[NumBits], burst_t seen, burst_t expected);
      burst_t diff = seen ^ expected;
      for (int d = 0; d < num_bits; d++) begin
        int unsigned count = 0;
        for (int b = 0; b < num_beats; b++) count += diff[b*NumBits+d];
        errors[d] = (errors[d] + count > ErrorLimit) ? ErrorLimit : errors[d] + count;
      end
    endfunction

    function logic [NumNibbles-1:0][MrDataWidth-1:0] mrr_model(burst_t data);
      logic [NumNibbles-1:0][MrDataWidth-1:0] value;
      for (int n = 0; n < num_nibbles; n++)
      for (int i = 0; i < num_mr_bits; i++) value[n][i] = data[i*NumBits+n*BitsPerNibble];
      return value;
    endfunction

    // Cycle driver. Inputs are driven after the falling edge and sampled by
    // the DUT at the next rising edge, whose cycle number is the current
    // value of cycle.
    task clock_cycle();
      for (int s = 0; s < NumSubch; s++) begin
        if (s == int'(owner) && owner_source != CMP_SRC_READ) begin
          drive_sample_owner(s);
          continue;
        end
        if (s == int'(owner)) begin
          rd_valid[s] = owner_valid_next;
          rd_data[s]  = owner_valid_next ? owner_data_next : ~rd_data[s];
        end else begin
          rd_valid[s] = $urandom % 2;
          if (rd_valid[s]) rd_data[s] = random_burst();
        end
        wl_valid[s] = $urandom % 2;
        wl_fb[s] = NumNibbles'($urandom);
        gate_valid[s] = $urandom % 2;
        gate_dqs[s] = NumNibbles'($urandom);
      end
      @(posedge clk);
      wdata_seen = wdata;
      if (check_wdata_next) begin
        writes_checked++;
        if (wdata !== wdata_expected_next)
          fail($sformatf(
               "wdata_o wrong at a write advance, %0d of %0d bits differ",
               $countones(
                   wdata ^ wdata_expected_next
               ),
               DataWidth
               ));
      end
      @(negedge clk);
      start = 1'b0;
      issued = 1'b0;
      mrr_start = 1'b0;
      wr_advance = 1'b0;
      check_wdata_next = 1'b0;
      owner_valid_next = 1'b0;
    endtask

    // The owner of a training-sample step sends its samples on the source's
    // valid, and read data and the other source's samples as noise
    task drive_sample_owner(int s);
      rd_valid[s] = $urandom % 2;
      if (rd_valid[s]) rd_data[s] = random_burst();
      if (owner_source == CMP_SRC_WLFB) begin
        wl_valid[s] = owner_valid_next;
        wl_fb[s] = owner_sample_next;
        gate_valid[s] = $urandom % 2;
        gate_dqs[s] = NumNibbles'($urandom);
      end else begin
        wl_valid[s] = $urandom % 2;
        wl_fb[s] = NumNibbles'($urandom);
        gate_valid[s] = owner_valid_next;
        gate_dqs[s] = owner_sample_next;
      end
    endtask

    task idle(int unsigned cycles, logic owner_noise);
      repeat (cycles) begin
        if (owner_noise && ($urandom % 3) == 0) begin
          owner_valid_next = 1'b1;
          owner_data_next  = random_burst();
        end
        clock_cycle();
      end
    endtask

    // Events between steps are unexpected
    task expect_no_events(string where);
      while (events.size() > 0) begin
        event_t item = events.pop_front();
        fail($sformatf("unexpected %s at cycle %0d %s", item.kind.name(), item.cycle, where));
      end
    endtask

    // One code step

    function cmp_step_t step_of(step_plan_t plan);
      cmp_step_t value;
      value.subch = subch_id_t'(plan.subch);
      value.source = CMP_SRC_READ;
      value.pattern_kind = plan.kind;
      value.pattern = plan.pattern;
      value.bursts = 8'(plan.bursts);
      value.threshold = 8'(plan.threshold);
      return value;
    endfunction

    // Error mode per bit: none, exactly the threshold, one over, random rate
    task run_step(step_plan_t plan, string label);
      pattern_gen read_gen = new(plan.kind, plan.pattern);
      pattern_gen write_gen = new(plan.kind, plan.pattern);
      int unsigned errors[NumBits];
      bit_flips flips;
      burst_t written[$];
      bits_t pass_expected;
      longint unsigned start_cycle;
      longint unsigned restart_cycle;
      longint unsigned window_end;
      int unsigned data_timeout = page_cfg[plan.subch].data_timeout;
      int unsigned sent = 0;
      logic expect_timeout = (plan.stop_after >= 0);
      int unsigned issue_at;

      if (plan.stop_after >= int'(plan.bursts)) plan.stop_after = plan.bursts - 1;
      // The last read goes out before its own data, and before the data stops
      issue_at = pick(0, expect_timeout ? plan.stop_after : plan.bursts - 1);

      expect_no_events($sformatf("before %s", label));
      foreach (errors[d]) errors[d] = 0;
      flips = new(plan.threshold, plan.bursts);

      // Start, with no owner burst in the start cycle
      owner = plan.subch;
      start = 1'b1;
      step = step_of(plan);
      start_cycle = cycle;
      restart_cycle = cycle;
      clock_cycle();

      // Write bursts
      if (plan.write_first) begin
        idle(WriteLeadCycles - 1, 1'b0);
        for (int k = 0; k < int'(plan.bursts); k++) begin
          wr_advance = 1'b1;
          check_wdata_next = 1'b1;
          wdata_expected_next = expand(write_gen.next_beats());
          clock_cycle();
          written.push_back(wdata_seen);
          idle($urandom % 3, 1'b0);
        end
      end

      // Read bursts with random gaps and errors
      for (int k = 0; k < int'(plan.bursts); k++) begin
        burst_t expected = expand(read_gen.next_beats());
        burst_t data = plan.write_first ? written[k] : expected;
        int unsigned gap;

        // A command stall before the last read is not missing data
        if (k == int'(issue_at)) begin
          idle(plan.issue_stall, 1'b0);
          issued = 1'b1;
          restart_cycle = cycle;
          clock_cycle();
        end
        if (expect_timeout && k == plan.stop_after) break;
        gap = plan.use_exact_gap ? plan.exact_gap : pick(1, plan.max_gap);
        if (k == 0 && plan.write_first && !plan.use_exact_gap) gap = pick(1, 4);
        while (cycle < restart_cycle + gap) idle(1, 1'b0);
        data = flips.apply(data);
        accumulate(errors, data, expected);
        owner_valid_next = 1'b1;
        owner_data_next = data;
        restart_cycle = cycle;
        sent++;
        clock_cycle();
      end

      for (int d = 0; d < num_bits; d++) pass_expected[d] = errors[d] <= plan.threshold;

      // Extra owner bursts after the counted ones must be ignored
      if (expect_timeout) begin
        window_end = restart_cycle + data_timeout + TimeoutLatencyMax;
        while (cycle <= window_end) idle(1, 1'b0);
      end else begin
        window_end = restart_cycle + DoneLatencyMax;
        while (cycle <= window_end) begin
          if (($urandom % 2) == 0) begin
            owner_valid_next = 1'b1;
            owner_data_next  = ~expand(read_gen.next_beats());
          end
          clock_cycle();
        end
      end
      idle(1, 1'b0);

      check_step(plan, label, pass_expected, start_cycle, restart_cycle, data_timeout, sent,
                 expect_timeout);
    endtask

    task check_step(step_plan_t plan, string label, bits_t pass_expected,
                    longint unsigned start_cycle, longint unsigned restart_cycle,
                    int unsigned data_timeout, int unsigned sent, logic expect_timeout);
      int unsigned done_events = 0;
      int unsigned timeout_events = 0;
      longint unsigned timeout_cycle = 0;
      string where = $sformatf(
          "%s subch %0d %s pattern %h bursts %0d threshold %0d timeout %0d start %0d",
          label,
          plan.subch,
          plan.kind.name(),
          plan.pattern,
          plan.bursts,
          plan.threshold,
          data_timeout,
          start_cycle
      );

      foreach (events[i])
        if (events[i].kind == EV_TIMEOUT) begin
          timeout_events++;
          timeout_cycle = events[i].cycle;
        end

      while (events.size() > 0) begin
        event_t item = events.pop_front();
        case (item.kind)
          EV_DONE: begin
            done_events++;
            if (expect_timeout) begin
              if (timeout_events == 0 || item.cycle != timeout_cycle)
                fail($sformatf(
                     "done_o at cycle %0d in a step that should time out: %s", item.cycle, where));
            end else if (item.cycle < restart_cycle || item.cycle > restart_cycle + DoneLatencyMax) begin
              fail($sformatf(
                   "done_o at cycle %0d, last counted burst at %0d: %s",
                   item.cycle,
                   restart_cycle,
                   where
                   ));
            end else begin
              if (item.cycle - restart_cycle > worst_done_latency)
                worst_done_latency = item.cycle - restart_cycle;
              if (item.pass !== pass_expected) begin
                fail($sformatf("pass_o %h, expected %h: %s", item.pass, pass_expected, where));
              end
            end
          end
          EV_TIMEOUT: begin
            if (!expect_timeout) begin
              fail($sformatf("timeout_o at cycle %0d: %s", item.cycle, where));
            end else if (item.cycle < restart_cycle + data_timeout ||
                         item.cycle > restart_cycle + data_timeout + TimeoutLatencyMax) begin
              fail($sformatf(
                   "timeout_o at cycle %0d, last restart at %0d: %s",
                   item.cycle,
                   restart_cycle,
                   where
                   ));
            end
          end
          default:
          fail($sformatf(
               "%s at cycle %0d during a compare step: %s", item.kind.name(), item.cycle, where));
        endcase
      end

      if (expect_timeout) begin
        if (timeout_events != 1)
          fail($sformatf(
               "%0d timeout_o pulses after %0d of %0d bursts: %s",
               timeout_events,
               sent,
               plan.bursts,
               where
               ));
        timeouts_checked++;
      end else begin
        if (done_events != 1) fail($sformatf("%0d done_o pulses: %s", done_events, where));
        steps_checked++;
      end
    endtask

    // MRR capture

    task run_mrr(int unsigned subch, int unsigned gap);
      burst_t data = random_burst();
      longint unsigned burst_cycle;

      expect_no_events("before MRR");
      owner = subch;
      step.subch = subch_id_t'(subch);
      step.source = CMP_SRC_READ;
      mrr_start = 1'b1;
      clock_cycle();
      idle(gap, 1'b0);
      owner_valid_next = 1'b1;
      owner_data_next = data;
      burst_cycle = cycle;
      clock_cycle();
      while (cycle <= burst_cycle + MrrLatencyMax) idle(1, 1'b1);
      idle(1, 1'b0);
      check_mrr(subch, burst_cycle, data);
    endtask

    task check_mrr(int unsigned subch, longint unsigned burst_cycle, burst_t data);
      int unsigned seen = 0;
      while (events.size() > 0) begin
        event_t item = events.pop_front();
        if (item.kind != EV_MRR) begin
          fail($sformatf("%s at cycle %0d during an MRR", item.kind.name(), item.cycle));
        end else begin
          seen++;
          if (item.cycle < burst_cycle || item.cycle > burst_cycle + MrrLatencyMax)
            fail($sformatf("mrr_valid_o at cycle %0d, burst at %0d", item.cycle, burst_cycle));
          else if (item.mrr !== mrr_model(data))
            fail($sformatf(
                 "MRR subch %0d: mrr_data_o %h, expected %h", subch, item.mrr, mrr_model(data)));
        end
      end
      if (seen != 1)
        fail($sformatf("%0d mrr_valid_o pulses for one MRR on subch %0d", seen, subch));
      mrrs_checked++;
    endtask

    // Step plans

    function step_plan_t random_plan();
      step_plan_t plan;
      plan.subch = $urandom % NumSubch;
      plan.kind = pattern_e'($urandom % 2);
      plan.pattern = PatternWidth'($urandom);
      if (($urandom % 16) == 0) plan.pattern[14:0] = '0;
      case ($urandom % 8)
        0: plan.bursts = 1;
        1: plan.bursts = pick(64, 255);
        default: plan.bursts = pick(1, 24);
      endcase
      case ($urandom % 4)
        0: plan.threshold = 0;
        1: plan.threshold = pick(0, 255);
        default:
        plan.threshold =
            pick(0, plan.bursts * BeatsPerBurst < 255 ? plan.bursts * BeatsPerBurst : 255);
      endcase
      plan.write_first = ($urandom % 4) == 0;
      plan.max_gap = (($urandom % 4) == 0) ? page_cfg[plan.subch].data_timeout : pick(1, 6);
      plan.stop_after = -1;
      plan.exact_gap = 0;
      plan.use_exact_gap = 1'b0;
      case ($urandom % 8)
        0: plan.issue_stall = page_cfg[plan.subch].data_timeout + pick(1, 40);
        1: plan.issue_stall = pick(4, 20);
        default: plan.issue_stall = pick(0, 3);
      endcase
      return plan;
    endfunction

    task randomize_pages();
      for (int s = 0; s < NumSubch; s++) begin
        page_cfg[s] = page_cfg_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
        page_cfg[s].data_timeout = CycleCountWidth'(pick(8, 64));
      end
    endtask

    // Tests

    task reset_dut(int unsigned cycles);
      rst_n = 1'b0;
      repeat (cycles) clock_cycle();
      rst_n = 1'b1;
    endtask

    task run_random(int unsigned count);
      for (int i = 0; i < int'(count); i++) begin
        step_plan_t plan = random_plan();
        if (($urandom % 10) == 0) plan.stop_after = pick(0, plan.bursts - 1);
        run_step(plan, $sformatf("step %0d", i));
        if (($urandom % 6) == 0) run_mrr($urandom % NumSubch, pick(0, 20));
        idle(($urandom % 8 == 0) ? pick(60, 80) : pick(0, 6), 1'b1);
      end
    endtask

    task run_timeout();
      for (int i = 0; i < 20; i++) begin
        step_plan_t  plan = random_plan();
        int unsigned limit;

        // Last rounds use timeouts past 8 and 12 bits and the 16-bit limit
        case (i)
          16: page_cfg[plan.subch].data_timeout = CycleCountWidth'(pick(250, 300));
          17: page_cfg[plan.subch].data_timeout = CycleCountWidth'(pick(4090, 4200));
          18, 19: page_cfg[plan.subch].data_timeout = CycleCountWidth'(pick(65500, 65535));
          default: ;
        endcase
        limit = page_cfg[plan.subch].data_timeout;
        plan.bursts = (i >= 16) ? pick(1, 2) : pick(1, 6);

        // Gap of exactly the data timeout still counts, and a command stall
        // past the timeout before the last read is no timeout
        plan.use_exact_gap = 1'b1;
        plan.exact_gap = limit;
        plan.issue_stall = (i < 16) ? limit + pick(1, 20) : pick(0, 3);
        run_step(plan, $sformatf("gap of exactly the timeout %0d", i));
        idle(pick(0, 4), 1'b1);

        // No burst at all, and a stop after some bursts
        plan.use_exact_gap = 1'b0;
        plan.max_gap = limit;
        plan.stop_after = 0;
        run_step(plan, $sformatf("no burst %0d", i));
        idle(pick(0, 4), 1'b1);
        plan.stop_after = pick(1, plan.bursts - 1);
        if (plan.bursts > 1)
          run_step(plan, $sformatf("stop after %0d bursts %0d", plan.stop_after, i));
        idle(pick(0, 4), 1'b1);
      end
      randomize_pages();
    endtask

    task run_mrr_test();
      for (int i = 0; i < 40; i++) begin
        run_mrr($urandom % NumSubch, pick(0, 30));
        idle(pick(0, 5), 1'b1);
        if (($urandom % 4) == 0) run_step(random_plan(), $sformatf("step between MRRs %0d", i));
      end
    endtask

    // Reset in the middle of a step, then a start in the first cycle after it
    task run_reset();
      step_plan_t plan = random_plan();
      plan.bursts = 20;
      owner = plan.subch;
      step = step_of(plan);
      start = 1'b1;
      clock_cycle();
      for (int k = 0; k < 5; k++) begin
        owner_valid_next = 1'b1;
        owner_data_next  = random_burst();
        clock_cycle();
      end
      reset_dut(pick(1, 6));
      events.delete();
      plan.max_gap = 3;
      run_step(plan, "first step after reset");
      run_random(20);
    endtask

    // Steps and MRRs cut by the clear

    slot_t slots[$];
    int first_burst;
    int last_burst;
    int issue_slot;
    int anchor_slot;
    int unsigned counted;
    bits_t op_pass;
    int unsigned cuts_made[CutKinds];
    int unsigned cuts_silent[CutKinds];
    int unsigned mrr_cuts_made[CutKinds];
    int unsigned mrr_cuts_silent[CutKinds];
    longint unsigned latency_seen[string];

    function slot_t quiet_slot();
      slot_t slot;
      slot.valid = 1'b0;
      slot.data = '0;
      slot.sample = '0;
      slot.issued = 1'b0;
      slot.advance = 1'b0;
      slot.wdata = '0;
      return slot;
    endfunction

    function void add_quiet(int unsigned count);
      repeat (count) slots.push_back(quiet_slot());
    endfunction

    // The unit's latencies are open, but each must stay the same whatever
    // came before, so every step and MRR is held to the first one of its kind
    function void same_latency(string what, longint unsigned value, string where);
      if (!latency_seen.exists(what)) latency_seen[what] = value;
      else if (latency_seen[what] != value)
        fail($sformatf("%s latency %0d, %0d before: %s", what, value, latency_seen[what], where));
    endfunction

    // Lays out a step from its start (slot 0) with the same error modes,
    // gaps and issue stalls as run_step. Training samples pass on a strict
    // majority of ones, so each nibble gets none, all, half, one over half
    // or a random number of them.
    function void lay_out_step(step_plan_t plan, cmp_src_e source);
      pattern_gen read_gen = new(plan.kind, plan.pattern);
      pattern_gen write_gen = new(plan.kind, plan.pattern);
      int unsigned errors[NumBits];
      bit_flips flips;
      int unsigned ones[NumNibbles];
      int unsigned ones_left[NumNibbles];
      int unsigned samples_left[NumNibbles];
      logic half_rate[NumNibbles];
      logic expect_timeout = (plan.stop_after >= 0);
      int unsigned issue_at;
      int restart = 0;

      slots.delete();
      add_quiet(1);
      first_burst = -1;
      last_burst = -1;
      issue_slot = -1;
      counted = 0;

      foreach (errors[d]) errors[d] = 0;
      flips = new(plan.threshold, plan.bursts);
      for (int n = 0; n < num_nibbles; n++) begin
        ones[n] = 0;
        samples_left[n] = plan.bursts;
        half_rate[n] = 1'b0;
        case ($urandom % 5)
          0: ones_left[n] = 0;
          1: ones_left[n] = plan.bursts;
          2: ones_left[n] = plan.bursts / 2;
          3: ones_left[n] = plan.bursts / 2 + 1;
          default: begin
            ones_left[n] = 0;
            half_rate[n] = 1'b1;
          end
        endcase
        if (ones_left[n] > samples_left[n]) ones_left[n] = samples_left[n];
      end

      // Write bursts
      if (plan.write_first && plan.bursts > 0) begin
        add_quiet(WriteLeadCycles - 1);
        for (int k = 0; k < int'(plan.bursts); k++) begin
          slot_t slot = quiet_slot();
          slot.advance = 1'b1;
          slot.wdata   = expand(write_gen.next_beats());
          slots.push_back(slot);
          add_quiet($urandom % 3);
        end
      end

      // Read bursts or samples, the last command issued before its own data
      issue_at = (plan.bursts == 0) ? 0 :
          pick(0, expect_timeout ? plan.stop_after : plan.bursts - 1);
      for (int k = 0; k < int'(plan.bursts); k++) begin
        burst_t expected = expand(read_gen.next_beats());
        burst_t data = expected;
        slot_t slot = quiet_slot();
        int unsigned gap;

        if (k == int'(issue_at)) begin
          add_quiet(plan.issue_stall);
          slot.issued = 1'b1;
          restart = slots.size();
          issue_slot = restart;
          slots.push_back(slot);
          slot.issued = 1'b0;
        end
        if (expect_timeout && k == plan.stop_after) break;
        gap = plan.use_exact_gap ? plan.exact_gap : pick(1, plan.max_gap);
        if (k == 0 && plan.write_first && !plan.use_exact_gap) gap = pick(1, 4);
        while (slots.size() < restart + gap) add_quiet(1);

        if (source == CMP_SRC_READ) begin
          data = flips.apply(data);
          accumulate(errors, data, expected);
        end else begin
          data = random_burst();
          for (int n = 0; n < num_nibbles; n++) begin
            logic one;
            if (half_rate[n]) one = $urandom % 2;
            else one = ($urandom % samples_left[n]) < ones_left[n];
            if (one) begin
              ones[n]++;
              if (ones_left[n] > 0) ones_left[n]--;
            end
            samples_left[n]--;
            slot.sample[n] = one;
          end
        end
        slot.valid = 1'b1;
        slot.data = data;
        restart = slots.size();
        if (first_burst < 0) first_burst = restart;
        last_burst = restart;
        counted++;
        slots.push_back(slot);
      end

      for (int d = 0; d < num_bits; d++) begin
        if (source == CMP_SRC_READ) op_pass[d] = errors[d] <= plan.threshold;
        else op_pass[d] = 2 * ones[d/BitsPerNibble] > plan.bursts;
      end
      anchor_slot = restart;
    endfunction

    // Where the clear falls, by the slots of the laid-out step
    function int cut_slot(inout cut_e cut, logic expect_timeout, int unsigned data_timeout);
      int expiry = anchor_slot + int'(data_timeout);
      if (slots.size() == 1) begin
        if (cut != CUT_AT_START) cut = CUT_PIPELINE;
      end else if (cut == CUT_BETWEEN && counted < (expect_timeout ? 1 : 2)) begin
        cut = CUT_BEFORE_DATA;
      end
      case (cut)
        CUT_AT_START: return 0;
        CUT_BEFORE_DATA: return pick(1, (first_burst >= 0) ? first_burst : expiry);
        CUT_BETWEEN: return pick(first_burst + 1, expect_timeout ? expiry : last_burst);
        CUT_AFTER_ISSUE: return pick(issue_slot + 1, expect_timeout ? expiry : last_burst);
        default:
        if (slots.size() == 1) return 1;
        else return expect_timeout ? expiry : pick(last_burst, last_burst + 3);
      endcase
    endfunction

    // Drives the laid-out step or MRR. From the cut on the command port is
    // quiet and the clear is high for gap cycles, while the owner's data
    // keeps coming. Past the last slot, and from noise_from on, the owner
    // sends noise.
    task drive_op(logic is_mrr, int cut_at, int unsigned gap, int unsigned length, int noise_from);
      for (int k = 0; k < int'(length); k++) begin
        slot_t slot = quiet_slot();
        logic  quiet = (cut_at >= 0) && (k >= cut_at);
        if (k < slots.size()) begin
          slot = slots[k];
        end else if (k >= noise_from && ($urandom % 2) == 0) begin
          slot.valid  = 1'b1;
          slot.data   = random_burst();
          slot.sample = NumNibbles'($urandom);
        end
        if (k == 0) begin
          if (is_mrr) mrr_start = 1'b1;
          else start = 1'b1;
        end
        if (cut_at >= 0) clear = (k >= cut_at) && (k < cut_at + int'(gap));
        if (!quiet) begin
          issued = slot.issued;
          wr_advance = slot.advance;
          check_wdata_next = slot.advance;
          wdata_expected_next = slot.wdata;
        end
        owner_valid_next  = slot.valid;
        owner_data_next   = slot.data;
        owner_sample_next = slot.sample;
        clock_cycle();
      end
      if (cut_at >= 0) clear = 1'b0;
    endtask

    // Clear high for a cycle, a few cycles or past the data timeout. A
    // single cycle is shorter than the sequencer holds it, and the unit must
    // still end everything in it.
    function int unsigned clear_gap(int unsigned data_timeout);
      case ($urandom % 4)
        0: return 1;
        1, 2: return pick(2, 8);
        default: return data_timeout + pick(1, 40);
      endcase
    endfunction

    // Cycles of the next slice before its first step, with the clear low
    function int unsigned next_slice_lead(int unsigned data_timeout);
      case ($urandom % 4)
        0: return 0;
        1, 2: return pick(1, 10);
        default: return data_timeout + pick(10, 40);
      endcase
    endfunction

    // Outputs of a cut step or MRR: none after the cycle of its clear, and
    // any before it must be the whole result of the uncut one
    function void split_at_clear(longint unsigned clear_cycle, string where, output logic early);
      event_t kept[$];
      foreach (events[i]) begin
        if (events[i].cycle > clear_cycle)
          fail($sformatf(
               "%s at cycle %0d after the clear at %0d: %s",
               events[i].kind.name(),
               events[i].cycle,
               clear_cycle,
               where
               ));
        else kept.push_back(events[i]);
      end
      events = kept;
      early  = (kept.size() > 0);
    endfunction

    function void step_latency(step_plan_t plan, longint unsigned anchor, int unsigned data_timeout,
                               string where);
      foreach (events[i]) begin
        if (events[i].kind == EV_TIMEOUT)
          same_latency("timeout", events[i].cycle - anchor - data_timeout, where);
        else if (events[i].kind == EV_DONE && plan.stop_after < 0)
          same_latency(plan.bursts == 0 ? "done without bursts" : "done", events[i].cycle - anchor,
                       where);
      end
    endfunction

    task run_clear_step(int unsigned subch, cut_e cut, string label);
      step_plan_t plan = random_plan();
      cmp_src_e source;
      int unsigned data_timeout = page_cfg[subch].data_timeout;
      longint unsigned start_cycle;
      logic expect_timeout;
      int cut_at = -1;
      int unsigned gap = 0;
      int unsigned length;
      int noise_from;
      string where;

      plan.subch = subch;
      if (plan.max_gap > data_timeout) plan.max_gap = data_timeout;
      case ($urandom % 4)
        0: source = CMP_SRC_WLFB;
        1: source = CMP_SRC_GATE;
        default: source = CMP_SRC_READ;
      endcase
      if (($urandom % 10) == 0) plan.bursts = 0;
      else if (($urandom % 6) == 0) plan.stop_after = pick(0, plan.bursts - 1);
      expect_timeout = (plan.stop_after >= 0);
      lay_out_step(plan, source);

      // Cut point, the clear, and the next slice's lead with the data still coming
      if (cut != CUT_NONE) begin
        cut_at = cut_slot(cut, expect_timeout, data_timeout);
        gap = clear_gap(data_timeout);
        length = cut_at + gap + next_slice_lead(data_timeout);
        if (length < slots.size()) length = slots.size();
      end else if (expect_timeout) begin
        length = anchor_slot + data_timeout + TimeoutLatencyMax + 2;
      end else begin
        length = anchor_slot + DoneLatencyMax + 2;
      end

      expect_no_events($sformatf("before %s", label));
      owner = subch;
      owner_source = source;
      step = step_of(plan);
      step.source = source;
      start_cycle = cycle;
      where = $sformatf(
          "%s, %s step cut %s at slot %0d, clear for %0d cycles",
          label,
          source.name(),
          cut.name(),
          cut_at,
          gap
      );
      // A step that should time out gets no data until its clear
      if (!expect_timeout) noise_from = 0;
      else noise_from = (cut != CUT_NONE) ? cut_at : int'(length);
      drive_op(1'b0, cut_at, gap, length, noise_from);
      idle(1, 1'b0);

      if (cut != CUT_NONE) begin
        logic early;
        split_at_clear(start_cycle + cut_at, where, early);
        cuts_made[cut]++;
        if (!early) begin
          cuts_silent[cut]++;
          return;
        end
      end
      step_latency(plan, start_cycle + anchor_slot, data_timeout, where);
      check_step(plan, where, op_pass, start_cycle, start_cycle + anchor_slot, data_timeout,
                 counted, expect_timeout);
    endtask

    task run_clear_mrr(int unsigned subch, cut_e cut, string label);
      burst_t data = random_burst();
      int unsigned data_timeout = page_cfg[subch].data_timeout;
      int unsigned wait_cycles = pick(0, 30);
      int burst_slot = wait_cycles + 1;
      slot_t slot = quiet_slot();
      longint unsigned start_cycle;
      int cut_at = -1;
      int unsigned gap = 0;
      int unsigned length = burst_slot + MrrLatencyMax + 2;
      string where;

      slots.delete();
      add_quiet(burst_slot);
      slot.valid = 1'b1;
      slot.data  = data;
      slots.push_back(slot);
      case (cut)
        CUT_NONE: ;
        CUT_AT_START: cut_at = 0;
        CUT_PIPELINE: cut_at = pick(burst_slot, burst_slot + 1);
        default: begin
          cut = CUT_BEFORE_DATA;
          cut_at = pick(1, burst_slot);
        end
      endcase
      if (cut != CUT_NONE) begin
        gap = clear_gap(data_timeout);
        length = cut_at + gap + next_slice_lead(data_timeout);
        if (length < slots.size()) length = slots.size();
      end

      expect_no_events($sformatf("before %s", label));
      owner = subch;
      owner_source = CMP_SRC_READ;
      step.subch = subch_id_t'(subch);
      step.source = CMP_SRC_READ;
      start_cycle = cycle;
      where = $sformatf(
          "%s, MRR subch %0d cut %s at slot %0d, clear for %0d cycles",
          label,
          subch,
          cut.name(),
          cut_at,
          gap
      );
      drive_op(1'b1, cut_at, gap, length, 0);
      idle(1, 1'b0);

      if (cut != CUT_NONE) begin
        logic early;
        split_at_clear(start_cycle + cut_at, where, early);
        mrr_cuts_made[cut]++;
        if (!early) begin
          mrr_cuts_silent[cut]++;
          return;
        end
      end
      foreach (events[i])
        if (events[i].kind == EV_MRR)
          same_latency("MRR", events[i].cycle - (start_cycle + burst_slot), where);
      check_mrr(subch, start_cycle + burst_slot, data);
    endtask

    // Slices of one to three steps and MRRs of one owner each, the clear
    // high between slices. Most slices lose their window in one step or MRR,
    // cut at a random point, and the owner's data keeps coming after it.
    task run_clear(int unsigned slices);
      int unsigned subch = $urandom % NumSubch;
      clear = 1'b1;
      idle(pick(1, 4), 1'b1);
      for (int i = 0; i < int'(slices); i++) begin
        int unsigned ops = pick(1, 3);
        int lost_at = (($urandom % 4) == 0) ? -1 : int'(pick(0, ops - 1));
        if (($urandom % 3) != 0) subch = $urandom % NumSubch;
        clear = 1'b0;
        idle(pick(0, 4), 1'b1);
        for (int j = 0; j < int'(ops); j++) begin
          cut_e  cut = (j == lost_at) ? cut_e'(pick(CUT_AT_START, CUT_PIPELINE)) : CUT_NONE;
          string label = $sformatf("slice %0d op %0d", i, j);
          if (($urandom % 10) < 3) run_clear_mrr(subch, cut, label);
          else run_clear_step(subch, cut, label);
          if (cut != CUT_NONE) break;
          idle(pick(0, 6), 1'b1);
        end
        if (lost_at < 0) begin
          clear = 1'b1;
          idle(clear_gap(page_cfg[subch].data_timeout), 1'b1);
        end
      end
      clear = 1'b1;

      // Every cut point must have been taken, and must have cut something
      for (int k = CUT_AT_START; k <= CUT_PIPELINE; k++) begin
        $display("cut %s: %0d steps (%0d before any output), %0d MRRs (%0d before any output)",
                 cut_e'(k), cuts_made[k], cuts_silent[k], mrr_cuts_made[k], mrr_cuts_silent[k]);
        if (cuts_silent[k] == 0) fail($sformatf("no step cut %s before its output", cut_e'(k)));
        if (k inside {CUT_AT_START, CUT_BEFORE_DATA, CUT_PIPELINE} && mrr_cuts_silent[k] == 0)
          fail($sformatf("no MRR cut %s before its output", cut_e'(k)));
      end
    endtask

  endclass

  initial begin
    cmp_bench bench;
    bench = new;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // Assert reset with an edge, so that asynchronous resets act before the first clock
    #1 rst_n = 1'b0;
    start = 1'b0;
    issued = 1'b0;
    wr_advance = 1'b0;
    mrr_start = 1'b0;
    step = cmp_step_t'({$urandom, $urandom});
    step.source = CMP_SRC_READ;
    rd_valid = '0;
    for (int s = 0; s < NumSubch; s++) rd_data[s] = bench.random_burst();
    bench.randomize_pages();
    @(negedge clk);
    bench.reset_dut(5);
    bench.idle(4, 1'b1);

    case (test_name)
      "random": bench.run_random(300);
      "timeout": bench.run_timeout();
      "mrr": bench.run_mrr_test();
      "reset": bench.run_reset();
      "clear": bench.run_clear(400);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    bench.idle(20, 1'b1);
    bench.expect_no_events("at the end");
    finish_test();
  end

endmodule
