module tb #(
    parameter bit LineBEnable = 1'b1,
    parameter bit Coalesce    = 1'b1
);
  import btw_tb_pkg::*;

  localparam realtime HalfPeriod = 1.28ns;

  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  btw_tb_ctl_if ctl (.clk(clk));
  btw_tb_axis_if rxa (.clk(clk));
  btw_tb_axis_if rxb (.clk(clk));
  btw_tb_axis_if tx (.clk(clk));
  btw_tb_axil_if axil (.clk(clk));
  btw_tb_mem_if mem ();
  btw_tb_cover u_cover ();

  btw_top #(
      .LineBEnable(LineBEnable),
      .Coalesce   (Coalesce)
  ) u_dut (
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      .rxa_tdata     (rxa.tdata),
      .rxa_tkeep     (rxa.tkeep),
      .rxa_tvalid    (rxa.tvalid),
      .rxa_tlast     (rxa.tlast),
      .rxa_tuser     (rxa.tuser),
      .rxa_tready    (rxa.tready),
      .rxb_tdata     (rxb.tdata),
      .rxb_tkeep     (rxb.tkeep),
      .rxb_tvalid    (rxb.tvalid),
      .rxb_tlast     (rxb.tlast),
      .rxb_tuser     (rxb.tuser),
      .rxb_tready    (rxb.tready),
      .tx_tdata      (tx.tdata),
      .tx_tkeep      (tx.tkeep),
      .tx_tvalid     (tx.tvalid),
      .tx_tlast      (tx.tlast),
      .tx_tuser      (tx.tuser),
      .tx_tready     (tx.tready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .irq           (ctl.irq)
  );

  btw_tb_env env;
  btw_tb_meet_tests tests;

  // no transfer while in reset and in the first cycle after it
  logic rst_q = 1'b0;
  int port_errors = 0;
  always @(posedge clk) begin
    rst_q <= ctl.rst_n;
    if (env != null && ctl.cycle > 2) begin
      if (rst_q !== 1'b1) begin
        if (rxa.tready !== 1'b0 || rxb.tready !== 1'b0 || tx.tvalid !== 1'b0 || axil.awready !== 1'b0 ||
            axil.wready !== 1'b0 || axil.bvalid !== 1'b0 || axil.arready !== 1'b0 || axil.rvalid !== 1'b0)
          env.check(0, "a port is active in reset or in the first cycle after it");
      end else if (ctl.rst_n === 1'b1) begin
        if (rxa.tready !== 1'b1) env.check(0, "rxa_tready low outside reset");
        if (LineBEnable && rxb.tready !== 1'b1) env.check(0, "rxb_tready low outside reset");
      end
      if (!LineBEnable && rxb.tready !== 1'b0) env.check(0, "rxb_tready high in the slim build");
    end
  end

  // handshake outputs and irq are known in every cycle once the first reset has been sampled
  logic [8:0] handshake;
  longint known_cycles = 0;
  longint unknown_cycles = 0;
  assign handshake = {
    rxa.tready,
    rxb.tready,
    tx.tvalid,
    axil.awready,
    axil.wready,
    axil.bvalid,
    axil.arready,
    axil.rvalid,
    ctl.irq
  };
  always @(posedge clk) begin
    if (env != null && ctl.cycle > 2) begin
      if (!$isunknown(handshake)) begin
        known_cycles++;
      end else begin
        unknown_cycles++;
        env.check(0, $sformatf(
                  "unknown handshake output (rxa_tready rxb_tready tx_tvalid awready wready bvalid arready rvalid irq = %b)",
                  handshake
                  ));
      end
    end
  end

  // Transfers at a clock edge that samples rst_n low are counted after the first reset. They
  // are errors only in tests that set reset_edge_check, and printed in the others.
  longint reset_transfers = 0;
  always @(posedge clk) begin
    string what;
    if (env != null && ctl.cycle > 10 && ctl.rst_n === 1'b0 &&
        (rxa.tvalid && rxa.tready || rxb.tvalid && rxb.tready || tx.tvalid && tx.tready ||
         axil.awvalid && axil.awready || axil.wvalid && axil.wready || axil.bvalid && axil.bready ||
         axil.arvalid && axil.arready || axil.rvalid && axil.rready)) begin
      what = $sformatf(
          "transfer at an edge that samples rst_n low (valid, ready): rxa %b%b rxb %b%b tx %b%b aw %b%b w %b%b b %b%b ar %b%b r %b%b",
          rxa.tvalid,
          rxa.tready,
          rxb.tvalid,
          rxb.tready,
          tx.tvalid,
          tx.tready,
          axil.awvalid,
          axil.awready,
          axil.wvalid,
          axil.wready,
          axil.bvalid,
          axil.bready,
          axil.arvalid,
          axil.arready,
          axil.rvalid,
          axil.rready
      );
      reset_transfers++;
      if (env.reset_edge_check) env.check(0, what);
      else $display("cycle %0d: %s", ctl.cycle, what);
    end
  end

  initial begin
    string name;
    string cases;
    longint unsigned seed;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ctl.rst_n = 1'b0;
    env = new(ctl, rxa, rxb, tx, axil, seed, LineBEnable, Coalesce);
    env.mem = mem;
    tests = new(env, cases);
    $display("test %s seed %0d build LineBEnable=%0d Coalesce=%0d", name, seed, LineBEnable,
             Coalesce);
    env.start();

    env.reset_dut(8);
    tests.run(name);
    env.check_positions();
    finish(name);
  end

  initial begin
    longint limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 5000000;
    wait (env != null);
    wait (ctl.cycle >= limit);
    env.check(0, $sformatf("test did not finish in %0d cycles", limit));
    finish("watchdog");
  end

  task automatic finish(string name);
    env.report(name);
    $display("handshake outputs and irq known in %0d cycles, unknown in %0d", known_cycles,
             unknown_cycles);
    $display("%0d clock edges with a transfer while rst_n was sampled low", reset_transfers);
    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0 || env.passed == 0) $fatal(1, "test %s failed", name);
    $finish;
  endtask
endmodule
