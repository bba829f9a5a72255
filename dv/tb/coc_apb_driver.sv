// APB4 requester for the testbench

interface coc_apb_if (
  input logic clk
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
endinterface

package coc_apb_pkg;
  import coc_tb_pkg::*;

  class apb_driver;
    virtual coc_apb_if vif;
    int unsigned timeout = 4000;
    int unsigned accesses;

    // With collect set, wrong answers are listed instead of ending the test
    bit collect;
    string complaints[$];

    function new(virtual coc_apb_if apb);
      vif = apb;
      accesses = 0;
      collect = 1'b0;
    endfunction

    function void complain(string what);
      if (collect) complaints.push_back(what);
      else tb_fail(what);
    endfunction

    task idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
    endtask

    // One transfer, starting at a clock edge; the access phase must wait at least once
    task access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                input logic [3:0] strb, output logic [31:0] rdata, output bit error);
      int unsigned waited;
      accesses++;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= strb;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      @(posedge vif.clk);
      if (vif.pready)
        tb_fail($sformatf("APB access to 0x%04h completed without a wait state", addr));
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
        if (waited > timeout)
          tb_fail($sformatf("APB access to 0x%04h not ready after %0d cycles", addr, waited));
      end while (!vif.pready);
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
    endtask

    task write(input logic [15:0] addr, input logic [31:0] data);
      logic [31:0] unused;
      bit error;
      access(1'b1, addr, data, 4'hF, unused, error);
      if (error) complain($sformatf("pslverr on write of 0x%08h to 0x%04h", data, addr));
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data);
      bit error;
      access(1'b0, addr, 32'h0, 4'h0, data, error);
      if (error) complain($sformatf("pslverr on read of 0x%04h", addr));
    endtask

    task expect_error(input bit write, input logic [15:0] addr, input logic [31:0] data,
                      input logic [3:0] strb);
      logic [31:0] unused;
      bit error;
      string kind;
      kind = write ? "write" : "read";
      access(write, addr, data, strb, unused, error);
      if (!error) complain($sformatf("no pslverr on %s of 0x%04h", kind, addr));
    endtask

    task check(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] expected,
               input string what);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) != (expected & mask))
        complain($sformatf("%s: read 0x%08h at 0x%04h, expected 0x%08h under mask 0x%08h", what,
                          data, addr, expected, mask));
    endtask
  endclass

endpackage
