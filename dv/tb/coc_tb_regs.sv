// Register map against the C header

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

    task run(string name);
      case (name)
        "regs_header": begin
          fork
            monitor.run();
          join_none
          test_regs_header();
        end
        default: super.run(name);
      endcase
    endtask
  endclass

endpackage
