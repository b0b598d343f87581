module btw_ctrl_axil
  import btw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [HostAddrWidth-1:0] awaddr,
    input  logic                     awvalid,
    output logic                     awready,
    input  logic [HostDataWidth-1:0] wdata,
    input  logic                     wvalid,
    output logic                     wready,
    output logic [              1:0] bresp,
    output logic                     bvalid,
    input  logic                     bready,
    input  logic [HostAddrWidth-1:0] araddr,
    input  logic                     arvalid,
    output logic                     arready,
    output logic [HostDataWidth-1:0] rdata,
    output logic [              1:0] rresp,
    output logic                     rvalid,
    input  logic                     rready,

    output logic                     reg_write,
    output logic [HostAddrWidth-1:0] reg_write_addr,
    output logic [HostDataWidth-1:0] reg_write_data,
    input  logic                     reg_write_stall,
    input  logic                     reg_write_error,
    output logic [HostAddrWidth-1:0] reg_read_addr,
    input  logic [HostDataWidth-1:0] reg_read_data,
    input  logic                     reg_read_error
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  logic port_open;
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic write_done;
  logic read_done;

  // channel readies stay low in reset and in the first cycle after it
  assign awready = port_open && !aw_held;
  assign wready = port_open && !w_held;
  assign arready = port_open && !ar_held;

  assign reg_write = aw_held && w_held && !bvalid;
  assign write_done = reg_write && !reg_write_stall;
  assign read_done = ar_held && (!rvalid || rready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_open <= 1'b0;
      aw_held   <= 1'b0;
      w_held    <= 1'b0;
      ar_held   <= 1'b0;
      bvalid    <= 1'b0;
      bresp     <= RespOkay;
      rvalid    <= 1'b0;
      rresp     <= RespOkay;
      rdata     <= '0;
    end else begin
      port_open <= 1'b1;

      // write address and data, in either order
      if (awvalid && awready) aw_held <= 1'b1;
      else if (write_done) aw_held <= 1'b0;
      if (wvalid && wready) w_held <= 1'b1;
      else if (write_done) w_held <= 1'b0;

      // write response
      if (write_done) begin
        bvalid <= 1'b1;
        bresp  <= reg_write_error ? RespSlvErr : RespOkay;
      end else if (bready) begin
        bvalid <= 1'b0;
      end

      // read
      if (arvalid && arready) ar_held <= 1'b1;
      else if (read_done) ar_held <= 1'b0;

      if (read_done) begin
        rvalid <= 1'b1;
        rresp  <= reg_read_error ? RespSlvErr : RespOkay;
        rdata  <= reg_read_error ? '0 : reg_read_data;
      end else if (rready) begin
        rvalid <= 1'b0;
      end
    end
  end

  // captured address and data
  always_ff @(posedge clk) begin
    if (awvalid && awready) reg_write_addr <= awaddr;
    if (wvalid && wready) reg_write_data <= wdata;
    if (arvalid && arready) reg_read_addr <= araddr;
  end

endmodule
