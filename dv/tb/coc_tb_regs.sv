// Register map against the C header, and accesses that meet unit events

package coc_tb_regs_pkg;
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;
  import coc_tb_tests_pkg::*;
  import coc_tb_slices_pkg::*;
  import coc_tb_train_pkg::*;
  import coc_tb_track_pkg::*;
  import coc_tb_share_pkg::*;

  // The map as the header gives it
  import "DPI-C" function int coc_hdr_count();
  import "DPI-C" function string coc_hdr_name(input int index);
  import "DPI-C" function int coc_hdr_is_page(input int index);
  import "DPI-C" function int unsigned coc_hdr_addr(input int index, input int subch);
  import "DPI-C" function int unsigned coc_hdr_access(input int index);
  import "DPI-C" function int unsigned coc_hdr_wmask(input int index);
  import "DPI-C" function int unsigned coc_hdr_reset(input int index, input int subchs,
                                                     input int nibbles, input int ranks,
                                                     input int width);
  import "DPI-C" function int unsigned coc_hdr_readback(input int index, input int unsigned written,
                                                        input int ranks);
  import "DPI-C" function int coc_hdr_mapped(input int unsigned addr, input int subchs,
                                             input int nibbles, input int ranks);
  import "DPI-C" function int unsigned coc_hdr_page_addr(input int subch,
                                                         input int unsigned offset);
  import "DPI-C" function int unsigned coc_hdr_step_addr(input int kind, input int entry);
  import "DPI-C" function int unsigned coc_hdr_mr_addr(input int index);
  import "DPI-C" function int unsigned coc_hdr_shadow_addr(input int subch, input int rank,
                                                           input int nibble, input int slot);
  import "DPI-C" function int unsigned coc_hdr_value(input string name, output int found);

  class tb_regs_tests extends tb_share_tests;
    int unsigned checked;

    function new(virtual coc_tb_if bus, apb_driver driver, rd_center_model model,
                 int unsigned subchs, int unsigned nibbles, int unsigned ranks,
                 int unsigned width);
      super.new(bus, driver, model, subchs, nibbles, ranks, width);
    endfunction

    // One access, any answer recorded
    task reg_read(logic [15:0] addr, string what, output logic [31:0] data);
      bit error;
      apb.access(1'b0, addr, 32'h0, 4'h0, data, error);
      checked++;
      if (error) misses.push_back($sformatf("%s: pslverr on read of 0x%04h", what, addr));
    endtask

    task reg_write(logic [15:0] addr, logic [31:0] data, string what);
      logic [31:0] unused;
      bit error;
      apb.access(1'b1, addr, data, 4'hF, unused, error);
      checked++;
      if (error) misses.push_back($sformatf("%s: pslverr on write of 0x%08h to 0x%04h", what, data,
                                            addr));
    endtask

    task reg_expect(logic [15:0] addr, logic [31:0] expected, string what);
      logic [31:0] data;
      reg_read(addr, what, data);
      if (data !== expected)
        misses.push_back($sformatf("%s: read 0x%08h at 0x%04h, expected 0x%08h", what, data, addr,
                                   expected));
    endtask

    task expect_pslverr(logic [15:0] addr);
      logic [31:0] unused;
      bit error;
      apb.access(1'b0, addr, 32'h0, 4'h0, unused, error);
      checked++;
      if (!error) misses.push_back($sformatf("unmapped 0x%04h: no pslverr on read", addr));
      apb.access(1'b1, addr, 32'hFFFF_FFFF, 4'hF, unused, error);
      checked++;
      if (!error) misses.push_back($sformatf("unmapped 0x%04h: no pslverr on write", addr));
    endtask

    // A named constant of the header
    function logic [31:0] hdr(string name);
      int found;
      logic [31:0] value;
      value = coc_hdr_value(name, found);
      if (found == 0) tb_fail($sformatf("%s not in the header", name));
      return value;
    endfunction

    function logic [15:0] hdr_page(int unsigned subch, int unsigned offset);
      return 16'(coc_hdr_page_addr(int'(subch), offset));
    endfunction

    function logic [15:0] hdr_step(int unsigned kind, int unsigned entry);
      return 16'(coc_hdr_step_addr(int'(kind), int'(entry)));
    endfunction

    function logic [15:0] hdr_mr(int unsigned index);
      return 16'(coc_hdr_mr_addr(int'(index)));
    endfunction

    function logic [15:0] hdr_shadow(int unsigned subch, int unsigned rank, int unsigned nibble,
                                     int unsigned slot);
      return 16'(coc_hdr_shadow_addr(int'(subch), int'(rank), int'(nibble), int'(slot)));
    endfunction

    // A field of a word under the header's mask
    function int unsigned field(logic [31:0] word, string name);
      return int'((word & hdr({name, "_MASK"})) >> hdr({name, "_SHIFT"}));
    endfunction

    function logic [15:0] hdr_addr(int index, int unsigned subch);
      return 16'(coc_hdr_addr(index, int'(subch)));
    endfunction

    function logic [31:0] hdr_reset(int index);
      return coc_hdr_reset(index, int'(num_subch), int'(num_nibbles), int'(num_ranks),
                           int'(code_width));
    endfunction

    // Reset values as the interface specification's register tables give them, typed in
    // here so that the header and the design are both held to the document
    function bit spec_reset(string name, bit page, output logic [31:0] value);
      value = 32'h0;
      if (!page) begin
        case (name)
          "ID": value = 32'h434F_4331;
          "PARAMS": return 1'b0;
          "STATUS": value = 32'h3;
          "QUANTUM": value = 32'd135;
          "BUDGET_WINDOW": value = 32'd65536;
          "SLICE_MIN": value = 32'd444;
          "RELEASE_ALLOW": value = 32'd64;
          "PORT_STALL": value = 32'd16;
          "CTRL", "IRQ_SUMMARY": value = 32'h0;
          default: return 1'b0;
        endcase
        return 1'b1;
      end
      case (name)
        "WEIGHT": value = 32'd4;
        "BUDGET": value = 32'd65536;
        "SLICE_MAX": value = 32'd4096;
        "MSTR_TIMEOUT": value = {4'h0, 12'd32, 4'h0, 12'd64};
        "UPD_TIMEOUT": value = {8'd8, 8'd32, 4'h0, 12'd200};
        "RECOVER_TIME": value = 32'd64;
        "DATA_TIMEOUT": value = 32'd32;
        "TRACK_GAIN": value = {16'h0, 8'd2, 8'd16};
        "TRACK_CTRL": value = {16'd4096, 8'h0, 4'd1, 4'd1};
        "WR_DRIFT_GAIN": value = 32'd256;
        "HOST_VREF": value = 32'(1) << (code_width - 1);
        "STATUS": value = 32'h10;
        "CTRL", "JOB_INITIAL", "JOB_FIRMWARE", "JOB_PERIODIC", "PERIODIC_TIMER", "MSTR_CFG",
            "ERROR", "ERROR_INFO", "IRQ_ENABLE", "IRQ_STATUS", "FENCE_COUNT", "REFUSAL_COUNT",
            "UPDATE_COUNT", "JOB_COUNT", "MISSED_COUNT", "DROPPED_COUNT":
          value = 32'h0;
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    function string hdr_what(int index, int unsigned subch);
      if (coc_hdr_is_page(index) != 0)
        return $sformatf("subch %0d %s", subch, coc_hdr_name(index));
      return $sformatf("global %s", coc_hdr_name(index));
    endfunction

    function int find(string name, bit page);
      for (int i = 0; i < coc_hdr_count(); i++)
        if (coc_hdr_name(i) == name && (coc_hdr_is_page(i) != 0) == page) return i;
      tb_fail($sformatf("register %s not in the header", name));
      return -1;
    endfunction

    // An access set up inside the reset, then one set up in the first cycle after it
    task reset_entry();
      logic [31:0] data;
      bit error;
      int unsigned words;
      longint unsigned start;
      int status_index;
      words = num_subch * num_ranks * num_nibbles;
      if (words < 256) words = 256;
      status_index = find("STATUS", 1'b0);

      apb.idle();
      vif.rst_n <= 1'b0;
      wait_cycles(3);
      fork
        apb.access(1'b0, hdr_addr(find("ID", 1'b0), 0), 32'h0, 4'h0, data, error);
        begin
          wait_cycles(4);
          vif.rst_n <= 1'b1;
        end
      join
      checked++;
      if (error || data !== hdr_reset(find("ID", 1'b0)))
        misses.push_back($sformatf("read set up in reset: 0x%08h, error %0d", data, error));

      apb.idle();
      vif.rst_n <= 1'b0;
      wait_cycles(5);
      vif.rst_n <= 1'b1;
      wait_cycles(2);
      start = monitor.cycle;
      apb.access(1'b0, hdr_addr(status_index, 0), 32'h0, 4'h0, data, error);
      checked++;
      $display("first access after reset: ready %0d cycles after its setup, longest sweep %0d words",
               monitor.cycle - start, words);
      if (error || data !== hdr_reset(status_index))
        misses.push_back($sformatf("read in the first cycle after reset: 0x%08h, error %0d", data,
                                   error));
      if (monitor.cycle - start > longint'(words) + 6)
        misses.push_back($sformatf("first access after reset took %0d cycles, sweep is %0d words",
                                   monitor.cycle - start, words));
    endtask

    task test_regs_header();
      int unsigned last;
      logic [31:0] data;
      logic [31:0] pattern[2];
      int unsigned pages[$];
      logic [15:0] probes[$];
      int error_index;
      logic [31:0] submit_dropped;
      logic [31:0] irq_error;
      int unsigned mr_entries;
      int unsigned step_kinds;
      int unsigned step_entries;
      int irq_status_index;
      int irq_enable_index;
      int status_index;
      int summary_index;

      monitor.cycle_budget = monitor.cycle + 400000;
      checked = 0;
      last = num_subch - 1;
      pages = '{0};
      if (last != 0) pages.push_back(last);
      pattern = '{32'h5555_5555, 32'hAAAA_AAAA};
      error_index = find("ERROR", 1'b1);
      irq_status_index = find("IRQ_STATUS", 1'b1);
      irq_enable_index = find("IRQ_ENABLE", 1'b1);
      status_index = find("STATUS", 1'b1);
      summary_index = find("IRQ_SUMMARY", 1'b0);
      submit_dropped = hdr("COC_ERROR_SUBMIT_DROPPED_MASK");
      irq_error = hdr("COC_IRQ_ERROR_MASK");
      mr_entries = hdr("COC_MR_ENTRIES");
      step_kinds = hdr("COC_STEP_KINDS");
      step_entries = hdr("COC_STEP_ENTRIES_PER_KIND");

      reset_entry();
      if ({vif.fenced, vif.busy, vif.trained, vif.tracking, vif.irq} !== '0)
        misses.push_back("a status output is high after reset");

      // the header's reset values against the specification's, then every page
      for (int i = 0; i < coc_hdr_count(); i++) begin
        logic [31:0] value;
        checked++;
        if (!spec_reset(coc_hdr_name(i), coc_hdr_is_page(i) != 0, value)) begin
          if (coc_hdr_name(i) != "PARAMS")
            misses.push_back($sformatf("%s: no reset value typed from the specification",
                                       hdr_what(i, 0)));
        end else if (hdr_reset(i) !== value) begin
          misses.push_back($sformatf("%s: header reset 0x%08h, specification 0x%08h",
                                     hdr_what(i, 0), hdr_reset(i), value));
        end
      end
      for (int i = 0; i < coc_hdr_count(); i++) begin
        if (coc_hdr_is_page(i) != 0) begin
          for (int unsigned s = 0; s < num_subch; s++)
            reg_expect(hdr_addr(i, s), hdr_reset(i), hdr_what(i, s));
        end else begin
          reg_expect(hdr_addr(i, 0), hdr_reset(i), hdr_what(i, 0));
        end
      end

      // read-only registers ignore writes, write-one-to-clear bits are never set by a write
      for (int i = 0; i < coc_hdr_count(); i++) begin
        if (coc_hdr_access(i) != hdr("COC_ACCESS_RO") && coc_hdr_access(i) != hdr("COC_ACCESS_W1C"))
          continue;
        foreach (pages[p]) begin
          if (coc_hdr_is_page(i) == 0 && p != 0) continue;
          reg_write(hdr_addr(i, pages[p]), 32'hFFFF_FFFF, hdr_what(i, pages[p]));
          reg_expect(hdr_addr(i, pages[p]), hdr_reset(i), hdr_what(i, pages[p]));
        end
      end

      // read-write registers, with the header's clamps and rank mask, then back to reset
      for (int i = 0; i < coc_hdr_count(); i++) begin
        if (coc_hdr_access(i) != hdr("COC_ACCESS_RW")) continue;
        foreach (pages[p]) begin
          if (coc_hdr_is_page(i) == 0 && p != 0) continue;
          foreach (pattern[k]) begin
            reg_write(hdr_addr(i, pages[p]), pattern[k], hdr_what(i, pages[p]));
            reg_expect(hdr_addr(i, pages[p]), coc_hdr_readback(i, pattern[k], int'(num_ranks)),
                       $sformatf("%s after 0x%08h", hdr_what(i, pages[p]), pattern[k]));
          end
          reg_write(hdr_addr(i, pages[p]), hdr_reset(i), hdr_what(i, pages[p]));
          reg_expect(hdr_addr(i, pages[p]), hdr_reset(i), hdr_what(i, pages[p]));
        end
      end

      // a write with partial strobes is refused and changes nothing
      begin
        logic [31:0] unused;
        bit error;
        int index;
        index = find("WEIGHT", 1'b1);
        apb.access(1'b1, hdr_addr(index, 0), 32'h0000_00FF, 4'h1, unused, error);
        checked++;
        if (!error) misses.push_back("no pslverr on a partial-strobe write");
        reg_expect(hdr_addr(index, 0), hdr_reset(index), "WEIGHT after a partial-strobe write");
      end

      // The periodic writes above submitted three jobs. The first became the page's
      // job and two wait, so a fourth is dropped and sets submit-dropped in that page only.
      foreach (pages[p]) begin
        reg_read(hdr_addr(status_index, pages[p]), "page STATUS", data);
        if (field(data, "COC_STATUS_PERIODIC_LEVEL") != hdr("COC_QUEUE_DEPTH") ||
            field(data, "COC_STATUS_BUSY") != 1)
          misses.push_back($sformatf("subch %0d: STATUS 0x%08h after three submits", pages[p],
                                     data));
        if (vif.busy[pages[p]] !== 1'b1 || vif.fenced[pages[p]] !== 1'b0)
          misses.push_back($sformatf("subch %0d: busy_o or fenced_o disagrees with STATUS",
                                     pages[p]));
        reg_expect(hdr_addr(error_index, pages[p]), 32'h0,
                   $sformatf("subch %0d ERROR before a dropped submit", pages[p]));
        reg_write(hdr_addr(find("JOB_PERIODIC", 1'b1), pages[p]), 32'h0, "JOB_PERIODIC");
        reg_expect(hdr_addr(error_index, pages[p]), submit_dropped,
                   $sformatf("subch %0d ERROR after a dropped submit", pages[p]));
        reg_expect(hdr_addr(irq_status_index, pages[p]), irq_error,
                   $sformatf("subch %0d IRQ_STATUS after a dropped submit", pages[p]));
      end
      for (int unsigned s = 1; s + 1 < num_subch; s++)
        reg_expect(hdr_addr(error_index, s), 32'h0, $sformatf("subch %0d ERROR, untouched", s));

      // write one to clear, and the level interrupt that follows it
      foreach (pages[p]) begin
        int unsigned s;
        s = pages[p];
        reg_write(hdr_addr(irq_enable_index, s), irq_error, "IRQ_ENABLE");
        tick();
        if (vif.irq[s] !== 1'b1) misses.push_back($sformatf("subch %0d: irq_o low", s));
        reg_read(hdr_addr(summary_index, 0), "IRQ_SUMMARY", data);
        if (data[s] !== 1'b1) misses.push_back($sformatf("IRQ_SUMMARY bit %0d clear", s));
        reg_write(hdr_addr(error_index, s), 32'h0, "ERROR");
        reg_expect(hdr_addr(error_index, s), submit_dropped, "ERROR after writing zero");
        reg_write(hdr_addr(error_index, s), submit_dropped, "ERROR");
        reg_expect(hdr_addr(error_index, s), 32'h0, "ERROR after writing one");
        reg_expect(hdr_addr(irq_status_index, s), irq_error, "IRQ_STATUS after clearing ERROR");
        reg_write(hdr_addr(irq_status_index, s), irq_error, "IRQ_STATUS");
        reg_expect(hdr_addr(irq_status_index, s), 32'h0, "IRQ_STATUS after writing one");
        tick();
        if (vif.irq[s] !== 1'b0) misses.push_back($sformatf("subch %0d: irq_o high", s));
        reg_write(hdr_addr(irq_enable_index, s), 32'h0, "IRQ_ENABLE");
      end
      reg_expect(hdr_addr(summary_index, 0), 32'h0, "IRQ_SUMMARY after the clears");

      // write-only submits read zero and fill their queues
      foreach (pages[p]) begin
        reg_write(hdr_addr(find("JOB_INITIAL", 1'b1), pages[p]), 32'h0, "JOB_INITIAL");
        reg_write(hdr_addr(find("JOB_FIRMWARE", 1'b1), pages[p]), 32'h0, "JOB_FIRMWARE");
        reg_expect(hdr_addr(find("JOB_INITIAL", 1'b1), pages[p]), 32'h0, "JOB_INITIAL read");
        reg_expect(hdr_addr(find("JOB_FIRMWARE", 1'b1), pages[p]), 32'h0, "JOB_FIRMWARE read");
        reg_read(hdr_addr(status_index, pages[p]), "page STATUS", data);
        if (field(data, "COC_STATUS_INITIAL_LEVEL") != 1 ||
            field(data, "COC_STATUS_FIRMWARE_LEVEL") != 1)
          misses.push_back($sformatf("subch %0d: queue levels 0x%08h after one submit each",
                                     pages[p], data));
      end

      // tables after the initialization sweep, and the mode-register table read back
      for (int unsigned k = 0; k < step_kinds; k += step_kinds - 1) begin
        for (int unsigned e = 0; e < step_entries; e += step_entries - 1) begin
          reg_expect(hdr_step(k, e), 32'h0, $sformatf("step %0d.%0d low", k, e));
          reg_expect(hdr_step(k, e) + 16'd4, 32'h0, $sformatf("step %0d.%0d high", k, e));
        end
      end
      for (int unsigned i = 0; i < mr_entries; i += mr_entries - 1) begin
        reg_expect(hdr_mr(i), 32'h0, $sformatf("MR entry %0d", i));
        reg_write(hdr_mr(i), 32'hFFFF_FFFF, "MR entry");
        reg_expect(hdr_mr(i), hdr("COC_MR_ADDR_MASK") | hdr("COC_MR_DATA_MASK"),
                   $sformatf("MR entry %0d written", i));
        reg_write(hdr_mr(i), 32'h0, "MR entry");
      end
      reg_expect(hdr_shadow(0, 0, 0, 0), 32'h0, "shadow readback after reset");
      reg_expect(hdr_shadow(last, num_ranks - 1, num_nibbles - 1, hdr("COC_SHADOW_SLOTS") - 1),
                 32'h0, "shadow readback after reset");

      // every address the header leaves out answers pslverr
      for (int unsigned offset = 0; offset < hdr("COC_GLB_SIZE"); offset += 4) begin
        probes.push_back(16'(offset));
        foreach (pages[p]) probes.push_back(hdr_page(pages[p], offset));
      end
      probes.push_back(hdr_page(MaxSubch, 0));
      probes.push_back(hdr_page(num_subch, 0));
      probes.push_back(16'(hdr("COC_STEP_END")));
      probes.push_back(16'(hdr("COC_MR_END")));
      probes.push_back(16'(hdr("COC_MR_END")) + 16'h0F7C);
      probes.push_back(16'(hdr("COC_SHADOW_BASE")) - 16'd4);
      probes.push_back(hdr_shadow(0, 0, 0, hdr("COC_SHADOW_SLOTS")));
      probes.push_back(hdr_shadow(0, 0, 0, 15));
      probes.push_back(hdr_shadow(0, 0, 15, 0));
      probes.push_back(hdr_shadow(0, 0, num_nibbles, 0));
      if (num_ranks < MaxRanks) probes.push_back(hdr_shadow(0, num_ranks, 0, 0));
      if (num_subch < MaxSubch) probes.push_back(hdr_shadow(num_subch, 0, 0, 0));
      foreach (probes[i]) begin
        if (coc_hdr_mapped(32'(probes[i]), int'(num_subch), int'(num_nibbles),
                           int'(num_ranks)) == 0)
          expect_pslverr(probes[i]);
      end

      // the shadow window is read-only
      begin
        logic [31:0] unused;
        bit error;
        apb.access(1'b1, hdr_shadow(0, 0, 0, 0), 32'h1, 4'hF, unused, error);
        checked++;
        if (!error) misses.push_back("no pslverr on a shadow write");
      end

      $display("%0d register accesses checked against the header", checked);
      report_misses("register map against the header");
    endtask

    // Periodic misses of one page, modelled cycle by cycle against its write-one-to-clear
    // registers. The misses come every meet_period cycles once the periodic queue is full,
    // so after the first one is seen on irq_o every later one is known in advance.
    bit meet_on;
    int unsigned meet_subch;
    int unsigned meet_period;
    longint meet_phase;
    bit meet_error;
    bit meet_irq;
    int unsigned meet_count;
    bit meet_count_known;
    int unsigned error_meetings;
    int unsigned irq_meetings;
    int unsigned meet_reads;
    string meet_issue;
    longint read_cycle;
    logic [31:0] read_data;

    // Cost of the costliest piece of every table the testbench wrote, at a data timeout
    function longint tables_work(longint data_timeout);
      longint worst;
      worst = 0;
      foreach (table_image[kind]) begin
        logic [63:0] entries[];
        int unsigned count;
        longint work;
        count = 0;
        while (table_image[kind].exists(count)) begin
          count++;
          if (table_image[kind][count - 1][63:60] == 4'd0) break;
        end
        if (count <= 1) continue;
        entries = new[count];
        for (int unsigned e = 0; e < count; e++) entries[e] = table_image[kind][e];
        work = table_work(entries, kind, num_nibbles, data_timeout);
        if (work > worst) worst = work;
      end
      return worst;
    endfunction

    // The engine enable with the settings raised into the setting rules first: SLICE_MIN
    // to the costliest piece of the tables at each enabled page's data timeout, then each
    // page's slice maximum, the quantum unit and each budget where the rules ask for more.
    // Nothing is lowered. Where the design still refuses, SLICE_MIN is raised by a quarter
    // and the enable tried again, because the cost model covers the read-centering table
    // best and the design's rule is the one that decides.
    virtual task enable_engine();
      share_settings_t cfg;
      logic [31:0] data;
      logic [31:0] unused;
      longint floor;
      bit error;
      floor = 0;
      for (int attempt = 0; attempt < 12; attempt++) begin
        read_settings(cfg);
        for (int s = 0; s < num_subch; s++) begin
          if (!cfg.enable[s]) continue;
          read_field(s, PageDataTimeout, data);
          cfg.work_max[s] = tables_work(longint'(data[15:0]));
          if (cfg.work_max[s] > floor) floor = cfg.work_max[s];
        end
        fit_settings(cfg, floor);
        apb.access(1'b1, GlbCtrl, 32'h1, 4'hF, unused, error);
        if (!error) return;
        $display("engine enable refused at SLICE_MIN %0d (%s), raising it", cfg.slice_min,
                 refused_rules_issue(cfg, num_subch));
        floor = longint'(cfg.slice_min) + longint'(cfg.slice_min) / 4 + 8;
      end
      tb_fail("engine enable refused after raising SLICE_MIN twelve times");
    endtask

    task fit_settings(ref share_settings_t cfg, input longint work);
      if (longint'(cfg.slice_min) < work) begin
        cfg.slice_min = int'(work);
        apb.write(GlbSliceMin, cfg.slice_min);
      end
      for (int s = 0; s < num_subch; s++) begin
        longint need;
        if (!cfg.enable[s] || cfg.weight[s] == 0) continue;
        need = longint'(cfg.ack_timeout[s]) + cfg.slice_min + overrun_of(cfg);
        if (slice_max_of(cfg, s) < need && need <= longint'(SliceMaxCycles) - overrun_of(cfg)) begin
          cfg.slice_max[s] = int'(need);
          apb.write(page_addr(s, PageSliceMax), cfg.slice_max[s]);
        end
        if (longint'(cfg.weight[s]) * cfg.quantum_unit < need && slice_max_of(cfg, s) >= need) begin
          cfg.quantum_unit = int'((need + cfg.weight[s] - 1) / cfg.weight[s]);
          apb.write(GlbQuantum, cfg.quantum_unit);
        end
      end
      for (int s = 0; s < num_subch; s++) begin
        longint need;
        if (!cfg.enable[s]) continue;
        need = budget_reserve_of(cfg, s) + cfg.ack_timeout[s] + cfg.slice_min;
        if (longint'(cfg.budget[s]) < need) begin
          cfg.budget[s] = int'(need);
          apb.write(page_addr(s, PageBudget), cfg.budget[s]);
        end
      end
    endtask

    // The model runs one cycle behind the bus, because an access acts in its decision
    // cycle, the cycle before pready_o rises
    task meet_monitor();
      longint cycle;
      bit irq_seen[3];
      bit irq_clear_q;
      cycle = 0;
      irq_seen = '{1'b0, 1'b0, 1'b0};
      irq_clear_q = 1'b0;
      forever begin
        bit decided;
        bit error_clear;
        bit irq_clear;
        bit miss;
        @(posedge vif.clk);
        #1;
        cycle++;
        decided = apb.vif.psel && apb.vif.penable && apb.vif.pready;
        if (decided && !apb.vif.pwrite) begin
          read_cycle = cycle;
          read_data = apb.vif.prdata;
        end
        irq_seen[2] = irq_seen[1];
        irq_seen[1] = irq_seen[0];
        irq_seen[0] = vif.irq[meet_subch];
        if (!meet_on) begin
          meet_phase = -1;
          irq_clear_q = 1'b0;
          continue;
        end

        // events of the decision cycle, cycle - 1
        error_clear = decided && apb.vif.pwrite &&
                      apb.vif.paddr == page_addr(meet_subch, PageError) && apb.vif.pwdata[17];
        irq_clear = decided && apb.vif.pwrite &&
                    apb.vif.paddr == page_addr(meet_subch, PageIrqStatus) && apb.vif.pwdata[2];

        // the first miss seen after a quiet cycle sets the phase
        if (meet_phase < 0 && irq_seen[1] && !irq_seen[2] && !irq_clear_q) begin
          meet_phase = (cycle - 2) % meet_period;
          meet_error = 1'b1;
          meet_irq = 1'b1;
        end
        if (meet_phase >= 0) begin
          if (irq_seen[1] != meet_irq && meet_issue == "")
            meet_issue = $sformatf("cycle %0d: irq_o %0d, IRQ_STATUS.error model %0d", cycle - 1,
                                   irq_seen[1], meet_irq);
          if (decided && !apb.vif.pwrite &&
              apb.vif.paddr == page_addr(meet_subch, PageError)) begin
            meet_reads++;
            if (apb.vif.prdata[17] != meet_error && meet_issue == "")
              meet_issue = $sformatf("cycle %0d: ERROR read 0x%05h, periodic_missed model %0d",
                                     cycle - 1, apb.vif.prdata[17:0], meet_error);
          end
          if (decided && !apb.vif.pwrite &&
              apb.vif.paddr == page_addr(meet_subch, PageMissedCount)) begin
            if (meet_count_known && apb.vif.prdata[15:0] != 16'(meet_count) && meet_issue == "")
              meet_issue = $sformatf("cycle %0d: MISSED_COUNT %0d, model %0d", cycle - 1,
                                     apb.vif.prdata[15:0], meet_count);
            meet_count = apb.vif.prdata[15:0];
            meet_count_known = 1'b1;
          end

          // the cycle after: the event wins over a clear of the same bit
          miss = (cycle - 1 - meet_phase) % meet_period == 0;
          if (miss && error_clear) error_meetings++;
          if (miss && irq_clear) irq_meetings++;
          meet_error = (meet_error && !error_clear) || miss;
          meet_irq = (meet_irq && !irq_clear) || miss;
          if (miss && meet_count < 16'hFFFF) meet_count++;
        end
        irq_clear_q = irq_clear;
      end
    endtask

    // Submits until a queue holds two jobs, then one more, which must be dropped and flagged
    task fill_queue(int unsigned subch, logic [15:0] offset, int unsigned level_bit,
                    string what);
      logic [31:0] data;
      int unsigned submits;
      submits = 0;
      do begin
        if (submits == 3)
          tb_fail($sformatf("%s queue level %0d after three submits", what,
                            data[level_bit+:2]));
        apb.write(page_addr(subch, offset), {20'h0, 4'h1, 1'b0, 7'(1 << KIND_RD_CENTER)});
        submits++;
        read_field(subch, PageError, data);
        if (data[17:0] != 0)
          tb_fail($sformatf("%s submit %0d: ERROR 0x%05h before the queue is full", what,
                            submits, data[17:0]));
        read_field(subch, PageStatus, data);
      end while (data[level_bit+:2] != 2'd2);

      apb.write(page_addr(subch, offset), {20'h0, 4'h1, 1'b0, 7'(1 << KIND_RD_CENTER)});
      read_field(subch, PageStatus, data);
      if (data[level_bit+:2] != 2'd2)
        tb_fail($sformatf("%s queue level %0d after a submit to the full queue", what,
                          data[level_bit+:2]));
      read_field(subch, PageError, data);
      if (data[17:0] != 18'h10000)
        tb_fail($sformatf("%s: ERROR 0x%05h after a submit to the full queue, expected submit_dropped alone",
                          what, data[17:0]));
      read_field(subch, PageIrqStatus, data);
      if (data[3:0] != 4'h4)
        tb_fail($sformatf("%s: IRQ_STATUS 0x%0h after a submit to the full queue, expected error alone",
                          what, data[3:0]));
      apb.write(page_addr(subch, PageError), 32'h0001_0000);
      apb.write(page_addr(subch, PageIrqStatus), 32'h4);
      apb.check(page_addr(subch, PageError), 32'h0003_FFFF, 32'h0, $sformatf("%s: ERROR cleared", what));
      $display("%s queue full after %0d submits, the next one dropped and flagged", what, submits);
    endtask

    // Full queues with the engine off: a dropped submit, periodic misses meeting
    // write-one-to-clear accesses on the same bit, and MISSED_COUNT up to saturation
    task test_queue_full();
      logic [31:0] data;
      longint first_cycle;
      int unsigned first_count;
      int unsigned victim;
      monitor.cycle_budget = 200000;
      choose_addresses();
      victim = pick_victim();
      focus = victim;
      start_run(0);
      program_tables(DLY_RD_DQ);
      for (int s = 0; s < num_subch; s++) apb.write(page_addr(s, PageCtrl), s == victim ? 32'h1 : 32'h0);

      fill_queue(victim, PageJobInitial, 8, "initial");
      fill_queue(victim, PageJobFirmware, 10, "firmware");
      fill_queue(victim, PageJobPeriodic, 12, "periodic");

      // a miss every 29 cycles, prime to the length of the access loop below
      meet_subch = victim;
      meet_period = 29;
      meet_count_known = 1'b0;
      error_meetings = 0;
      irq_meetings = 0;
      meet_reads = 0;
      meet_issue = "";
      meet_phase = -1;
      apb.write(page_addr(victim, PageIrqEnable), 32'h4);
      meet_on = 1'b1;
      apb.write(page_addr(victim, PagePeriodicTimer), meet_period);
      ticks(4 * meet_period);
      for (int i = 0; i < 6 * meet_period; i++) begin
        apb.write(page_addr(victim, PageError), 32'h0002_0000);
        read_field(victim, PageError, data);
        apb.write(page_addr(victim, PageIrqStatus), 32'h4);
        read_field(victim, PageMissedCount, data);
      end
      meet_on = 1'b0;
      if (meet_issue != "") tb_fail(meet_issue);
      if (!meet_count_known || meet_reads == 0) tb_fail("no ERROR or MISSED_COUNT read modelled");
      if (error_meetings < 2 || irq_meetings < 2)
        tb_fail($sformatf("a clear met a miss %0d times on ERROR and %0d times on IRQ_STATUS, expected two each",
                          error_meetings, irq_meetings));
      $display("clears met misses %0d times on ERROR and %0d times on IRQ_STATUS, %0d ERROR reads as modelled",
               error_meetings, irq_meetings, meet_reads);
      read_field(victim, PageStatus, data);
      if (data[13:8] != 6'b10_10_10)
        tb_fail($sformatf("STATUS 0x%08h, expected every queue full", data));

      // a miss every cycle: the count follows the cycles exactly, then saturates
      apb.write(page_addr(victim, PagePeriodicTimer), 32'd1);
      ticks(16);
      read_field(victim, PageMissedCount, data);
      first_cycle = read_cycle;
      first_count = data[15:0];
      ticks(200);
      read_field(victim, PageMissedCount, data);
      if (first_count + (read_cycle - first_cycle) < 32'hFFFF &&
          data[15:0] != 16'(first_count + (read_cycle - first_cycle)))
        tb_fail($sformatf("MISSED_COUNT %0d, then %0d after %0d cycles of one miss each",
                          first_count, data[15:0], read_cycle - first_cycle));
      ticks(16'hFFFF - data[15:0] + 64);
      apb.check(page_addr(victim, PageMissedCount), 32'hFFFF, 32'hFFFF, "MISSED_COUNT saturated");
      ticks(1000);
      apb.check(page_addr(victim, PageMissedCount), 32'hFFFF, 32'hFFFF,
                "MISSED_COUNT held at saturation");
      apb.check(page_addr(victim, PageError), 32'h0003_FFFF, 32'h0002_0000,
                "ERROR after the misses");
      apb.write(page_addr(victim, PagePeriodicTimer), 32'd0);
      for (int s = 0; s < num_subch; s++)
        if (s != victim) begin
          apb.check(page_addr(s, PageMissedCount), 32'hFFFF, 32'h0,
                    $sformatf("subch %0d MISSED_COUNT", s));
          apb.check(page_addr(s, PageError), 32'h0003_FFFF, 32'h0, $sformatf("subch %0d ERROR", s));
        end
      $display("MISSED_COUNT saturated at 65535 and held there");
    endtask

    // One failing job whose read data never comes, so it ends by a data timeout after its
    // epilogue. With a delay given, the controller raises its PHY-update acknowledge for
    // one cycle with no request, that many cycles after a reference command: the first
    // read, or with at_exit the exit MRW of the epilogue. Cycles are counted from the
    // reference command, the exit MRW when nothing is raised.
    task timeout_attempt(int delay, bit at_exit, output int irq_at, output int fault_at,
                         output logic [31:0] error, output logic [31:0] info);
      longint reference;
      longint start;
      bit ack_q;
      apb.write(page_addr(focus, PageError), 32'h0003_FFFF);
      apb.write(page_addr(focus, PageIrqStatus), 32'hF);
      if (delay < 0) fences.predict(focus, ERR_DATA_TIMEOUT, REF_MSTR_ACK_FALL, 0);
      else fences.predict(focus, ERR_ACK_UNEXPECTED, REF_UPD_ACK_RISE, 0);
      submit(focus, MaxRanks'(1));
      start = now;
      reference = -1;
      irq_at = -1;
      fault_at = -1;
      ack_q = 1'b0;
      while (!vif.fenced[focus] || irq_at < 0) begin
        upd_mc[focus].mode = MC_GOOD;
        if (vif.cmd_valid && vif.cmd_ready && vif.cmd.subch == focus && reference < 0 &&
            ((at_exit || delay < 0) ? (vif.cmd.kind == CMD_MRW &&
                                       vif.cmd.mr_addr == rtm_address && vif.cmd.mr_data == 8'h00)
                                    : vif.cmd.kind == CMD_RD))
          reference = now;
        if (reference >= 0 && delay >= 0 && now == reference + delay) begin
          upd_mc[focus].chaos_pct = 100;
          upd_mc[focus].mode = MC_CHAOS;
        end
        if (reference >= 0) begin
          if (vif.irq[focus] && irq_at < 0) irq_at = int'(now - reference);
          if (vif.phyupd_ack[focus] && !ack_q && fault_at < 0) fault_at = int'(now - reference);
        end else if (vif.fenced[focus]) begin
          tb_fail("fenced before the reference command");
        end
        ack_q = vif.phyupd_ack[focus];
        tick();
        if (now - start > 30000) tb_fail("job neither failed nor met its fault");
      end
      upd_mc[focus].mode = MC_GOOD;
      read_field(focus, PageError, error);
      read_field(focus, PageErrorInfo, info);

      // recovery, and the cleanup window of a lost one
      apb.write(page_addr(focus, PageError), 32'h0003_FFFF);
      apb.write(page_addr(focus, PageIrqStatus), 32'hF);
      recover(focus);
      wait_clean(MaxSubch'(1 << focus), 20000);
    endtask

    // A data timeout reported by the sequencer at the end of its slice, and a PHY-update
    // acknowledge with no request reported by the handshake unit, brought into one cycle.
    // The sequencer does not watch the update handshake, so its report stands. Both are
    // timed on irq_o from the exit MRW of the epilogue, and the ERROR_INFO rule decides
    // which record a page keeps.
    task test_error_info_both();
      logic [31:0] error;
      logic [31:0] info;
      logic [17:0] sequencer_info;
      logic [17:0] handshake_info;
      int irq_at;
      int fault_at;
      int report_at;
      int fence_latency;
      int meetings;
      int unsigned victim;
      monitor.cycle_budget = 400000;
      begin_victim_run(100, 100, victim);
      make_plain_eyes(victim);
      program_tables(DLY_RD_DQ);
      plants[victim].read_latency = 1000000;
      mstr_mc[victim].release_min = 2;
      mstr_mc[victim].release_max = 2;
      apb.write(page_addr(victim, PageIrqEnable), 32'h5);
      enable_one_page(victim, 4096, 64, 16);
      sequencer_info = '0;
      sequencer_info[3:0] = 4'(ERR_DATA_TIMEOUT);
      sequencer_info[6:4] = 3'(KIND_RD_CENTER);
      handshake_info = 18'(ERR_ACK_UNEXPECTED);

      // the sequencer's report alone, until two runs agree on its time after the exit MRW
      report_at = -1;
      for (int run = 0; run < 4; run++) begin
        timeout_attempt(-1, 1'b1, irq_at, fault_at, error, info);
        if (error[17:0] != 18'(1 << ERR_DATA_TIMEOUT) || info[9:0] != sequencer_info[9:0])
          tb_fail($sformatf("data timeout: ERROR 0x%05h ERROR_INFO 0x%05h", error[17:0],
                            info[17:0]));
        if (irq_at == report_at) break;
        report_at = irq_at;
        if (run == 3) tb_fail("the sequencer's report does not repeat");
      end
      $display("data timeout reported %0d cycles after the exit MRW", report_at);

      // the handshake's report alone, from a fault in the middle of the sweep
      timeout_attempt(10, 1'b0, irq_at, fault_at, error, info);
      if (fault_at < 0 || !error[ERR_ACK_UNEXPECTED] || info[17:0] != handshake_info)
        tb_fail($sformatf("fault at %0d: ERROR 0x%05h ERROR_INFO 0x%05h", fault_at, error[17:0],
                          info[17:0]));
      fence_latency = irq_at - fault_at;
      $display("unexpected update acknowledge reported %0d cycles after it", fence_latency);

      // faults after the exit MRW that put the handshake's report just before, at and
      // just after the sequencer's, while the PHY-master acknowledge is still high
      meetings = 0;
      for (int delay = report_at - fence_latency - 4; delay <= report_at - fence_latency;
           delay++) begin
        int handshake_at;
        if (delay < 0) continue;
        timeout_attempt(delay, 1'b1, irq_at, fault_at, error, info);
        handshake_at = fault_at + fence_latency;
        $display("fault %0d after the exit MRW: acknowledge at %0d, first report at %0d, ERROR 0x%05h ERROR_INFO 0x%05h",
                 delay, fault_at, irq_at, error[17:0], info[17:0]);
        if (fault_at < 0 || !error[ERR_ACK_UNEXPECTED])
          tb_fail("the unexpected acknowledge was not reported");
        if (handshake_at < report_at) begin
          if (info[17:0] != handshake_info || irq_at != handshake_at)
            tb_fail($sformatf("handshake first: ERROR_INFO 0x%05h, first report at %0d",
                              info[17:0], irq_at));
        end else if (handshake_at == report_at) begin
          if (!error[ERR_DATA_TIMEOUT] || info[9:0] != sequencer_info[9:0] || irq_at != report_at)
            tb_fail($sformatf("both in one cycle: ERROR 0x%05h ERROR_INFO 0x%05h, the sequencer's record must win",
                              error[17:0], info[17:0]));
          meetings++;
        end else begin
          if (!error[ERR_DATA_TIMEOUT] || info[9:0] != sequencer_info[9:0] || irq_at != report_at)
            tb_fail($sformatf("sequencer first: ERROR 0x%05h ERROR_INFO 0x%05h, first report at %0d",
                              error[17:0], info[17:0], irq_at));
        end
      end
      if (meetings == 0) tb_fail("no fault met the sequencer's report in one cycle");
      if (num_subch > 1) check_untouched((victim + 1) % num_subch, 0);
      $display("the two reports met in one cycle %0d times, the sequencer's record kept", meetings);
    endtask

    // DATA_TIMEOUT 0 acts as 1 for an MRR as for a read. The PHY returns every burst one
    // cycle after its command transfers: a read centering job with one burst a step and
    // then a write-drift job both complete, with nothing fenced.
    task test_mrr_timeout_zero();
      logic [31:0] data;
      int unsigned victim;
      monitor.cycle_budget = 400000;
      choose_addresses();
      setup.bursts = 1;
      tlm.set_sweep(setup.pattern, setup.threshold, setup.bursts, setup.hyst);
      set_backpressure(100, 100);
      victim = pick_victim();
      focus = victim;
      start_run(0);
      // a latency of 0 returns the burst in the cycle after the command transfers
      plants[victim].read_latency = 0;
      make_plain_eyes(victim);
      program_tables(DLY_RD_DQ);
      program_drift_table();
      apb.write(page_addr(victim, PageIrqEnable), 32'h2);
      enable_one_page(victim, 4096, 0, 16);
      apb.check(page_addr(victim, PageDataTimeout), 32'h0000_FFFF, 32'h0, "DATA_TIMEOUT");

      tlm.job_begin(victim);
      submit(victim, MaxRanks'((1 << num_ranks) - 1));
      wait_job_count(victim, 1, "read centering");
      for (int r = 0; r < num_ranks; r++) check_commits(victim, r, '0);
      submit_kinds(victim, NumKinds'(1 << KIND_WR_DRIFT), MaxRanks'((1 << num_ranks) - 1));
      wait_job_count(victim, 2, "write drift");
      read_field(victim, PageError, data);
      if (data[17:0] != 0) tb_fail($sformatf("ERROR 0x%05h after the jobs", data[17:0]));
      read_field(victim, PageStatus, data);
      if (data[StFenced] || data[StDirty] || data[StBusy] || !data[StTrained])
        tb_fail($sformatf("STATUS 0x%08h after the jobs", data));
      report_misses("read centering at DATA_TIMEOUT 0");
    endtask

    task wait_job_count(int unsigned subch, int unsigned count, string what);
      logic [31:0] data;
      longint start;
      start = now;
      do begin
        ticks(64);
        read_field(subch, PageJobCount, data);
        if (vif.fenced[subch]) begin
          read_field(subch, PageError, data);
          tb_fail($sformatf("%s job: page fenced, ERROR 0x%05h", what, data[17:0]));
        end
        if (now - start > 200000) tb_fail($sformatf("%s job not done in 200000 cycles", what));
      end while (data[15:0] < count);
    endtask

    // A command stalled by the PHY when the acknowledge falls is withdrawn without a
    // transfer, and a fresh job after recovery trains as usual
    task test_cmd_withdrawn();
      logic [31:0] data;
      longint start;
      int unsigned victim;
      cmd_t held;
      monitor.cycle_budget = 300000;
      begin_victim_run(100, 100, victim);
      make_plain_eyes(victim);
      program_tables(DLY_RD_DQ);
      enable_one_page(victim, 1024, 128, 16);

      // stall the port under a command of the job, then drop the acknowledge
      submit(victim, MaxRanks'(1));
      start = now;
      while (!(vif.cmd_valid && vif.cmd.subch == victim && vif.cmd.kind == CMD_RD)) begin
        tick();
        if (now - start > 40000) tb_fail("no read command of the job");
      end
      cmd_ready_force = 1;
      tick();
      while (!vif.cmd_valid) begin
        tick();
        if (now - start > 41000) tb_fail("no command after the read");
      end
      held = vif.cmd;
      ticks(urange(2, 6));
      if (!vif.cmd_valid || vif.cmd != held)
        tb_fail("stalled command changed with the acknowledge high");
      fences.predict(victim, ERR_MSTR_ACK_DROP, REF_MSTR_ACK_DROP, 0);
      mstr_mc[victim].drop_now = 1'b1;
      while (vif.phymstr_ack[victim]) begin
        if (!vif.cmd_valid || vif.cmd != held) tb_fail("stalled command changed before the drop");
        tick();
        if (now - start > 50000) tb_fail("acknowledge not dropped");
      end
      if (vif.cmd_valid)
        tb_fail($sformatf("command valid in the cycle its acknowledge fell (%s)",
                          vif.cmd.kind.name()));
      $display("cycle %0d: stalled %s withdrawn in the cycle the acknowledge fell", now,
               held.kind.name());
      cmd_ready_force = 0;
      start = now;
      while (!vif.fenced[victim]) begin
        if (vif.cmd_valid && vif.cmd.subch == victim)
          tb_fail("command of the subchannel after its acknowledge fell");
        tick();
        if (now - start > FenceBound) tb_fail("no fence after the acknowledge fell");
      end
      check_fence(victim, ERR_MSTR_ACK_DROP);
      repeat (500) begin
        if (vif.cmd_valid && vif.cmd.subch == victim) tb_fail("command of a fenced subchannel");
        tick();
      end

      // recovery, its cleanup window, then a fresh job
      recover(victim);
      wait_clean(MaxSubch'(1 << victim), 20000);
      tlm.job_begin(victim);
      submit(victim, MaxRanks'(1));
      wait_jobs(MaxSubch'(1 << victim), 1, 200000);
      read_field(victim, PageStatus, data);
      if (data[StDirty] || data[StFenced] || !data[StTrained])
        tb_fail($sformatf("status 0x%08h after the job", data));
      check_commits(victim, 0, '0);
      report_misses("read centering after a withdrawn command");
    endtask

    task run(string name);
      case (name)
        "regs_header": begin
          fork
            monitor.run();
          join_none
          test_regs_header();
        end
        "queue_full", "error_info_both", "cmd_withdrawn", "mrr_timeout_zero": begin
          meet_on = 1'b0;
          start_observers();
          fork
            meet_monitor();
          join_none
          case (name)
            "queue_full": test_queue_full();
            "error_info_both": test_error_info_both();
            "mrr_timeout_zero": test_mrr_timeout_zero();
            default: test_cmd_withdrawn();
          endcase
          check_observers();
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
