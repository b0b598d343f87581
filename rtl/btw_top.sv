module btw_top
  import btw_pkg::*;
#(
    parameter bit LineBEnable = 1'b1,
    parameter bit Coalesce    = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic [63:0] rxa_tdata,
    input  logic [ 7:0] rxa_tkeep,
    input  logic        rxa_tvalid,
    input  logic        rxa_tlast,
    input  logic        rxa_tuser,
    output logic        rxa_tready,

    input  logic [63:0] rxb_tdata,
    input  logic [ 7:0] rxb_tkeep,
    input  logic        rxb_tvalid,
    input  logic        rxb_tlast,
    input  logic        rxb_tuser,
    output logic        rxb_tready,

    output logic [63:0] tx_tdata,
    output logic [ 7:0] tx_tkeep,
    output logic        tx_tvalid,
    output logic        tx_tlast,
    output logic        tx_tuser,
    input  logic        tx_tready,

    input  logic [  HostAddrWidth-1:0] s_axil_awaddr,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  HostDataWidth-1:0] s_axil_wdata,
    input  logic [HostDataWidth/8-1:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic [                1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic [  HostAddrWidth-1:0] s_axil_araddr,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic [  HostDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,

    output logic irq
);

  // unit connections
  btw_rec_if rec_a ();
  btw_rec_if rec_b ();
  btw_lkp_if lkp ();
  btw_win_if fill ();
  btw_op_if op ();
  btw_dec_if dec ();
  btw_hop_if hop_start ();
  btw_hop_if hop_done ();
  btw_ord_if ord ();
  btw_dep_if dep ();
  btw_evt_if evt_win ();
  btw_evt_if evt_pos ();
  btw_evt_if evt_lot ();
  btw_evt_if evt_tx ();
  btw_evt_if evt_queue ();
  btw_host_if host ();
  btw_opt_host_if opt_host ();
  btw_ses_if ses ();

  // configuration and status
  btw_rx_line_cfg_t                           rx_cfg_a;
  btw_rx_line_cfg_t                           rx_cfg_b;
  logic             [  NumSessions-1:0][31:0] session_id;
  logic             [GapTimerWidth-1:0]       gap_timer;
  logic             [             15:0]       scrub_interval;
  btw_tpl_cfg_t                               tpl;
  logic                                       kill;
  logic                                       arm;
  logic                                       armed;
  logic                                       clordid_write;
  logic             [ ClOrdIdWidth-1:0]       clordid_value;
  logic             [ ClOrdIdWidth-1:0]       clordid_next;
  logic                                       gap_inhibit;
  logic                                       host_inhibit;
  logic                                       msg_in_flight;
  logic             [  NumSessions-1:0][ 1:0] session_state;

  // post-reset clear
  logic                                       opt_init_busy;
  logic                                       pos_init_busy;
  logic                                       lot_init_busy;
  logic                                       queue_init_busy;
  logic                                       init_busy;

  // counter strobes
  logic             [   RxCounters-1:0]       rx_cnt_a;
  logic             [   RxCounters-1:0]       rx_cnt_b;
  logic             [  WinCounters-1:0]       win_cnt;
  logic             [  EccCounters-1:0]       ecc_cnt;
  logic             [ PipeCounters-1:0]       pipe_cnt;
  logic                                       rxa_ready;
  logic                                       rxb_ready;
  logic                                       tx_valid;
  logic                                       axil_awready;
  logic                                       axil_wready;
  logic                                       axil_bvalid;
  logic                                       axil_arready;
  logic                                       axil_rvalid;

  // no port takes a transfer while rst_n is low, including the cycle before
  // the first edge that samples it
  assign rxa_tready = rxa_ready && rst_n;
  assign rxb_tready = rxb_ready && rst_n;
  assign tx_tvalid = tx_valid && rst_n;
  assign s_axil_awready = axil_awready && rst_n;
  assign s_axil_wready = axil_wready && rst_n;
  assign s_axil_bvalid = axil_bvalid && rst_n;
  assign s_axil_arready = axil_arready && rst_n;
  assign s_axil_rvalid = axil_rvalid && rst_n;

  assign init_busy = opt_init_busy | pos_init_busy | lot_init_busy | queue_init_busy;

  // the controller counts its own event queue faults and drops
  assign ecc_cnt[CNT_ECC_EVQ_CORR] = 1'b0;
  assign ecc_cnt[CNT_ECC_EVQ_UNCORR] = 1'b0;
  assign pipe_cnt[CNT_PIPE_EVT_DROP] = 1'b0;

  // line A
  btw_rx_parse #(
      .Line(LineA)
  ) u_rx_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_tdata   (rxa_tdata),
      .s_tkeep   (rxa_tkeep),
      .s_tvalid  (rxa_tvalid),
      .s_tlast   (rxa_tlast),
      .s_tuser   (rxa_tuser),
      .s_tready  (rxa_ready),
      .cfg       (rx_cfg_a),
      .session_id(session_id),
      .init_busy (init_busy),
      .rec       (rec_a),
      .cnt_inc   (rx_cnt_a)
  );

  // line B, absent in the slim build
  if (LineBEnable) begin : g_line_b
    btw_rx_parse #(
        .Line(LineB)
    ) u_rx_b (
        .clk       (clk),
        .rst_n     (rst_n),
        .s_tdata   (rxb_tdata),
        .s_tkeep   (rxb_tkeep),
        .s_tvalid  (rxb_tvalid),
        .s_tlast   (rxb_tlast),
        .s_tuser   (rxb_tuser),
        .s_tready  (rxb_ready),
        .cfg       (rx_cfg_b),
        .session_id(session_id),
        .init_busy (init_busy),
        .rec       (rec_b),
        .cnt_inc   (rx_cnt_b)
    );
  end else begin : g_no_line_b
    // line B's inputs and configuration are ignored
    logic unused_line_b;

    assign unused_line_b   = ^{rxb_tdata, rxb_tkeep, rxb_tvalid, rxb_tlast, rxb_tuser, rx_cfg_b};
    assign rxb_ready       = 1'b0;
    assign rec_b.rec_valid = 1'b0;
    assign rec_b.rec       = '0;
    assign rec_b.vrd_valid = 1'b0;
    assign rec_b.vrd       = VRD_OK;
    assign rx_cnt_b        = '0;
  end

  btw_seq_win #(
      .LineBEnable(LineBEnable)
  ) u_seq_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_a        (rec_a),
      .rec_b        (rec_b),
      .ses          (ses),
      .gap_timer    (gap_timer),
      .lkp          (lkp),
      .fill         (fill),
      .gap_inhibit  (gap_inhibit),
      .session_state(session_state),
      .evt          (evt_win),
      .cnt_inc      (win_cnt)
  );

  btw_opt_tbl u_opt_tbl (
      .clk           (clk),
      .rst_n         (rst_n),
      .lkp           (lkp),
      .host          (opt_host),
      .scrub_interval(scrub_interval),
      .init_busy     (opt_init_busy),
      .corr_inc      (ecc_cnt[CNT_ECC_OPT_CORR]),
      .uncorr_inc    (ecc_cnt[CNT_ECC_OPT_UNCORR])
  );

  btw_pos_mac u_pos_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill        (fill),
      .lkp         (lkp),
      .host        (host),
      .hop_start   (hop_start),
      .hop_done    (hop_done),
      .op          (op),
      .dep         (dep),
      .evt         (evt_pos),
      .init_busy   (pos_init_busy),
      .corr_inc    (ecc_cnt[CNT_ECC_POS_CORR]),
      .uncorr_inc  (ecc_cnt[CNT_ECC_POS_UNCORR]),
      .rejected_inc(pipe_cnt[CNT_PIPE_REJECTED]),
      .undone_inc  (pipe_cnt[CNT_PIPE_UNDONE])
  );

  btw_lot_round u_lot_round (
      .clk       (clk),
      .rst_n     (rst_n),
      .op        (op),
      .dec       (dec),
      .host      (host),
      .evt       (evt_lot),
      .init_busy (lot_init_busy),
      .corr_inc  (ecc_cnt[CNT_ECC_LOT_CORR]),
      .uncorr_inc(ecc_cnt[CNT_ECC_LOT_UNCORR])
  );

  btw_hedge_q #(
      .Coalesce(Coalesce)
  ) u_hedge_q (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec          (dec),
      .ord          (ord),
      .hop          (hop_start),
      .evt          (evt_queue),
      .gap_inhibit  (gap_inhibit),
      .host_inhibit (host_inhibit),
      .kill         (kill),
      .arm          (arm),
      .armed        (armed),
      .clordid_write(clordid_write),
      .clordid_value(clordid_value),
      .clordid_next (clordid_next),
      .init_busy    (queue_init_busy),
      .corr_inc     (ecc_cnt[CNT_ECC_ORD_CORR]),
      .uncorr_inc   (ecc_cnt[CNT_ECC_ORD_UNCORR])
  );

  btw_tx_build u_tx_build (
      .clk          (clk),
      .rst_n        (rst_n),
      .ord          (ord),
      .dep          (dep),
      .hop          (hop_done),
      .kill         (kill),
      .tpl          (tpl),
      .m_tdata      (tx_tdata),
      .m_tkeep      (tx_tkeep),
      .m_tvalid     (tx_valid),
      .m_tlast      (tx_tlast),
      .m_tuser      (tx_tuser),
      .m_tready     (tx_tready),
      .evt          (evt_tx),
      .msg_in_flight(msg_in_flight),
      .committed_inc(pipe_cnt[CNT_PIPE_COMMITTED]),
      .aborted_inc  (pipe_cnt[CNT_PIPE_ABORTED])
  );

  btw_ctrl #(
      .LineBEnable(LineBEnable),
      .Coalesce   (Coalesce)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .awaddr        (s_axil_awaddr),
      .awvalid       (s_axil_awvalid),
      .awready       (axil_awready),
      .wdata         (s_axil_wdata),
      .wstrb         (s_axil_wstrb),
      .wvalid        (s_axil_wvalid),
      .wready        (axil_wready),
      .bresp         (s_axil_bresp),
      .bvalid        (axil_bvalid),
      .bready        (s_axil_bready),
      .araddr        (s_axil_araddr),
      .arvalid       (s_axil_arvalid),
      .arready       (axil_arready),
      .rdata         (s_axil_rdata),
      .rresp         (s_axil_rresp),
      .rvalid        (axil_rvalid),
      .rready        (s_axil_rready),
      .irq           (irq),
      .rx_cfg_a      (rx_cfg_a),
      .rx_cfg_b      (rx_cfg_b),
      .session_id    (session_id),
      .gap_timer     (gap_timer),
      .scrub_interval(scrub_interval),
      .tpl           (tpl),
      .ses           (ses),
      .opt           (opt_host),
      .host          (host),
      .evt_win       (evt_win),
      .evt_pos       (evt_pos),
      .evt_lot       (evt_lot),
      .evt_tx        (evt_tx),
      .evt_queue     (evt_queue),
      .kill          (kill),
      .arm           (arm),
      .armed         (armed),
      .clordid_write (clordid_write),
      .clordid_value (clordid_value),
      .clordid_next  (clordid_next),
      .gap_inhibit   (gap_inhibit),
      .host_inhibit  (host_inhibit),
      .session_state (session_state),
      .init_busy     (init_busy),
      .msg_in_flight (msg_in_flight),
      .rx_cnt_a      (rx_cnt_a),
      .rx_cnt_b      (rx_cnt_b),
      .win_cnt       (win_cnt),
      .ecc_cnt       (ecc_cnt),
      .pipe_cnt      (pipe_cnt)
  );

endmodule
