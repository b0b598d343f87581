// Whole 16-byte words from the message unit into the send buffer. The buffer
// is ready in its write cycles only.
interface btw_tcp_bufwr_if;
  import btw_tcp_pkg::*;

  logic valid;
  logic ready;
  logic [BufAddrWidth-1:0] addr;
  logic [BufDataBits-1:0] data;

  modport src(output valid, output addr, output data, input ready);
  modport sink(input valid, input addr, input data, output ready);
endinterface
