module btw_tcp_tx_csum
  import btw_tcp_pkg::*;
(
    input logic clk,

    input logic [IpAddrWidth-1:0] local_ip,
    input logic [IpAddrWidth-1:0] remote_ip,
    input logic [  PortWidth-1:0] local_port,
    input logic [  PortWidth-1:0] remote_port,
    input logic [WindowWidth-1:0] window,
    input logic [   SeqWidth-1:0] seq,
    input logic [   SeqWidth-1:0] ack,
    input logic [           15:0] ip_length,
    input logic [           15:0] tcp_length,
    input logic [           15:0] offset_flags,
    input logic                   syn,
    input logic [   MssWidth-1:0] mss,
    input logic [   SumWidth-1:0] payload_sum,

    output logic [15:0] ip_csum,
    output logic [15:0] tcp_csum
);

  localparam logic [15:0] IpFixedWords = 16'h4500 + 16'h4000 + {IpTtl, IpProtoTcp};
  localparam logic [15:0] MssOptionKind = 16'h0204;

  logic [17:0] ip_a0;
  logic [17:0] ip_a1;
  logic [16:0] ip_b;
  logic [15:0] ip_fold;

  logic [17:0] tcp_a0;
  logic [17:0] tcp_a1;
  logic [17:0] tcp_a2;
  logic [17:0] tcp_a3;
  logic [17:0] tcp_a4;
  logic [19:0] tcp_b0;
  logic [19:0] tcp_b1;
  logic [20:0] tcp_c;
  logic [16:0] tcp_d;
  logic [15:0] tcp_fold;

  logic [15:0] option_kind;
  logic [15:0] option_mss;
  logic [18:0] ip_sum;

  assign option_kind = syn ? MssOptionKind : '0;
  assign option_mss = syn ? mss : '0;
  assign ip_sum = 19'(ip_a0) + 19'(ip_a1);

  // The frame's fields are stable from its first beat, and the IP checksum is
  // read at beat 3 and the TCP checksum at beat 6, so neither needs a valid bit.
  always_ff @(posedge clk) begin
    ip_a0 <= 18'(remote_ip[31:16]) + 18'(remote_ip[15:0]) + 18'(local_ip[31:16]);
    ip_a1 <= 18'(local_ip[15:0]) + 18'(ip_length) + 18'(IpFixedWords);
    ip_b <= 17'(ip_sum[15:0]) + 17'(ip_sum[18:16]);

    tcp_a0 <= 18'(local_ip[31:16]) + 18'(local_ip[15:0]) + 18'(remote_ip[31:16]);
    tcp_a1 <= 18'(remote_ip[15:0]) + 18'(local_port) + 18'(remote_port);
    tcp_a2 <= 18'(seq[31:16]) + 18'(seq[15:0]) + 18'(ack[31:16]);
    tcp_a3 <= 18'(ack[15:0]) + 18'(window) + 18'(payload_sum);
    tcp_a4 <= 18'(tcp_length) + 18'(offset_flags) + 18'(option_mss) + 18'(option_kind) +
        18'(IpProtoTcp);
    tcp_b0 <= 20'(tcp_a0) + 20'(tcp_a1) + 20'(tcp_a2);
    tcp_b1 <= 20'(tcp_a3) + 20'(tcp_a4);
    tcp_c <= 21'(tcp_b0) + 21'(tcp_b1);
    tcp_d <= 17'(tcp_c[15:0]) + 17'(tcp_c[20:16]);
    tcp_csum <= ~tcp_fold;
  end

  // the second fold cannot carry again
  assign ip_fold  = ip_b[15:0] + 16'(ip_b[16]);
  assign tcp_fold = tcp_d[15:0] + 16'(tcp_d[16]);
  assign ip_csum  = ~ip_fold;

endmodule
