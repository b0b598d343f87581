package btw_tcp_rx_pkg;
  import btw_tcp_pkg::*;

  // frame beats, enough for the longest IPv4 datagram behind a tag
  localparam int BeatWidth = 14;
  localparam int LenWidth = 16;
  localparam int PayStartWidth = 7;
  localparam int FloorWidth = LenWidth + 2;
  localparam int ByteCountWidth = 3;

  // the beat in the first parse stage
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic [BeatWidth-1:0] index;
    logic [DataWidth-1:0] data;
  } btw_tcp_rx_beat_t;

  // header of the frame in the parse stage; every field holds from the decision beat to the verdict
  typedef struct packed {
    logic                              matched;
    logic [NumConns-1:0]               conn_oh;
    logic [ConnWidth-1:0]              conn;
    btw_tcp_state_e                    state;
    logic [5:0]                        flags;
    logic [SeqWidth-1:0]               seq;
    logic [SeqWidth-1:0]               ack;
    logic [SeqWidth-1:0]               ack_before;
    logic [WindowWidth-1:0]            window;
    logic [LenWidth-1:0]               length;
    logic signed [FloorWidth-1:0]      fit_floor;
    logic [PayStartWidth-1:0]          pay_start;
    logic [LenWidth:0]                 pay_end;
    logic [NumConns-1:0][LenWidth-1:0] gap;
    logic [NumConns-1:0]               gap_small;
  } btw_tcp_rx_head_t;

  // strobes of the parse stage and the verdict rows at the last beat
  typedef struct packed {
    logic start;
    logic decide;
    logic clean;
    logic verdict;
    logic mac_bad;
    logic ip_bad;
    logic tcp_bad;
  } btw_tcp_rx_mark_t;

  // delivery of one segment, in frame beats of the parse stage
  typedef struct packed {
    logic                      deliver;
    logic [ConnWidth-1:0]      conn;
    logic [BeatWidth-1:0]      open_beat;
    logic [BeatWidth-1:0]      final_beat;
    logic [2:0]                shift;
    logic [ByteCountWidth-1:0] final_bytes;
  } btw_tcp_rx_plan_t;

  // one m_rx FIFO entry; bytes holds the byte count less one
  typedef struct packed {
    logic [ConnWidth-1:0]      dest;
    logic                      user;
    logic                      last;
    logic [ByteCountWidth-1:0] bytes;
    logic [DataWidth-1:0]      data;
  } btw_tcp_rx_entry_t;

endpackage
