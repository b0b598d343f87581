module btw_ctrl_host_bfm
  import btw_pkg::*;
(
    input logic clk,

    output logic [  HostAddrWidth-1:0] awaddr,
    output logic                       awvalid,
    input  logic                       awready,
    output logic [  HostDataWidth-1:0] wdata,
    output logic [HostDataWidth/8-1:0] wstrb,
    output logic                       wvalid,
    input  logic                       wready,
    input  logic [                1:0] bresp,
    input  logic                       bvalid,
    output logic                       bready,
    output logic [  HostAddrWidth-1:0] araddr,
    output logic                       arvalid,
    input  logic                       arready,
    input  logic [  HostDataWidth-1:0] rdata,
    input  logic [                1:0] rresp,
    input  logic                       rvalid,
    output logic                       rready
);

  // with random_timing clear, address and data go together and responses
  // are taken at once
  bit random_timing = 1'b1;

  initial begin
    awaddr  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  task automatic idle();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
  endtask

  task automatic send_address(input logic [HostAddrWidth-1:0] addr, input int delay);
    repeat (delay) @(posedge clk);
    awaddr  <= addr;
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    awaddr  <= HostAddrWidth'($urandom());
  endtask

  task automatic send_data(input logic [HostDataWidth-1:0] data, input int delay);
    repeat (delay) @(posedge clk);
    wdata  <= data;
    wstrb  <= 4'($urandom());
    wvalid <= 1'b1;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
    wdata  <= $urandom();
  endtask

  // address and data phases of a write, in a random order
  task automatic write_issue(input logic [HostAddrWidth-1:0] addr,
                             input logic [HostDataWidth-1:0] data);
    int address_delay = 0;
    int data_delay = 0;
    if (random_timing) begin
      unique case ($urandom_range(
          2, 0
      ))
        0: ;
        1: data_delay = $urandom_range(3, 1);
        default: address_delay = $urandom_range(3, 1);
      endcase
    end
    fork
      send_address(addr, address_delay);
      send_data(data, data_delay);
    join
  endtask

  // waits at most max_cycles for the write response
  task automatic write_response(input int max_cycles, output bit got, output logic [1:0] resp);
    int waited = 0;
    got  = 1'b0;
    resp = 2'bxx;
    if (random_timing) repeat ($urandom_range(2, 0)) @(posedge clk);
    bready <= 1'b1;
    while (!got && waited < max_cycles) begin
      @(posedge clk);
      waited++;
      if (bvalid) begin
        got  = 1'b1;
        resp = bresp;
      end
    end
    bready <= 1'b0;
  endtask

  task automatic write(input logic [HostAddrWidth-1:0] addr, input logic [HostDataWidth-1:0] data,
                       output logic [1:0] resp);
    bit got;
    write_issue(addr, data);
    write_response(2000, got, resp);
    if (!got) resp = 2'bxx;
  endtask

  task automatic read(input logic [HostAddrWidth-1:0] addr, output logic [HostDataWidth-1:0] data,
                      output logic [1:0] resp);
    if (random_timing) repeat ($urandom_range(2, 0)) @(posedge clk);
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    araddr  <= HostAddrWidth'($urandom());
    if (random_timing) repeat ($urandom_range(2, 0)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

endmodule
