interface btw_tcp_tb_ctl_if (
    input logic clk
);
  logic         rst_n;
  logic         irq;
  logic   [7:0] conn_ready;
  longint       cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface

interface btw_tcp_tb_axis_if (
    input logic clk
);
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tvalid;
  logic        tready;
  logic        tlast;
  logic [ 1:0] tuser;
  logic [ 2:0] tdest;
endinterface

interface btw_tcp_tb_sts_if (
    input logic clk
);
  logic        valid;
  logic [ 2:0] conn;
  logic [ 2:0] outcome;
  logic [31:0] seq;
  logic [10:0] length;
endinterface

interface btw_tcp_tb_axil_if (
    input logic clk
);
  logic [11:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [11:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface
