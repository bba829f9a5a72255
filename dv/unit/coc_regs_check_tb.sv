// Unit testbench of coc_regs_check against the setting rules as the design specification states them

module coc_regs_check_tb;
  import coc_pkg::*;

  parameter int unsigned NumSubch = 8;

  localparam int unsigned WaitTarget = 40_000;
  localparam longint FairWindow = 262_144;
  localparam longint FairTolerance = 20;
  localparam int unsigned VerdictCycles = NumSubch * (NumKinds + 1) + 4;
  localparam int unsigned FlagCycles = 14 * NumSubch + 7;
  localparam int unsigned MaxPrints = 20;

  // Word offsets from the interface specification
  localparam logic [5:0] GlbCtrl = 6'h02;
  localparam logic [5:0] GlbQuantum = 6'h04;
  localparam logic [5:0] GlbBudgetWindow = 6'h05;
  localparam logic [5:0] GlbSliceMin = 6'h06;
  localparam logic [5:0] GlbReleaseAllow = 6'h07;
  localparam logic [5:0] GlbPortStall = 6'h09;
  localparam logic [5:0] PageCtrl = 6'h00;
  localparam logic [5:0] PageWeight = 6'h04;
  localparam logic [5:0] PageBudget = 6'h05;
  localparam logic [5:0] PageSliceMax = 6'h06;
  localparam logic [5:0] PageMstrTimeout = 6'h07;
  localparam logic [5:0] PageUpdTimeout = 6'h08;
  localparam logic [5:0] PageDataTimeout = 6'h0A;
  localparam logic [5:0] PageTrackGain = 6'h0D;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  glb_cfg_t glb_cfg;
  page_cfg_t [NumSubch-1:0] page_cfg;
  logic [NumKinds-1:0] kind_valid;
  logic [NumKinds-1:0][12:0] kind_fixed;
  logic [NumKinds-1:0][5:0] kind_count;
  logic walk_start;
  logic walk_busy;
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
      .kind_valid_i(kind_valid),
      .kind_fixed_i(kind_fixed),
      .kind_count_i(kind_count),
      .walk_start_o(walk_start),
      .walk_busy_i(walk_busy),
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

  // Cost walk of the step tables, against a table memory of the bench
  logic cost_start;
  logic cost_busy;
  logic cost_req;
  logic [StepAddrWidth-1:0] cost_addr;
  logic cost_gnt;
  step_entry_t cost_data;
  logic [NumKinds-1:0] cost_valid;
  logic [NumKinds-1:0][12:0] cost_fixed;
  logic [NumKinds-1:0][5:0] cost_count;
  logic [StepEntryWidth-1:0] table_mem[StepTableDepth];
  int unsigned grant_percent = 100;

  coc_regs_cost #(
      .NumNibbles(10)
  ) cost (
      .clk_i(clk),
      .rst_ni(rst_n),
      .start_i(cost_start),
      .busy_o(cost_busy),
      .rd_req_o(cost_req),
      .rd_addr_o(cost_addr),
      .rd_gnt_i(cost_gnt),
      .rd_data_i(cost_data),
      .kind_valid_o(cost_valid),
      .fixed_o(cost_fixed),
      .count_o(cost_count)
  );

  // The sequencer takes the RAM at random, and data follows a granted read by one cycle
  always_ff @(posedge clk) begin
    if (cost_req && cost_gnt) cost_data <= step_entry_t'(table_mem[cost_addr]);
  end

  always @(negedge clk) cost_gnt = ($urandom % 100) < grant_percent;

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

  // Table summary as the cost walk leaves it
  typedef struct {
    bit valid[NumKinds];
    int unsigned fixed[NumKinds];
    int unsigned count[NumKinds];
  } summary_t;

  // Terms of the design specification
  function automatic longint overrun(glb_cfg_t g);
    /* verilator no_inline_task */
    return 16 + longint'(g.port_stall);
  endfunction

  function automatic longint slice_max_of(glb_cfg_t g, page_cfg_t p);
    /* verilator no_inline_task */
    longint ceiling = 4096 - overrun(g);
    return p.slice_max > ceiling ? ceiling : p.slice_max;
  endfunction

  function automatic longint share_of(glb_cfg_t g, page_cfg_t p);
    /* verilator no_inline_task */
    longint q = longint'(p.weight) * g.quantum_unit;
    return q > slice_max_of(g, p) ? slice_max_of(g, p) : q;
  endfunction

  function automatic bit no_progress_ok(glb_cfg_t g, page_cfg_t p[NumSubch]);
    /* verilator no_inline_task */
    for (int s = 0; s < NumSubch; s++)
      if (p[s].enable &&
          share_of(g, p[s]) < longint'(p[s].mstr_ack_timeout) + g.slice_min + overrun(g))
        return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit budget_ok(glb_cfg_t g, page_cfg_t p[NumSubch]);
    /* verilator no_inline_task */
    for (int s = 0; s < NumSubch; s++) begin
      longint reserve = (g.release_allowance > p[s].release_timeout ? g.release_allowance :
                         p[s].release_timeout) + overrun(g);
      if (p[s].enable &&
          longint'(p[s].budget) < reserve + p[s].mstr_ack_timeout + g.slice_min)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit table_ok(glb_cfg_t g, page_cfg_t p[NumSubch], summary_t t);
    /* verilator no_inline_task */
    for (int s = 0; s < NumSubch; s++)
      for (int k = 0; k < NumKinds; k++)
        if (p[s].enable && t.valid[k] &&
            longint'(t.fixed[k]) + longint'(t.count[k]) * p[s].data_timeout > g.slice_min)
          return 1'b0;
    return 1'b1;
  endfunction

  function automatic longint grant_bound(glb_cfg_t g, page_cfg_t p[NumSubch], int s);
    /* verilator no_inline_task */
    longint bound = 0;
    for (int j = 0; j < NumSubch; j++)
      if (j != s && p[j].enable)
        bound += slice_max_of(g, p[j]) + g.port_stall + p[j].release_timeout +
                 p[j].response_window + 64;
    return bound;
  endfunction

  function automatic bit grant_ok(glb_cfg_t g, page_cfg_t p[NumSubch]);
    /* verilator no_inline_task */
    for (int s = 0; s < NumSubch; s++)
      if (p[s].enable && grant_bound(g, p, s) > WaitTarget) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit rules_ok(glb_cfg_t g, page_cfg_t p[NumSubch], summary_t t);
    /* verilator no_inline_task */
    return no_progress_ok(g, p) && budget_ok(g, p) && table_ok(g, p, t) && grant_ok(g, p);
  endfunction

  // Fairness rule: every enabled page holds one quantum and a swing in a
  // slice, the window keeps a positive floor of charged cycles, and page s
  // has 20 * R * ((Q - q_s) * (q_s + e) + q_s * (E - e)) <= q_s * F with the
  // floor F = Q * (262,144 - 2 * H) - E * H
  function automatic bit fair_ok(glb_cfg_t g, page_cfg_t p[NumSubch], int s);
    /* verilator no_inline_task */
    longint e = longint'(g.slice_min) + 32 + g.port_stall;
    longint quanta = 0;
    longint swings = 0;
    longint uncharged = 0;
    longint q = share_of(g, p[s]);
    longint floor_cycles;
    longint deviation;
    for (int j = 0; j < NumSubch; j++) begin
      if (p[j].enable) begin
        if (longint'(p[j].weight) * g.quantum_unit + e > slice_max_of(g, p[j])) return 1'b0;
        quanta += share_of(g, p[j]);
        swings += e;
        uncharged += longint'(p[j].release_timeout) + p[j].response_window + 8;
      end
    end
    floor_cycles = quanta * (FairWindow - 2 * uncharged) - swings * uncharged;
    if (floor_cycles <= 0) return 1'b0;
    deviation = (quanta - q) * (q + e) + q * (swings - e);
    return FairTolerance * (quanta + uncharged) * deviation <= q * floor_cycles;
  endfunction

  // The rule's bound on the share error of page s, relative to its share
  function automatic real fair_bound(glb_cfg_t g, page_cfg_t p[NumSubch], int s);
    /* verilator no_inline_task */
    real e = real'(g.slice_min) + 32.0 + real'(g.port_stall);
    real quanta = 0.0;
    real swings = 0.0;
    real uncharged = 0.0;
    real q = real'(share_of(g, p[s]));
    for (int j = 0; j < NumSubch; j++)
      if (p[j].enable) begin
        quanta += real'(share_of(g, p[j]));
        swings += e;
        uncharged += real'(p[j].release_timeout) + real'(p[j].response_window) + 8.0;
      end
    return ((quanta - q) * (q + e) + q * (swings - e)) * (quanta + uncharged) /
           (q * (quanta * (real'(FairWindow) - 2.0 * uncharged) - swings * uncharged));
  endfunction

  // Writes to these registers wait for the rules, the others answer at once
  function automatic bit rule_register(bit is_global, logic [5:0] off);
    /* verilator no_inline_task */
    if (is_global) return off inside {GlbCtrl, GlbQuantum, GlbSliceMin, GlbReleaseAllow,
                                      GlbPortStall};
    return off inside {PageCtrl, PageWeight, PageBudget, PageSliceMax, PageMstrTimeout,
                       PageUpdTimeout, PageDataTimeout};
  endfunction

  // Register write of the interface specification
  function automatic void apply(ref glb_cfg_t g, ref page_cfg_t p[NumSubch], input bit is_global,
                                input int s, input logic [5:0] off, input logic [31:0] data);
    /* verilator no_inline_task */
    if (is_global) begin
      case (off)
        GlbCtrl: g.engine_enable = data[0];
        GlbQuantum: g.quantum_unit = data[11:0];
        GlbBudgetWindow: g.budget_window = data[BudgetWidth-1:0];
        GlbSliceMin: g.slice_min = data[11:0];
        GlbReleaseAllow: g.release_allowance = data[9:0];
        GlbPortStall: g.port_stall = data[9:0];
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
        PageDataTimeout: p[s].data_timeout = data[15:0];
        PageTrackGain: begin
          p[s].track_kp = data[7:0];
          p[s].track_ki = data[15:8];
        end
        default: ;
      endcase
    end
  endfunction

  glb_cfg_t glb_model;
  page_cfg_t page_model[NumSubch];
  summary_t summary_model;
  summary_t summary_next;
  int unsigned accepted = 0;
  int unsigned refused_progress = 0;
  int unsigned refused_budget = 0;
  int unsigned refused_table = 0;
  int unsigned refused_grant = 0;
  int unsigned refused_enable = 0;
  int unsigned walks = 0;
  int unsigned flags_seen = 0;
  int unsigned clear_seen = 0;
  int unsigned clamps_seen = 0;
  longint last_rule_write = 0;

  task automatic drive_model();
    glb_cfg = glb_model;
    for (int s = 0; s < NumSubch; s++) page_cfg[s] = page_model[s];
  endtask

  task automatic drive_summary();
    for (int k = 0; k < NumKinds; k++) begin
      kind_valid[k] = summary_model.valid[k];
      kind_fixed[k] = 13'(summary_model.fixed[k]);
      kind_count[k] = 6'(summary_model.count[k]);
    end
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
  endtask

  // Each page's quantum, clamped at its slice maximum, from the cycle after a store
  task automatic check_quanta(string where);
    for (int s = 0; s < NumSubch; s++) begin
      longint product = longint'(page_model[s].weight) * glb_model.quantum_unit;
      bit expected_clamped = product > slice_max_of(glb_model, page_model[s]);
      longint expected = expected_clamped ? slice_max_of(glb_model, page_model[s]) : product;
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

  // A random cost summary, near slice_min when asked
  function automatic summary_t random_summary(bit near);
    /* verilator no_inline_task */
    summary_t t;
    for (int k = 0; k < NumKinds; k++) begin
      t.valid[k] = pick(0, 3) != 0;
      t.count[k] = pick(0, 9) == 0 ? pick(0, 40) : pick(1, 3);
      t.fixed[k] = near ? pick(100, 260) : pick(100, 8191);
    end
    return t;
  endfunction

  // One write through the check, with its verdict compared to the rules. A
  // write that enables the engine walks the tables first, which the bench
  // stands in for with a busy of walk_cycles and a new summary at its end.
  task automatic write(bit is_global, int s, logic [5:0] off, logic [31:0] data,
                       int unsigned walk_cycles = 0);
    glb_cfg_t g = glb_model;
    page_cfg_t p[NumSubch] = page_model;
    bit expected;
    bit rule = rule_register(is_global, off);
    bit walk = rule && is_global && off == GlbCtrl && data[0] && !glb_model.engine_enable;
    summary_t t = walk ? summary_next : summary_model;
    int unsigned total = rule ? VerdictCycles + (walk ? walk_cycles + 1 : 0) : 1;
    int unsigned elapsed = 1;
    apply(g, p, is_global, s, off, data);
    expected = rule && g.engine_enable && !rules_ok(g, p, t);

    start = 1'b1;
    global_write = is_global;
    page_write = !is_global;
    subch = subch_id_t'(s);
    offset = off;
    wdata = data;
    #1;
    if (walk_start !== walk) fail($sformatf("walk start %b, expected %b", walk_start, walk));
    tick();
    start = 1'b0;
    global_write = $urandom;
    page_write = $urandom;
    offset = 6'($urandom);
    wdata = $urandom;
    if (walk) begin
      walks++;
      walk_busy = 1'b1;
      for (int i = 0; i < int'(walk_cycles); i++) begin
        if (done) fail("verdict during the walk");
        tick();
        elapsed++;
      end
      walk_busy = 1'b0;
      summary_model = summary_next;
      drive_summary();
    end
    while (elapsed < total) begin
      if (done) fail($sformatf("verdict of a write at offset 0x%02h after %0d cycles, expected %0d",
                               off, elapsed, total));
      tick();
      elapsed++;
    end
    if (!done) fail($sformatf("no verdict of a write at offset 0x%02h after %0d cycles", off, total));
    if (refuse !== expected)
      fail($sformatf("%s write offset 0x%02h subch %0d data 0x%08h: refuse %b, rules say %b",
                     is_global ? "global" : "page", off, s, data, refuse, expected));
    if (expected) begin
      if (!no_progress_ok(g, p)) refused_progress++;
      if (!budget_ok(g, p)) refused_budget++;
      if (!table_ok(g, p, t)) refused_table++;
      if (!grant_ok(g, p)) refused_grant++;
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
    /* verilator no_inline_task */
    case (pick(0, 9))
      0: return $urandom;
      default: ;
    endcase
    if (is_global) begin
      case (off)
        GlbCtrl: return 32'(pick(0, 1));
        GlbQuantum: return 32'(pick(100, 320));
        GlbSliceMin: return 32'(pick(200, 400));
        GlbReleaseAllow: return 32'(pick(0, 64));
        GlbPortStall: return 32'(pick(0, 9) == 0 ? pick(0, 1023) : pick(0, 40));
        default: return $urandom;
      endcase
    end
    case (off)
      PageCtrl: return 32'(pick(0, 4) != 0);
      PageWeight: return 32'(pick(1, 8));
      PageBudget: return 32'(pick(0, 3) == 0 ? pick(400, 1200) : pick(1200, 70_000));
      PageSliceMax: return (pick(0, 5) == 0) ? 32'(pick(400, 2000)) : 32'(pick(3500, 5000));
      PageMstrTimeout: begin
        int unsigned release_timeout = (pick(0, 9) < 3) ? pick(8, 300) : pick(1500, 2100);
        return {4'h0, 12'(release_timeout), 4'h0, 12'(pick(8, 300))};
      end
      PageUpdTimeout: return {8'(pick(0, 255)), 8'd32, 4'h0, 12'd200};
      PageDataTimeout: return 32'(pick(0, 4) == 0 ? pick(0, 400) : pick(8, 64));
      default: return $urandom;
    endcase
  endfunction

  task automatic test_random(int unsigned writes);
    logic [5:0] glb_offsets[6] = '{GlbCtrl, GlbQuantum, GlbSliceMin, GlbReleaseAllow,
                                   GlbPortStall, GlbBudgetWindow};
    logic [5:0] page_offsets[9] = '{PageCtrl, PageWeight, PageSliceMax, PageMstrTimeout,
                                    PageUpdTimeout, PageBudget, PageDataTimeout, PageTrackGain,
                                    6'h0A};
    int unsigned worst_bound = 0;
    for (int n = 0; n < int'(writes); n++) begin
      bit is_global = ($urandom % 4) == 0;
      int s = pick(0, NumSubch - 1);
      logic [5:0] off = is_global ? glb_offsets[pick(0, 5)] : page_offsets[pick(0, 8)];
      // keep the engine enabled most of the time, so that writes get checked
      if (!glb_model.engine_enable && ($urandom % 3) == 0) begin
        is_global = 1'b1;
        off = GlbCtrl;
      end
      summary_next = random_summary(pick(0, 3) != 0);
      write(is_global, s, off, random_data(is_global, off), pick(0, 30));
      if ((n % 4) == 0) settle_and_check_flags($sformatf("after write %0d", n));
      if (glb_model.engine_enable && !rules_ok(glb_model, page_model, summary_model))
        fail($sformatf("settings after write %0d break a rule while the engine is enabled", n));
      for (int j = 0; j < NumSubch; j++)
        if (glb_model.engine_enable && page_model[j].enable &&
            grant_bound(glb_model, page_model, j) > worst_bound)
          worst_bound = int'(grant_bound(glb_model, page_model, j));
    end
    $display("largest grant bound while the engine was enabled %0d cycles", worst_bound);
  endtask

  // The default settings meet every rule, fairness included, and the rules' corners at the defaults
  task automatic test_directed();
    summary_t example;
    // the summary of the example tables of the interface specification at the default
    // build: fixed parts and data-timeout counts of write leveling, read gate, read
    // centering, write centering, read Vref 2D, write Vref 2D and write drift
    int unsigned fixed[NumKinds] = '{330, 304, 332, 302, 412, 412, 179};
    int unsigned count[NumKinds] = '{1, 1, 1, 1, 1, 1, 2};
    for (int k = 0; k < NumKinds; k++) begin
      example.valid[k] = 1'b1;
      example.fixed[k] = fixed[k];
      example.count[k] = count[k];
    end

    for (int s = 0; s < NumSubch; s++) write(1'b0, s, PageCtrl, 32'h1);
    summary_next = example;
    write(1'b1, 0, GlbCtrl, 32'h1, 12);
    if (refuse) fail("engine enable refused at the default settings with the example tables");
    settle_and_check_flags("defaults");
    if (unfair != '0) fail($sformatf("fairness flagged at the default settings: %b", unfair));

    // a data timeout one cycle longer breaks the table rule on write Vref 2D
    write(1'b0, 1, PageDataTimeout, 32'd33);
    if (!refuse) fail("data timeout past the table rule accepted");
    write(1'b1, 0, GlbSliceMin, 32'd443);
    if (!refuse) fail("slice_min below the costliest example piece accepted");

    // a port-stall limit one cycle longer breaks the no-progress rule at the default quantum
    write(1'b1, 0, GlbPortStall, 32'd17);
    if (!refuse) fail("port-stall limit past the no-progress rule accepted");

    // a budget one cycle short of the reserve, the acknowledge wait and slice_min
    write(1'b0, 2, PageBudget, 32'd603);
    if (!refuse) fail("budget below the budget rule accepted");
    write(1'b0, 2, PageBudget, 32'd604);
    if (refuse) fail("budget at the budget rule refused");

    // release timeouts at their limit add up until the grant rule refuses them
    if (NumSubch > 1) begin
      write(1'b0, 0, PageMstrTimeout, {4'h0, 12'd2000, 4'h0, 12'd64});
      for (int s = 1; s < NumSubch; s++)
        write(1'b0, s, PageMstrTimeout, {4'h0, 12'd2000, 4'h0, 12'd64});
      settle_and_check_flags("long release timeouts");
    end

    // disabling the engine is never refused, and enabling it again walks and checks
    write(1'b1, 0, GlbCtrl, 32'h0);
    if (refuse) fail("engine disable refused");
    write(1'b1, 0, GlbQuantum, 32'd20);
    summary_next = example;
    write(1'b1, 0, GlbCtrl, 32'h1, 5);
    if (!refuse) fail("engine enable with a short quantum accepted");
    write(1'b1, 0, GlbQuantum, 32'd135);
    summary_next = example;
    summary_next.fixed[KIND_WR_VREF] = 413;
    write(1'b1, 0, GlbCtrl, 32'h1, 0);
    if (!refuse) fail("engine enable with a table past slice_min accepted");
    summary_next.valid[KIND_WR_VREF] = 1'b0;
    write(1'b1, 0, GlbCtrl, 32'h1, 3);
    if (refuse) fail("engine enable without the costly table refused");
    settle_and_check_flags("enabled again");
  endtask

  function automatic bit all_fair(glb_cfg_t g, page_cfg_t p[NumSubch]);
    /* verilator no_inline_task */
    for (int s = 0; s < NumSubch; s++) if (p[s].enable && !fair_ok(g, p, s)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [NumSubch-1:0] expected_flags(glb_cfg_t g, page_cfg_t p[NumSubch]);
    /* verilator no_inline_task */
    logic [NumSubch-1:0] flags;
    for (int s = 0; s < NumSubch; s++) flags[s] = p[s].enable && !fair_ok(g, p, s);
    return flags;
  endfunction

  int unsigned flag_latency_worst = 0;

  // A write that must be stored, then the cycles until every flag follows it
  task automatic fair_write(bit is_global, int s, logic [5:0] off, logic [31:0] data,
                            string where);
    logic [NumSubch-1:0] expected;
    write(is_global, s, off, data);
    if (refuse) fail($sformatf("%s: write refused", where));
    expected = expected_flags(glb_model, page_model);
    while (unfair !== expected && cycle < last_rule_write + 4 * longint'(FlagCycles)) tick();
    if (unfair === expected && cycle - last_rule_write > longint'(flag_latency_worst))
      flag_latency_worst = int'(cycle - last_rule_write);
    settle_and_check_flags(where);
    $display("%s: flags %b, bound of page 0 %0.4f, of page %0d %0.4f", where, unfair,
             fair_bound(glb_model, page_model, 0), NumSubch - 1,
             fair_bound(glb_model, page_model, NumSubch - 1));
  endtask

  // The fairness rule at the defaults and one step either side of its edges
  task automatic test_fairness();
    summary_t example;
    int unsigned fixed[NumKinds] = '{330, 304, 332, 302, 412, 412, 179};
    int unsigned count[NumKinds] = '{1, 1, 1, 1, 1, 1, 2};
    glb_cfg_t g;
    page_cfg_t p[NumSubch];
    int unsigned unit;
    int unsigned weight;
    int unsigned release_timeout;
    int heavy = 0;
    int slow = NumSubch > 3 ? 3 : NumSubch - 1;
    int clamp_page = NumSubch > 5 ? 5 : NumSubch - 1;
    int unsigned slice_max;
    for (int k = 0; k < NumKinds; k++) begin
      example.valid[k] = 1'b1;
      example.fixed[k] = fixed[k];
      example.count[k] = count[k];
    end

    // defaults with every page and the engine enabled
    for (int s = 0; s < NumSubch; s++) fair_write(1'b0, s, PageCtrl, 32'h1, "page enable");
    summary_next = example;
    write(1'b1, 0, GlbCtrl, 32'h1, 7);
    if (refuse) fail("engine enable refused at the default settings");
    settle_and_check_flags("defaults");
    if (unfair != '0) fail($sformatf("fairness flagged at the defaults: %b", unfair));
    $display("defaults: bound %0.4f of each share", fair_bound(glb_model, page_model, 0));

    // equal weights: the largest quantum unit inside the rule, then one more
    g = glb_model;
    p = page_model;
    unit = g.quantum_unit;
    do begin
      unit++;
      g.quantum_unit = 12'(unit);
    end while (all_fair(g, p) && unit < 4095);
    fair_write(1'b1, 0, GlbQuantum, unit - 1, "equal weights, last unit inside");
    if (unfair != '0) fail("equal weights at the last quantum unit inside the rule flagged");
    fair_write(1'b1, 0, GlbQuantum, unit, "equal weights, first unit outside");
    if (unfair == '0) fail("equal weights past the rule not flagged");
    fair_write(1'b1, 0, GlbQuantum, 135, "default unit again");

    // unequal weights: one page heavier until the light pages fall outside
    g = glb_model;
    p = page_model;
    weight = p[heavy].weight;
    do begin
      weight++;
      p[heavy].weight = 8'(weight);
    end while (all_fair(g, p) && weight < 255);
    fair_write(1'b0, heavy, PageWeight, weight - 1, "unequal weights, last inside");
    if (NumSubch > 1 && unfair != '0) fail("unequal weights inside the rule flagged");
    fair_write(1'b0, heavy, PageWeight, weight, "unequal weights, first outside");
    if (NumSubch > 1 && unfair == '0) fail("unequal weights past the rule not flagged");

    // one slow release among unequal weights
    fair_write(1'b0, heavy, PageWeight, 8, "heavy page at weight 8");
    g = glb_model;
    p = page_model;
    release_timeout = p[slow].release_timeout;
    do begin
      release_timeout++;
      p[slow].release_timeout = 12'(release_timeout);
    end while (all_fair(g, p) && release_timeout < 2000);
    fair_write(1'b0, slow, PageMstrTimeout, {4'h0, 12'(release_timeout - 1), 4'h0, 12'd64},
               "slow release, last inside");
    if (!all_fair(glb_model, page_model)) fail("slow release model outside the rule");
    fair_write(1'b0, slow, PageMstrTimeout, {4'h0, 12'(release_timeout), 4'h0, 12'd64},
               "slow release, first outside");
    fair_write(1'b0, slow, PageMstrTimeout, {4'h0, 12'd32, 4'h0, 12'd64}, "release again");
    fair_write(1'b0, heavy, PageWeight, 4, "heavy page back");

    // a clamped quantum puts every page outside, because its page no longer
    // takes its weight's share
    fair_write(1'b0, clamp_page, PageWeight, 31, "clamped quantum");
    if (!clamped[clamp_page]) fail("weight 31 quantum not clamped");
    if (unfair != expected_flags(glb_model, page_model) || unfair == '0)
      fail("clamped quantum not flagged on every page");
    fair_write(1'b0, clamp_page, PageWeight, 4, "clamp lifted");

    // a slice maximum one cycle short of a quantum and a swing
    slice_max = 4 * 135 + 444 + 32 + 16;
    fair_write(1'b0, clamp_page, PageSliceMax, slice_max, "slice max holds a quantum and a swing");
    if (unfair != '0) fail("slice maximum of a quantum and a swing flagged");
    fair_write(1'b0, clamp_page, PageSliceMax, slice_max - 1, "slice max one short");
    if (unfair == '0) fail("slice maximum one short of a quantum and a swing not flagged");
    fair_write(1'b0, clamp_page, PageSliceMax, 4096, "slice max again");

    // one page alone always has its share
    for (int s = 1; s < NumSubch; s++) fair_write(1'b0, s, PageCtrl, 32'h0, "pages off");
    fair_write(1'b0, 0, PageWeight, 9, "one page");
    if (unfair != '0) fail("a page alone flagged");
    $display("flags followed a write within %0d cycles of its response, bound %0d",
             flag_latency_worst, FlagCycles);
  endtask

  // The example tables of the interface specification, walked at the default
  // build, against their fixed parts and data-timeout counts worked out by hand
  // from the table rule of the design specification at NumNibbles 10
  task automatic test_cost();
    logic [63:0] tables[NumKinds][$] = '{
        '{64'h10000000_00040008, 64'h50830003_02045A3C, 64'h70000000_00000000,
          64'h10000000_00050008, 64'h0},
        '{64'h10000000_00060008, 64'h30000000_00000006, 64'h50430003_02045A3C,
          64'h50630003_02045A3C, 64'h70000000_00000000, 64'h30000380_00000006,
          64'h10000000_00050008, 64'h0},
        '{64'h10000000_00000008, 64'h10000000_00010008, 64'h10000000_00020008,
          64'h30000000_00000006, 64'h50030003_02045A3C, 64'h70000000_00000000,
          64'h30000380_00000006, 64'h10000000_00030008, 64'h0},
        '{64'h30000000_00000006, 64'h50AB0003_02045A3C, 64'h70000000_00000000,
          64'h30000380_00000006, 64'h0},
        '{64'h10000000_00000008, 64'h10000000_00010008, 64'h10000000_00020008,
          64'h30000000_00000006, 64'h60000140_84040020, 64'h50230003_02045A3C,
          64'h50030003_02045A3C, 64'h70000000_00000000, 64'h30000380_00000006,
          64'h10000000_00030008, 64'h0},
        '{64'h30000000_00000006, 64'h60027140_84040032, 64'h50AB0003_02045A3C,
          64'h70000000_00000000, 64'h30000380_00000006, 64'h0},
        '{64'h10000000_00080008, 64'h40000000_00000030, 64'h20000000_00290008,
          64'h20000000_004A0008, 64'h70000000_00000000, 64'h10000000_000B0008, 64'h0}};
    int unsigned fixed[NumKinds] = '{330, 304, 332, 302, 412, 412, 179};
    int unsigned count[NumKinds] = '{1, 1, 1, 1, 1, 1, 2};
    int unsigned took;

    // an empty table set leaves every kind out
    foreach (table_mem[i]) table_mem[i] = $urandom & 64'h0FFF_FFFF_FFFF_FFFF;
    for (int k = 0; k <= NumKinds; k++) table_mem[k * StepsPerKind] = '0;
    grant_percent = 100;
    cost_start = 1'b1;
    tick();
    cost_start = 1'b0;
    took = 1;
    while (cost_busy) begin
      tick();
      took++;
    end
    if (took != NumKinds * (StepsPerKind + 1) + 2)
      fail($sformatf("walk of free tables took %0d cycles", took));
    if (cost_valid != '0) fail($sformatf("empty tables counted: %b", cost_valid));

    // the examples, with the RAM taken away at random
    foreach (table_mem[i]) table_mem[i] = $urandom;
    for (int k = 0; k < NumKinds; k++)
      foreach (tables[k][e]) table_mem[k * StepsPerKind + e] = tables[k][e];
    grant_percent = 70;
    cost_start = 1'b1;
    tick();
    cost_start = 1'b0;
    while (cost_busy) tick();
    for (int k = 0; k < NumKinds; k++)
      if (!cost_valid[k] || cost_fixed[k] != 13'(fixed[k]) || cost_count[k] != 6'(count[k]))
        fail($sformatf("kind %0d: valid %b fixed %0d count %0d, expected fixed %0d count %0d", k,
                       cost_valid[k], cost_fixed[k], cost_count[k], fixed[k], count[k]));
    $display("cost walk: fixed %p counts %p", cost_fixed, cost_count);
  endtask

  task automatic finish_test();
    $display("writes accepted %0d, refused %0d for no progress, %0d for the budget, %0d for the tables and %0d for the grant rule (%0d engine enables, %0d walks)",
             accepted, refused_progress, refused_budget, refused_table, refused_grant,
             refused_enable, walks);
    $display("fairness flags checked: %0d set, %0d clear, clamped quanta seen %0d", flags_seen,
             clear_seen, clamps_seen);
    if (test_name == "random" && (refused_progress == 0 || refused_grant == 0 ||
                                  refused_budget == 0 || refused_table == 0 || flags_seen == 0 ||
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
    glb_model.quantum_unit = 135;
    glb_model.budget_window = 65_536;
    glb_model.slice_min = 444;
    glb_model.release_allowance = 64;
    glb_model.port_stall = 16;
    for (int s = 0; s < NumSubch; s++) begin
      page_model[s] = '0;
      page_model[s].weight = 4;
      page_model[s].budget = 65_536;
      page_model[s].slice_max = 4096;
      page_model[s].mstr_ack_timeout = 64;
      page_model[s].release_timeout = 32;
      page_model[s].upd_ack_timeout = 200;
      page_model[s].upd_backoff = 32;
      page_model[s].response_window = 8;
      page_model[s].data_timeout = 32;
    end
    for (int k = 0; k < NumKinds; k++) begin
      summary_model.valid[k] = 1'b0;
      summary_model.fixed[k] = 0;
      summary_model.count[k] = 0;
    end
    drive_model();
    drive_summary();
    walk_busy = 1'b0;
    cost_start = 1'b0;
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
      "random": test_random(3000);
      "directed": test_directed();
      "cost": test_cost();
      "fairness": test_fairness();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
