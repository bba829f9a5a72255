// Unit testbench of coc_regs_check against the setting rules as the design specification states them

module coc_regs_check_tb;
  import coc_pkg::*;

  parameter int unsigned NumSubch = 8;

  localparam int unsigned WaitTarget = 40_000;
  localparam int unsigned FairSlack = 13_107;
  localparam int unsigned VerdictCycles = NumSubch + 4;
  localparam int unsigned FlagCycles = 3 * NumSubch + 4;
  localparam int unsigned MaxPrints = 20;

  // Word offsets from the interface specification
  localparam logic [5:0] GlbCtrl = 6'h02;
  localparam logic [5:0] GlbQuantum = 6'h04;
  localparam logic [5:0] GlbBudgetWindow = 6'h05;
  localparam logic [5:0] GlbSliceMin = 6'h06;
  localparam logic [5:0] GlbReleaseAllow = 6'h07;
  localparam logic [5:0] PageCtrl = 6'h00;
  localparam logic [5:0] PageWeight = 6'h04;
  localparam logic [5:0] PageBudget = 6'h05;
  localparam logic [5:0] PageSliceMax = 6'h06;
  localparam logic [5:0] PageMstrTimeout = 6'h07;
  localparam logic [5:0] PageUpdTimeout = 6'h08;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  glb_cfg_t glb_cfg;
  page_cfg_t [NumSubch-1:0] page_cfg;
  logic start;
  logic global_write;
  logic page_write;
  subch_id_t subch;
  logic [5:0] offset;
  logic [31:0] wdata;
  logic commit;
  logic done;
  logic refuse;
  logic [NumSubch-1:0][SliceWidth-1:0] quantum;
  logic [NumSubch-1:0] clamped;
  logic [NumSubch-1:0] unfair;

  coc_regs_check #(
      .NumSubch(NumSubch)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .glb_cfg_i(glb_cfg),
      .page_cfg_i(page_cfg),
      .start_i(start),
      .global_i(global_write),
      .page_i(page_write),
      .subch_i(subch),
      .offset_i(offset),
      .wdata_i(wdata),
      .commit_i(commit),
      .done_o(done),
      .refuse_o(refuse),
      .quantum_o(quantum),
      .clamped_o(clamped),
      .unfair_o(unfair)
  );

  string test_name = "random";
  int unsigned seed = 1;
  int unsigned errors = 0;
  string first_failure = "";
  longint cycle = 0;

  function automatic void fail(string reason);
    if (first_failure == "") first_failure = $sformatf("cycle %0d: %s", cycle, reason);
    if (errors < MaxPrints) $display("MISMATCH cycle %0d: %s", cycle, reason);
    errors++;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  // Rules of the design specification, on one set of settings
  function automatic bit no_progress_ok(glb_cfg_t g, page_cfg_t p[NumSubch]);
    for (int s = 0; s < NumSubch; s++) begin
      longint needed = longint'(p[s].mstr_ack_timeout) + g.slice_min + g.release_allowance;
      longint quantum = longint'(p[s].weight) * g.quantum_unit;
      if (!p[s].enable) continue;
      if (quantum < needed || longint'(p[s].slice_max) < needed) return 1'b0;
      // one credit lifts a deficit held 16 cycles past its limit to the
      // acknowledge wait and a useful slice
      if (quantum > p[s].slice_max) quantum = p[s].slice_max;
      if (quantum < longint'(p[s].mstr_ack_timeout) + g.slice_min + 16) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic longint grant_bound(page_cfg_t p[NumSubch], int s);
    longint bound = 0;
    for (int j = 0; j < NumSubch; j++)
      if (j != s && p[j].enable)
        bound += longint'(p[j].slice_max) + p[j].release_timeout + p[j].response_window + 64;
    return bound;
  endfunction

  function automatic bit grant_ok(page_cfg_t p[NumSubch]);
    for (int s = 0; s < NumSubch; s++)
      if (p[s].enable && grant_bound(p, s) > WaitTarget) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit fair_ok(glb_cfg_t g, page_cfg_t p[NumSubch], int s);
    longint q[NumSubch];
    longint e[NumSubch];
    longint h[NumSubch];
    longint round = 0;
    longint swings = 0;
    longint uncharged = 0;
    for (int j = 0; j < NumSubch; j++) begin
      q[j] = longint'(p[j].weight) * g.quantum_unit;
      e[j] = longint'(g.slice_min) + 32;
      h[j] = longint'(p[j].release_timeout) + p[j].response_window + 8;
      if (p[j].enable) begin
        round += (q[j] > p[j].slice_max ? p[j].slice_max : q[j]) + h[j];
        swings += e[j];
        uncharged += h[j];
      end
    end
    if (q[s] + e[s] > p[s].slice_max) return 1'b0;
    return (round - q[s]) * (q[s] + 2 * e[s]) + q[s] * (swings - e[s] + uncharged) <=
        longint'(FairSlack) * q[s];
  endfunction

  // Writes to these registers wait for the rules, the others answer at once
  function automatic bit rule_register(bit is_global, logic [5:0] off);
    if (is_global) return off inside {GlbCtrl, GlbQuantum, GlbSliceMin, GlbReleaseAllow};
    return off inside {PageCtrl, PageWeight, PageSliceMax, PageMstrTimeout, PageUpdTimeout};
  endfunction

  // Register write of the interface specification
  function automatic void apply(ref glb_cfg_t g, ref page_cfg_t p[NumSubch], input bit is_global,
                                input int s, input logic [5:0] off, input logic [31:0] data);
    if (is_global) begin
      case (off)
        GlbCtrl: g.engine_enable = data[0];
        GlbQuantum: g.quantum_unit = data[11:0];
        GlbBudgetWindow: g.budget_window = data[BudgetWidth-1:0];
        GlbSliceMin: g.slice_min = data[11:0];
        GlbReleaseAllow: g.release_allowance = data[9:0];
        default: ;
      endcase
    end else begin
      case (off)
        PageCtrl: p[s].enable = data[0];
        PageWeight: p[s].weight = data[7:0];
        PageBudget: p[s].budget = data[BudgetWidth-1:0];
        PageSliceMax: p[s].slice_max = data[12:0] > 4096 ? 13'd4096 : data[12:0];
        PageMstrTimeout: begin
          p[s].mstr_ack_timeout = data[11:0] > 2000 ? 12'd2000 : data[11:0];
          p[s].release_timeout = data[27:16] > 2000 ? 12'd2000 : data[27:16];
        end
        PageUpdTimeout: begin
          p[s].upd_ack_timeout = data[11:0] > 2000 ? 12'd2000 : data[11:0];
          p[s].upd_backoff = data[23:16];
          p[s].response_window = data[31:24];
        end
        default: ;
      endcase
    end
  endfunction

  glb_cfg_t glb_model;
  page_cfg_t page_model[NumSubch];
  int unsigned accepted = 0;
  int unsigned refused_progress = 0;
  int unsigned refused_grant = 0;
  int unsigned refused_enable = 0;
  int unsigned flags_seen = 0;
  int unsigned clear_seen = 0;
  int unsigned clamps_seen = 0;
  longint last_rule_write = 0;

  task automatic drive_model();
    glb_cfg = glb_model;
    for (int s = 0; s < NumSubch; s++) page_cfg[s] = page_model[s];
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
  endtask

  // Each page's quantum, clamped at its slice maximum, from the cycle after a store
  task automatic check_quanta(string where);
    for (int s = 0; s < NumSubch; s++) begin
      longint product = longint'(page_model[s].weight) * glb_model.quantum_unit;
      bit expected_clamped = product > page_model[s].slice_max;
      longint expected = expected_clamped ? page_model[s].slice_max : product;
      if (quantum[s] !== SliceWidth'(expected) || clamped[s] !== expected_clamped)
        fail($sformatf("%s: subch %0d quantum %0d clamped %b, expected %0d clamped %b", where, s,
                       quantum[s], clamped[s], expected, expected_clamped));
      if (expected_clamped) clamps_seen++;
    end
  endtask

  task automatic check_flags(string where);
    for (int s = 0; s < NumSubch; s++) begin
      bit expected = page_model[s].enable && !fair_ok(glb_model, page_model, s);
      if (unfair[s] !== expected)
        fail($sformatf("%s: subch %0d fairness flag %b, rule says %b", where, s, unfair[s],
                       expected));
      if (expected) flags_seen++;
      else if (page_model[s].enable) clear_seen++;
    end
  endtask

  // One write through the check, with its verdict compared to the rules
  task automatic write(bit is_global, int s, logic [5:0] off, logic [31:0] data);
    glb_cfg_t g = glb_model;
    page_cfg_t p[NumSubch] = page_model;
    bit expected;
    bit rule = rule_register(is_global, off);
    apply(g, p, is_global, s, off, data);
    expected = rule && g.engine_enable && !(no_progress_ok(g, p) && grant_ok(p));

    start = 1'b1;
    global_write = is_global;
    page_write = !is_global;
    subch = subch_id_t'(s);
    offset = off;
    wdata = data;
    tick();
    start = 1'b0;
    global_write = $urandom;
    page_write = $urandom;
    offset = 6'($urandom);
    wdata = $urandom;
    for (int i = 1; i < (rule ? int'(VerdictCycles) : 1); i++) begin
      if (done) fail($sformatf("verdict %0d cycles after the start, expected after %0d", i,
                               VerdictCycles));
      tick();
    end
    if (!done) fail($sformatf("no verdict %0d cycles after the start", rule ? VerdictCycles : 1));
    if (refuse !== expected)
      fail($sformatf("%s write offset 0x%02h subch %0d data 0x%08h: refuse %b, rules say %b",
                     is_global ? "global" : "page", off, s, data, refuse, expected));
    if (expected) begin
      if (!no_progress_ok(g, p)) refused_progress++;
      if (!grant_ok(p)) refused_grant++;
      if (is_global && off == GlbCtrl && !glb_model.engine_enable) refused_enable++;
    end else begin
      // stored at the end of the decision cycle, in place from the next one
      accepted++;
      commit = 1'b1;
      tick();
      commit = 1'b0;
      glb_model = g;
      page_model = p;
      drive_model();
      check_quanta($sformatf("after a store at offset 0x%02h", off));
    end
    // the response cycle, with pready high
    if (rule) last_rule_write = expected ? cycle + 1 : cycle;
    for (int i = 0; i < pick(0, 3); i++) tick();
  endtask

  // Flags follow the last write to a register the rules read within
  // FlagCycles of its response
  task automatic settle_and_check_flags(string where);
    while (cycle < last_rule_write + longint'(FlagCycles)) tick();
    check_flags(where);
    check_quanta(where);
  endtask

  // Values near the rules' edges
  function automatic logic [31:0] random_data(bit is_global, logic [5:0] off);
    case (pick(0, 9))
      0: return $urandom;
      default: ;
    endcase
    if (is_global) begin
      case (off)
        GlbCtrl: return 32'(pick(0, 1));
        GlbQuantum: return 32'(pick(100, 320));
        GlbSliceMin: return 32'(pick(16, 160));
        GlbReleaseAllow: return 32'(pick(0, 64));
        default: return $urandom;
      endcase
    end
    case (off)
      PageCtrl: return 32'(pick(0, 4) != 0);
      PageWeight: return 32'(pick(1, 8));
      PageSliceMax: return (pick(0, 5) == 0) ? 32'(pick(400, 2000)) : 32'(pick(3500, 5000));
      PageMstrTimeout: begin
        int unsigned release_timeout = (pick(0, 9) < 3) ? pick(8, 300) : pick(1500, 2100);
        return {4'h0, 12'(release_timeout), 4'h0, 12'(pick(8, 300))};
      end
      PageUpdTimeout: return {8'(pick(0, 255)), 8'd32, 4'h0, 12'd200};
      default: return $urandom;
    endcase
  endfunction

  task automatic test_random(int unsigned writes);
    logic [5:0] glb_offsets[5] = '{GlbCtrl, GlbQuantum, GlbSliceMin, GlbReleaseAllow,
                                   GlbBudgetWindow};
    logic [5:0] page_offsets[7] = '{PageCtrl, PageWeight, PageSliceMax, PageMstrTimeout,
                                    PageUpdTimeout, PageBudget, 6'h0A};
    int unsigned worst_bound = 0;
    for (int n = 0; n < int'(writes); n++) begin
      bit is_global = ($urandom % 4) == 0;
      int s = pick(0, NumSubch - 1);
      logic [5:0] off = is_global ? glb_offsets[pick(0, 4)] : page_offsets[pick(0, 6)];
      // keep the engine enabled most of the time, so that writes get checked
      if (!glb_model.engine_enable && ($urandom % 3) == 0) begin
        is_global = 1'b1;
        off = GlbCtrl;
      end
      write(is_global, s, off, random_data(is_global, off));
      if ((n % 4) == 0) settle_and_check_flags($sformatf("after write %0d", n));
      if (glb_model.engine_enable && !(no_progress_ok(glb_model, page_model) && grant_ok(page_model)))
        fail($sformatf("settings after write %0d break a rule while the engine is enabled", n));
      for (int j = 0; j < NumSubch; j++)
        if (glb_model.engine_enable && page_model[j].enable &&
            grant_bound(page_model, j) > worst_bound)
          worst_bound = int'(grant_bound(page_model, j));
    end
    $display("largest grant bound while the engine was enabled %0d cycles", worst_bound);
  endtask

  // The default settings meet every rule, and the rules' corners at the defaults
  task automatic test_directed();
    for (int s = 0; s < NumSubch; s++) write(1'b0, s, PageCtrl, 32'h1);
    write(1'b1, 0, GlbCtrl, 32'h1);
    if (refuse) fail("engine enable refused at the default settings");
    settle_and_check_flags("defaults");
    if (unfair != '0) fail($sformatf("fairness flagged at the default settings: %b", unfair));

    // release timeouts at their limit add up until the grant rule refuses them,
    // and an acknowledge timeout at its limit breaks the no-progress rule
    if (NumSubch > 1) begin
      write(1'b0, 0, PageMstrTimeout, {4'h0, 12'd2000, 4'h0, 12'd2000});
      for (int s = 1; s < NumSubch; s++)
        write(1'b0, s, PageMstrTimeout, {4'h0, 12'd2000, 4'h0, 12'd200});
      settle_and_check_flags("long release timeouts");
    end

    // a quantum one short of the no-progress sum, then at it
    write(1'b1, 0, GlbQuantum, 32'd139);
    write(1'b1, 0, GlbQuantum, 32'd140);
    settle_and_check_flags("quantum at the no-progress sum");

    // disabling the engine is never refused, and enabling it again is checked
    write(1'b1, 0, GlbCtrl, 32'h0);
    if (refuse) fail("engine disable refused");
    write(1'b1, 0, GlbQuantum, 32'd20);
    write(1'b1, 0, GlbCtrl, 32'h1);
    if (!refuse) fail("engine enable with a short quantum accepted");
    write(1'b1, 0, GlbQuantum, 32'd140);
    write(1'b1, 0, GlbCtrl, 32'h1);
    settle_and_check_flags("enabled again");
  endtask

  task automatic finish_test();
    $display("writes accepted %0d, refused %0d for no progress and %0d for the grant rule (%0d engine enables)",
             accepted, refused_progress, refused_grant, refused_enable);
    $display("fairness flags checked: %0d set, %0d clear, clamped quanta seen %0d", flags_seen,
             clear_seen, clamps_seen);
    if (test_name == "random" && (refused_progress == 0 || refused_grant == 0 || flags_seen == 0 ||
                                  clear_seen == 0 || accepted == 0 || clamps_seen == 0))
      fail("a rule outcome was never reached");
    if (errors == 0) $display("TEST PASSED: %s seed=%0d", test_name, seed);
    else $display("TEST FAILED: %s seed=%0d: %0d mismatches, first at %s", test_name, seed, errors,
                  first_failure);
    $finish;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // Reset values of the interface specification
    glb_model = '0;
    glb_model.quantum_unit = 140;
    glb_model.budget_window = 65_536;
    glb_model.slice_min = 294;
    glb_model.release_allowance = 64;
    for (int s = 0; s < NumSubch; s++) begin
      page_model[s] = '0;
      page_model[s].weight = 4;
      page_model[s].budget = 65_536;
      page_model[s].slice_max = 4096;
      page_model[s].mstr_ack_timeout = 200;
      page_model[s].release_timeout = 32;
      page_model[s].upd_ack_timeout = 200;
      page_model[s].upd_backoff = 32;
      page_model[s].response_window = 8;
    end
    drive_model();
    start = 1'b0;
    commit = 1'b0;
    global_write = 1'b0;
    page_write = 1'b0;
    subch = '0;
    offset = '0;
    wdata = '0;

    #1 rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    repeat (2) tick();
    last_rule_write = cycle;
    settle_and_check_flags("after reset");

    case (test_name)
      "random": test_random(4000);
      "directed": test_directed();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
