`timescale 1ns / 1ps

module btw_gate_reset_tb #(
    parameter int ResetCycles = 8,
    parameter int CheckCycles = 25000
);
  localparam realtime HalfPeriod = 1.28ns;
  localparam int ReportLimit = 20;

  logic        clk = 1'b0;
  logic        rst_n;

  logic [63:0] rxa_tdata = '0;
  logic [ 7:0] rxa_tkeep = '0;
  logic        rxa_tvalid = 1'b0;
  logic        rxa_tlast = 1'b0;
  logic        rxa_tuser = 1'b0;
  logic        rxa_tready;

  logic [63:0] rxb_tdata = '0;
  logic [ 7:0] rxb_tkeep = '0;
  logic        rxb_tvalid = 1'b0;
  logic        rxb_tlast = 1'b0;
  logic        rxb_tuser = 1'b0;
  logic        rxb_tready;

  logic [63:0] tx_tdata;
  logic [ 7:0] tx_tkeep;
  logic        tx_tvalid;
  logic        tx_tlast;
  logic        tx_tuser;
  logic        tx_tready = 1'b0;

  logic [11:0] s_axil_awaddr = '0;
  logic        s_axil_awvalid = 1'b0;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [ 3:0] s_axil_wstrb = '0;
  logic        s_axil_wvalid = 1'b0;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready = 1'b0;
  logic [11:0] s_axil_araddr = '0;
  logic        s_axil_arvalid = 1'b0;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready = 1'b0;

  logic        irq;

  always #(HalfPeriod) clk = ~clk;

  btw_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rxa_tdata     (rxa_tdata),
      .rxa_tkeep     (rxa_tkeep),
      .rxa_tvalid    (rxa_tvalid),
      .rxa_tlast     (rxa_tlast),
      .rxa_tuser     (rxa_tuser),
      .rxa_tready    (rxa_tready),
      .rxb_tdata     (rxb_tdata),
      .rxb_tkeep     (rxb_tkeep),
      .rxb_tvalid    (rxb_tvalid),
      .rxb_tlast     (rxb_tlast),
      .rxb_tuser     (rxb_tuser),
      .rxb_tready    (rxb_tready),
      .tx_tdata      (tx_tdata),
      .tx_tkeep      (tx_tkeep),
      .tx_tvalid     (tx_tvalid),
      .tx_tlast      (tx_tlast),
      .tx_tuser      (tx_tuser),
      .tx_tready     (tx_tready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what, int cycle);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= ReportLimit) $display("FAIL cycle %0d after reset: %s", cycle, what);
    end
  endfunction

  // every output that starts or accepts a transfer, and the interrupt
  function automatic void check_known(int cycle);
    check(!$isunknown(rxa_tready), "rxa_tready unknown", cycle);
    check(!$isunknown(rxb_tready), "rxb_tready unknown", cycle);
    check(!$isunknown(tx_tvalid), "tx_tvalid unknown", cycle);
    check(!$isunknown(s_axil_awready), "s_axil_awready unknown", cycle);
    check(!$isunknown(s_axil_wready), "s_axil_wready unknown", cycle);
    check(!$isunknown(s_axil_bvalid), "s_axil_bvalid unknown", cycle);
    check(!$isunknown(s_axil_arready), "s_axil_arready unknown", cycle);
    check(!$isunknown(s_axil_rvalid), "s_axil_rvalid unknown", cycle);
    check(!$isunknown(irq), "irq unknown", cycle);
  endfunction

  // no port accepts a transfer yet
  function automatic void check_idle(int cycle);
    check(rxa_tready === 1'b0, "rxa_tready not low", cycle);
    check(rxb_tready === 1'b0, "rxb_tready not low", cycle);
    check(tx_tvalid === 1'b0, "tx_tvalid not low", cycle);
    check(s_axil_awready === 1'b0, "s_axil_awready not low", cycle);
    check(s_axil_wready === 1'b0, "s_axil_wready not low", cycle);
    check(s_axil_bvalid === 1'b0, "s_axil_bvalid not low", cycle);
    check(s_axil_arready === 1'b0, "s_axil_arready not low", cycle);
    check(s_axil_rvalid === 1'b0, "s_axil_rvalid not low", cycle);
  endfunction

  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    // cycle 0 is the one in which rst_n is first sampled high
    #(HalfPeriod / 2);
    check_known(0);
    check_idle(0);
    for (int cycle = 1; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_known(cycle);
      check(rxa_tready === 1'b1, "rxa_tready not high", cycle);
      check(rxb_tready === 1'b1, "rxb_tready not high", cycle);
    end

    $display("reset held %0d cycles, outputs checked for %0d cycles after it", ResetCycles,
             CheckCycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "outputs unknown or active after reset");
    $finish;
  end
endmodule
