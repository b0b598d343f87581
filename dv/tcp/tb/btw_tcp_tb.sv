module tcp_tb;
  import btw_tcp_pkg::*;
  import btw_tcp_tb_pkg::*;

  localparam realtime HalfPeriod = 1.28ns;

  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  btw_tcp_tb_ctl_if ctl (.clk(clk));
  btw_tcp_tb_axis_if s_msg (.clk(clk));
  btw_tcp_tb_sts_if sts (.clk(clk));
  btw_tcp_tb_axis_if mac_tx (.clk(clk));
  btw_tcp_tb_axis_if mac_rx (.clk(clk));
  btw_tcp_tb_axis_if m_rx (.clk(clk));
  btw_tcp_tb_axil_if axil (.clk(clk));
  btw_tcp_tb_buf_if sndbuf ();
  btw_tcp_tb_cover u_cover ();

  btw_tcp_outcome_e outcome;
  assign sts.outcome = outcome;

  btw_tcp_top u_tcp (
      .clk            (clk),
      .rst_n          (ctl.rst_n),
      .s_msg_tdata    (s_msg.tdata),
      .s_msg_tkeep    (s_msg.tkeep),
      .s_msg_tvalid   (s_msg.tvalid),
      .s_msg_tready   (s_msg.tready),
      .s_msg_tlast    (s_msg.tlast),
      .s_msg_tuser    (s_msg.tuser),
      .s_msg_tdest    (s_msg.tdest),
      .msg_sts_valid  (sts.valid),
      .msg_sts_conn   (sts.conn),
      .msg_sts_outcome(outcome),
      .msg_sts_seq    (sts.seq),
      .msg_sts_length (sts.length),
      .conn_ready     (ctl.conn_ready),
      .mac_tx_tdata   (mac_tx.tdata),
      .mac_tx_tkeep   (mac_tx.tkeep),
      .mac_tx_tvalid  (mac_tx.tvalid),
      .mac_tx_tready  (mac_tx.tready),
      .mac_tx_tlast   (mac_tx.tlast),
      .mac_tx_tuser   (mac_tx.tuser[0]),
      .mac_rx_tdata   (mac_rx.tdata),
      .mac_rx_tkeep   (mac_rx.tkeep),
      .mac_rx_tvalid  (mac_rx.tvalid),
      .mac_rx_tready  (mac_rx.tready),
      .mac_rx_tlast   (mac_rx.tlast),
      .mac_rx_tuser   (mac_rx.tuser[0]),
      .m_rx_tdata     (m_rx.tdata),
      .m_rx_tkeep     (m_rx.tkeep),
      .m_rx_tvalid    (m_rx.tvalid),
      .m_rx_tready    (m_rx.tready),
      .m_rx_tlast     (m_rx.tlast),
      .m_rx_tuser     (m_rx.tuser[0]),
      .m_rx_tdest     (m_rx.tdest),
      .s_axil_awaddr  (axil.awaddr),
      .s_axil_awvalid (axil.awvalid),
      .s_axil_awready (axil.awready),
      .s_axil_wdata   (axil.wdata),
      .s_axil_wstrb   (axil.wstrb),
      .s_axil_wvalid  (axil.wvalid),
      .s_axil_wready  (axil.wready),
      .s_axil_bresp   (axil.bresp),
      .s_axil_bvalid  (axil.bvalid),
      .s_axil_bready  (axil.bready),
      .s_axil_araddr  (axil.araddr),
      .s_axil_arvalid (axil.arvalid),
      .s_axil_arready (axil.arready),
      .s_axil_rdata   (axil.rdata),
      .s_axil_rresp   (axil.rresp),
      .s_axil_rvalid  (axil.rvalid),
      .s_axil_rready  (axil.rready),
      .irq            (ctl.irq)
  );

  assign mac_tx.tuser[1] = 1'b0;
  assign m_rx.tuser[1]   = 1'b0;

  btw_tcp_tb_env env;
  btw_tcp_tb_corner_tests tests;

  // no transfer in reset or in the first cycle after it, and mac_rx_tready high otherwise
  logic rst_q = 1'b0;
  logic [11:0] quiet;
  assign quiet = {
    s_msg.tready,
    mac_rx.tready,
    mac_tx.tvalid,
    m_rx.tvalid,
    sts.valid,
    |ctl.conn_ready,
    axil.awready,
    axil.wready,
    axil.bvalid,
    axil.arready,
    axil.rvalid,
    1'b0
  };
  always @(posedge clk) begin
    rst_q <= ctl.rst_n;
    if (env != null && ctl.cycle > 2) begin
      if (rst_q !== 1'b1) begin
        if (quiet !== '0)
          env.check(0, $sformatf(
                    "a port is active in reset or in the first cycle after it (%b)", quiet));
      end else if (ctl.rst_n === 1'b1 && mac_rx.tready !== 1'b1) begin
        env.check(0, "mac_rx_tready low outside reset");
      end
    end
  end

  // handshake outputs known once the first reset has been sampled, data known when valid
  logic [18:0] handshake;
  longint unknown_cycles = 0;
  assign handshake = {
    s_msg.tready,
    sts.valid,
    ctl.conn_ready,
    mac_tx.tvalid,
    mac_rx.tready,
    m_rx.tvalid,
    axil.awready,
    axil.wready,
    axil.bvalid,
    axil.arready,
    axil.rvalid,
    ctl.irq
  };
  always @(posedge clk) begin
    if (env != null && ctl.cycle > 2) begin
      if ($isunknown(
              handshake
          ) || (sts.valid === 1'b1 && $isunknown(
              {sts.conn, sts.outcome, sts.seq, sts.length}
          )) || (axil.rvalid === 1'b1 && $isunknown(
              {axil.rdata, axil.rresp}
          )) || (axil.bvalid === 1'b1 && $isunknown(
              axil.bresp
          ))) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) env.check(0, "unknown bits on an output");
      end
    end
  end

  initial begin
    string name;
    longint unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    ctl.rst_n = 1'b0;
    env = new(ctl, s_msg, sts, mac_tx, mac_rx, m_rx, axil, sndbuf, seed);
    tests = new(env);
    $display("test %s seed %0d", name, seed);
    env.start();
    env.reset_dut(8);
    tests.run(name);
    finish(name);
  end

  // a test that hangs fails
  initial begin
    longint limit;
    if (!$value$plusargs("limit=%d", limit)) limit = 3000000;
    wait (env != null);
    wait (ctl.cycle >= limit);
    env.check(0, $sformatf("test did not finish in %0d cycles", limit));
    finish("watchdog");
  end

  task automatic finish(string name);
    env.report(name);
    $display("%0d cycles with unknown output bits", unknown_cycles);
    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0 || env.passed == 0) $fatal(1, "test %s failed", name);
    $finish;
  endtask
endmodule
