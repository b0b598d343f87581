module btw_tcp_msg_in
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [DataWidth-1:0] s_msg_tdata,
    input  logic [KeepWidth-1:0] s_msg_tkeep,
    input  logic                 s_msg_tvalid,
    output logic                 s_msg_tready,
    input  logic                 s_msg_tlast,
    input  logic [          1:0] s_msg_tuser,
    input  logic [ConnWidth-1:0] s_msg_tdest,

    output logic                     msg_sts_valid,
    output logic [    ConnWidth-1:0] msg_sts_conn,
    output btw_tcp_outcome_e         msg_sts_outcome,
    output logic [     SeqWidth-1:0] msg_sts_seq,
    output logic [    MsgLenWidth:0] msg_sts_length,

    output logic [NumConns-1:0] conn_ready,

    btw_tcp_view_if.msg_in  view,
    btw_tcp_slot_if.writer  slot,
    btw_tcp_bufwr_if.src    bufwr,
    btw_tcp_stop_if.msg_in  stop,
    output btw_tcp_count_t  count
);
endmodule
