// Top-level testbench of coc_top

module coc_tb_top
  import coc_pkg::*;
  import coc_tb_pkg::*;
  import coc_apb_pkg::*;
  import coc_plant_pkg::*;
  import coc_tlm_pkg::*;
  import coc_tb_env_pkg::*;
  import coc_tb_tests_pkg::*;
  import coc_tb_slices_pkg::*;
  import coc_tb_regs_pkg::*;
  import coc_tb_mut_pkg::*;
  import coc_tb_stall_pkg::*;
#(
  parameter int unsigned NumSubch = 8,
  parameter int unsigned NumNibbles = 10,
  parameter int unsigned NumRanks = 2,
  parameter int unsigned CodeWidth = 7
);

  localparam int unsigned NumBits = BitsPerNibble * NumNibbles;
  localparam int unsigned DataWidth = BeatsPerBurst * NumBits;
  localparam int unsigned NumCodes = 1 << CodeWidth;

  logic clk;
  logic rst_n;
  logic block_rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  coc_apb_if apb_bus (.clk(clk));
  coc_tb_if tb_bus (.clk(clk));

  assign rst_n = tb_bus.rst_n;

  // The block takes rst_ni at the second rising edge at which it is low and
  // leaves reset at the second at which it is high. The models and checks
  // follow that reset, because transfers still complete before it.
  logic [1:0] rst_taken_q = 2'b00;

  always @(posedge clk) rst_taken_q <= {rst_taken_q[0], rst_n};

  assign block_rst_n = rst_taken_q[1];
  assign tb_bus.block_rst_n = block_rst_n;

  // DFI
  logic [NumSubch-1:0] phymstr_req;
  logic [NumSubch-1:0][1:0] phymstr_type;
  logic [NumSubch-1:0][NumRanks-1:0] phymstr_cs_state;
  logic [NumSubch-1:0] phymstr_ack;
  logic [NumSubch-1:0] phyupd_req;
  logic [NumSubch-1:0][1:0] phyupd_type;
  logic [NumSubch-1:0][NumRanks-1:0] phyupd_cs_state;
  logic [NumSubch-1:0] phyupd_ack;

  // PHY digital side
  logic [NumSubch-1:0] rd_valid;
  logic [NumSubch-1:0][DataWidth-1:0] rd_data;
  logic [NumSubch-1:0] wl_valid;
  logic [NumSubch-1:0][NumNibbles-1:0] wl_fb;
  logic [NumSubch-1:0] gate_valid;
  logic [NumSubch-1:0][NumNibbles-1:0] gate_dqs;
  logic [NumSubch-1:0] pd_valid;
  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_early;
  logic [NumSubch-1:0][NumNibbles-1:0][PdCountWidth-1:0] pd_late;

  // Command and delay ports
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic [DataWidth-1:0] cmd_wdata;
  logic dly_valid;
  logic dly_ready;
  dly_write_t dly_write;

  // Status
  logic [NumSubch-1:0] fenced;
  logic [NumSubch-1:0] busy;
  logic [NumSubch-1:0] trained;
  logic [NumSubch-1:0] tracking;
  logic [NumSubch-1:0] irq;

  coc_top #(
    .NumSubch(NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks(NumRanks),
    .CodeWidth(CodeWidth)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .psel_i(apb_bus.psel),
    .penable_i(apb_bus.penable),
    .pwrite_i(apb_bus.pwrite),
    .paddr_i(apb_bus.paddr),
    .pwdata_i(apb_bus.pwdata),
    .pstrb_i(apb_bus.pstrb),
    .pprot_i(3'b000),
    .prdata_o(apb_bus.prdata),
    .pready_o(apb_bus.pready),
    .pslverr_o(apb_bus.pslverr),
    .dfi_phymstr_req_o(phymstr_req),
    .dfi_phymstr_type_o(phymstr_type),
    .dfi_phymstr_cs_state_o(phymstr_cs_state),
    .dfi_phymstr_ack_i(phymstr_ack),
    .dfi_phyupd_req_o(phyupd_req),
    .dfi_phyupd_type_o(phyupd_type),
    .dfi_phyupd_cs_state_o(phyupd_cs_state),
    .dfi_phyupd_ack_i(phyupd_ack),
    .rd_valid_i(rd_valid),
    .rd_data_i(rd_data),
    .wl_valid_i(wl_valid),
    .wl_fb_i(wl_fb),
    .gate_valid_i(gate_valid),
    .gate_dqs_i(gate_dqs),
    .pd_valid_i(pd_valid),
    .pd_early_i(pd_early),
    .pd_late_i(pd_late),
    .cmd_valid_o(cmd_valid),
    .cmd_ready_i(cmd_ready),
    .cmd_o(cmd),
    .cmd_wdata_o(cmd_wdata),
    .dly_valid_o(dly_valid),
    .dly_ready_i(dly_ready),
    .dly_write_o(dly_write),
    .fenced_o(fenced),
    .busy_o(busy),
    .trained_o(trained),
    .tracking_o(tracking),
    .irq_o(irq)
  );

  // Plant and memory controller per subchannel
  for (genvar s = 0; s < NumSubch; s++) begin : gen_subch
    coc_plant #(
      .SubchIndex(s),
      .NumNibbles(NumNibbles)
    ) u_plant (
      .clk_i(clk),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_i(cmd_ready),
      .cmd_i(cmd),
      .cmd_wdata_i(cmd_wdata),
      .dly_valid_i(dly_valid),
      .dly_ready_i(dly_ready),
      .dly_write_i(dly_write),
      .mstr_req_i(phymstr_req[s]),
      .mstr_ack_i(phymstr_ack[s]),
      .rd_valid_o(rd_valid[s]),
      .rd_data_o(rd_data[s]),
      .wl_valid_o(wl_valid[s]),
      .wl_fb_o(wl_fb[s]),
      .gate_valid_o(gate_valid[s]),
      .gate_dqs_o(gate_dqs[s]),
      .pd_valid_o(pd_valid[s]),
      .pd_early_o(pd_early[s]),
      .pd_late_o(pd_late[s])
    );

    coc_mc_model #(
      .SubchIndex(s)
    ) u_mc (
      .clk_i(clk),
      .mstr_req_i(phymstr_req[s]),
      .mstr_ack_o(phymstr_ack[s]),
      .upd_req_i(phyupd_req[s]),
      .upd_ack_o(phyupd_ack[s])
    );
  end

  // Backpressure. The random part models a PHY that meets the port-stall
  // limit: it counts every cycle with a command or delay write held back as a
  // stall of each subchannel with a request up, which is never less than the
  // design counts, and holds both readies high once a window reaches the
  // limit. The forced values of the stall tests bypass this.
  int unsigned window_stalls[NumSubch];
  bit stall_budget_spent;
  logic dly_ready_q;
  logic [NumSubch-1:0] dly_hold_q;
  logic dly_hold_all_q;

  always @(posedge clk) begin
    bit cmd_random;
    bit dly_random;
    stall_budget_spent = 1'b0;
    for (int s = 0; s < NumSubch; s++) begin
      if (!block_rst_n || !(phymstr_req[s] || phyupd_req[s])) begin
        window_stalls[s] = 0;
      end else begin
        if ((cmd_valid && !cmd_ready && int'(cmd.subch) == s) || (dly_valid && !dly_ready))
          window_stalls[s]++;
        if (window_stalls[s] >= int'(u_dut.glb_cfg.port_stall)) stall_budget_spent = 1'b1;
      end
    end
    cmd_random = backpressure_rng.percent(cmd_ready_pct) || stall_budget_spent;
    dly_random = backpressure_rng.percent(dly_ready_pct) || stall_budget_spent;
    if (cmd_ready_force == 1) cmd_ready <= 1'b0;
    else cmd_ready <= cmd_random;
    if (dly_ready_force == 1) dly_ready_q <= 1'b0;
    else if (dly_ready_force == 2) dly_ready_q <= 1'b1;
    else dly_ready_q <= dly_random;
  end

  // Holds of the PHY model, judged on the write on offer in the same cycle. The
  // port-stall model counts the ending cycle before the PHY looks at it, so that a
  // hold can end on the model's count.
  assign dly_ready = dly_ready_q && !dly_hold_all_q &&
                     !(int'(dly_write.subch) < NumSubch && dly_hold_q[dly_write.subch]);

  always @(posedge clk) begin
    if (stall_model != null)
      stall_model.sample(block_rst_n, phymstr_req, phymstr_ack, phyupd_req, phyupd_ack, cmd_valid,
                         cmd_ready, cmd.subch, dly_valid, dly_ready, dly_write.subch);
    dly_phy.sample(block_rst_n, dly_valid, dly_ready, dly_write);
    if (dly_phy.hold_on && stall_model != null && dly_phy.count_target != 0 &&
        stall_model.count[dly_phy.hold_subch] >= longint'(dly_phy.count_target))
      dly_phy.end_hold();
    for (int s = 0; s < NumSubch; s++) dly_hold_q[s] <= dly_phy.covers(s) && !dly_phy.hold_all;
    dly_hold_all_q <= dly_phy.hold_on && dly_phy.hold_all;
  end

  coc_tlm #(
    .NumSubch(NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks(NumRanks),
    .CodeWidth(CodeWidth)
  ) u_tlm (
    .clk_i(clk),
    .rst_ni(block_rst_n),
    .cmd_valid_i(cmd_valid),
    .cmd_ready_i(cmd_ready),
    .cmd_i(cmd),
    .dly_valid_i(dly_valid),
    .dly_ready_i(dly_ready),
    .dly_write_i(dly_write),
    .rd_valid_i(rd_valid),
    .rd_data_i(rd_data),
    .wl_valid_i(wl_valid),
    .wl_fb_i(wl_fb),
    .gate_valid_i(gate_valid),
    .gate_dqs_i(gate_dqs)
  );

  coc_top_sva #(
    .NumSubch(NumSubch),
    .NumNibbles(NumNibbles),
    .NumRanks(NumRanks),
    .CodeWidth(CodeWidth)
  ) u_sva (
    .clk_i(clk),
    .rst_ni(block_rst_n),
    .dfi_phymstr_req_i(phymstr_req),
    .dfi_phymstr_ack_i(phymstr_ack),
    .dfi_phyupd_req_i(phyupd_req),
    .dfi_phyupd_ack_i(phyupd_ack),
    .cmd_valid_i(cmd_valid),
    .cmd_ready_i(cmd_ready),
    .cmd_i(cmd),
    .cmd_wdata_i(cmd_wdata),
    .dly_valid_i(dly_valid),
    .dly_ready_i(dly_ready),
    .dly_write_i(dly_write),
    .pready_i(apb_bus.pready),
    .pslverr_i(apb_bus.pslverr),
    .fenced_i(fenced),
    .busy_i(busy),
    .trained_i(trained),
    .tracking_i(tracking),
    .irq_i(irq)
  );

  // Observation, widened to the build limits
  for (genvar s = 0; s < MaxSubch; s++) begin : gen_observe
    if (s < NumSubch) begin : gen_live
      assign tb_bus.phymstr_req[s] = phymstr_req[s];
      assign tb_bus.phymstr_ack[s] = phymstr_ack[s];
      assign tb_bus.phymstr_cs_state[s] = MaxRanks'(phymstr_cs_state[s]);
      assign tb_bus.phymstr_type[s] = phymstr_type[s];
      assign tb_bus.phyupd_req[s] = phyupd_req[s];
      assign tb_bus.phyupd_ack[s] = phyupd_ack[s];
      assign tb_bus.fenced[s] = fenced[s];
      assign tb_bus.busy[s] = busy[s];
      assign tb_bus.trained[s] = trained[s];
      assign tb_bus.tracking[s] = tracking[s];
      assign tb_bus.irq[s] = irq[s];
    end else begin : gen_absent
      assign tb_bus.phymstr_req[s] = 1'b0;
      assign tb_bus.phymstr_ack[s] = 1'b0;
      assign tb_bus.phymstr_cs_state[s] = '0;
      assign tb_bus.phymstr_type[s] = '0;
      assign tb_bus.phyupd_req[s] = 1'b0;
      assign tb_bus.phyupd_ack[s] = 1'b0;
      assign tb_bus.fenced[s] = 1'b0;
      assign tb_bus.busy[s] = 1'b0;
      assign tb_bus.trained[s] = 1'b0;
      assign tb_bus.tracking[s] = 1'b0;
      assign tb_bus.irq[s] = 1'b0;
    end
  end

  // Output changes away from a rising edge of clk
  time last_rise = 0;

  always @(posedge clk) last_rise = $time;

  function automatic void edge_note(string port);
    if (!edge_watch_on) return;
    edge_changes++;
    if ($time == last_rise) return;
    edge_faults++;
    if (edge_fault_text == "")
      edge_fault_text = $sformatf("%s output changed at %0t, %0t after the last rising edge",
                                  port, $time, $time - last_rise);
  endfunction

  always @(phymstr_req or phymstr_type or phymstr_cs_state) edge_note("PHY-master request");
  always @(phyupd_req or phyupd_type or phyupd_cs_state) edge_note("PHY-update request");
  always @(cmd_valid or cmd or cmd_wdata) edge_note("command");
  always @(dly_valid or dly_write) edge_note("delay write");
  always @(apb_bus.prdata or apb_bus.pready or apb_bus.pslverr) edge_note("APB");
  always @(fenced or busy or trained or tracking or irq) edge_note("status");

  assign tb_bus.cmd_valid = cmd_valid;
  assign tb_bus.cmd_ready = cmd_ready;
  assign tb_bus.cmd = cmd;
  assign tb_bus.dly_valid = dly_valid;
  assign tb_bus.dly_ready = dly_ready;
  assign tb_bus.dly_write = dly_write;

  // Main
  initial begin
    string name;
    int unsigned seed;
    apb_driver apb;
    tb_stall_tests env;

    if (!$value$plusargs("test=%s", name)) name = "none";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_name = name;
    test_seed = seed;
    void'($urandom(seed));

    for (int s = 0; s < MaxSubch; s++) begin
      plants[s] = new(s, NumRanks, NumNibbles, NumCodes);
      mstr_mc[s] = new();
      upd_mc[s] = new();
    end
    backpressure_rng.reseed(seed);
    tlm_model = new(NumSubch, NumRanks, NumNibbles, NumCodes);
    stall_model = new(NumSubch);
    apb = new(apb_bus);
    apb.idle();
    env = new(tb_bus, apb, tlm_model, NumSubch, NumNibbles, NumRanks, CodeWidth);

    // The flops start random and the block takes its reset only at the second
    // rising edge, so assertions wait until that edge has passed.
    $assertoff;
    tb_bus.rst_n = 1'b1;
    #1 tb_bus.rst_n = 1'b0;
    fork
      begin
        repeat (3) @(posedge clk);
        #1 $asserton;
      end
    join_none
    @(posedge clk);

    env.run(name);
    tb_pass();
    $finish;
  end

  final begin
    if (!verdict_given)
      $display("TEST FAILED: %s seed=%0d: ended without a verdict", test_name, test_seed);
  end

endmodule
