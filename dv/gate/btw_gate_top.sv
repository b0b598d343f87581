module btw_top #(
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

    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [11:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic irq
);

  // The netlist has no parameters, so only the build it was synthesized from can run.
  if (!LineBEnable || !Coalesce) begin : g_build
    $fatal(1, "the netlist is the build LineBEnable=1 Coalesce=1");
  end

  btw_top_netlist u_netlist (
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
endmodule
