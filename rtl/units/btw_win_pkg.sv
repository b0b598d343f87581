package btw_win_pkg;
  import btw_pkg::*;

  // window geometry
  localparam int IdxWidth = $clog2(WindowSize);
  localparam int OffWidth = IdxWidth + 1;
  localparam int PendCountWidth = $clog2(MaxRecords + 1);
  localparam int PosWidth = $clog2(MaxRecords);
  localparam int ParkIdxWidth = $clog2(ParkPerLine);

  // merge queues
  localparam int StampWidth = 4;
  localparam int LineQueueDepth = 8;
  localparam int LineQueueCountWidth = $clog2(LineQueueDepth + 1);

  // output queues
  localparam int VerdictQueueDepth = 8;
  localparam int EventQueueDepth = 8;
  localparam int EventQueueCountWidth = $clog2(EventQueueDepth + 1);
  localparam int EventRoomForLost = 6;

  // session states as the host reads them
  typedef enum logic [1:0] {
    SES_STATE_DISABLED = 2'd0,
    SES_STATE_LIVE     = 2'd1,
    SES_STATE_GAP      = 2'd2,
    SES_STATE_STALE    = 2'd3
  } btw_win_state_e;

  // op in the merge slot
  typedef enum logic [2:0] {
    MRG_NONE = 3'd0,
    MRG_REC  = 3'd1,
    MRG_VRD  = 3'd2,
    MRG_SES  = 3'd3,
    MRG_LOST = 3'd4
  } btw_win_op_e;

  // token waiting in a line queue
  typedef struct packed {
    logic         is_vrd;
    btw_rec_tok_t rec;
    btw_verdict_e vrd;
  } btw_win_tok_t;

  // the first two tokens a line queue holds from earlier cycles
  typedef struct packed {
    logic [LineQueueCountWidth-1:0] count;
    btw_win_tok_t [1:0]             tok;
    logic [1:0][StampWidth-1:0]     age;
  } btw_win_held_t;

  // a number against its session's commit point, taken before the merge
  typedef struct packed {
    logic                below;
    logic                distant;
    logic [OffWidth-1:0] off;
  } btw_win_offset_t;

  // rec.slot is the session of a record, command or loss declaration, and
  // rec.seq carries the first number of a session command
  typedef struct packed {
    btw_win_op_e     op;
    logic            line;
    btw_verdict_e    vrd;
    btw_ses_kind_e   ses_kind;
    btw_rec_tok_t    rec;
    btw_win_offset_t offset;
  } btw_win_op_t;

  // marks are kept as the position one past them, modulo twice the window,
  // so that they hold still while the commit point E moves
  typedef struct packed {
    logic                     enabled;
    logic                     stale;
    logic [SeqWidth-1:0]      commit_point;
    logic [OffWidth-1:0]      committed_end;
    logic [OffWidth-1:0]      top_end;
    logic [OffWidth-1:0]      timer_mark_end;
    logic [OffWidth-1:0]      holes;
    logic [OffWidth-1:0]      holes_committed;
    logic [OffWidth-1:0]      holes_marked;
    logic                     timer_run;
    logic [GapTimerWidth-1:0] timer_count;
  } btw_win_ses_t;

  // the open frame of a line. Its records that were accepted or parked take
  // places in order, and pend marks the places whose numbers it holds pending.
  typedef struct packed {
    logic                                open;
    logic [SlotWidth-1:0]                slot;
    logic [PendCountWidth-1:0]           count;
    logic [MaxRecords-1:0]               pend;
    logic [MaxRecords-1:0][OffWidth-1:0] pos;
    logic [OffWidth-1:0]                 mark_end;
    logic                                beyond;
    logic [SeqWidth-1:0]                 beyond_seq;
  } btw_win_frame_t;

  // copies parked on a line, all of the session of the other line's open
  // frame. Open copies belong to the line's own open frame, at place pos. A
  // replayed copy stays busy until its replay has been read out. The tops are
  // the ends of the highest open and passed copies.
  typedef struct packed {
    logic [ParkPerLine-1:0]               valid;
    logic [ParkPerLine-1:0]               open;
    logic [ParkPerLine-1:0]               busy;
    logic [ParkPerLine-1:0][OffWidth-1:0] off;
    logic [ParkPerLine-1:0][PosWidth-1:0] pos;
    logic [OffWidth-1:0]                  open_top_end;
    logic [OffWidth-1:0]                  passed_top_end;
  } btw_win_park_t;

  typedef logic [ParkPerLine-1:0] btw_win_copies_t;
  typedef logic [ParkIdxWidth-1:0] btw_win_copy_t;

  // a verdict waiting for the position pipeline, with the replays it caused
  typedef struct packed {
    logic                   verdict;
    btw_win_kind_e          kind;
    logic                   line;
    logic [SlotWidth-1:0]   slot;
    logic [ParkPerLine-1:0] replay;
    logic [ParkPerLine-1:0] replay_open;
  } btw_win_defer_t;

  // event before formatting, where a number found in the bitmap is given by
  // its slot and lies at or above the commit point in base
  typedef struct packed {
    btw_evt_type_e        kind;
    logic [SlotWidth-1:0] slot;
    logic [SeqWidth-1:0]  base;
    logic                 in_bitmap;
    logic                 found;
    logic [IdxWidth-1:0]  index;
    logic [OffWidth-1:0]  count;
  } btw_win_evt_t;

  typedef struct packed {
    btw_evt_type_e        kind;
    logic [SlotWidth-1:0] slot;
    logic [SeqWidth-1:0]  number;
    logic [OffWidth-1:0]  count;
  } btw_win_evt_entry_t;

  // what the merge slot decided
  typedef struct packed {
    logic                 accept;
    logic                 park;
    logic                 duplicate;
    logic                 disabled;
    logic                 verdict;
    logic                 verdict_good;
    logic                 stale_set;
    logic                 lost;
    logic [SlotWidth-1:0] slot;
    logic [1:0]           event_valid;
    btw_win_evt_t [1:0]   events;
  } btw_win_result_t;

  // numbers from the commit point up to a mark, the mark included
  function automatic logic [OffWidth-1:0] span(input logic [OffWidth-1:0] mark_end,
                                               input logic [OffWidth-1:0] commit_low);
    return mark_end - commit_low;
  endfunction

  function automatic logic [PendCountWidth-1:0] ones(input logic [MaxRecords-1:0] bits);
    logic [PendCountWidth-1:0] count = '0;
    for (int k = 0; k < MaxRecords; k++) count = count + PendCountWidth'(bits[k]);
    return count;
  endfunction

endpackage
