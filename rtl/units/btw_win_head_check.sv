module btw_win_head_check
  import btw_pkg::*;
  import btw_win_pkg::*;
(
    input  logic                                              record,
    input  logic            [  SlotWidth-1:0]                 slot,
    input  logic            [   SeqWidth-1:0]                 seq,
    input  logic            [NumSessions-1:0][  SeqWidth-1:0] commit_point,
    input  logic            [NumSessions-1:0][WindowSize-1:0] rows,
    input  logic                                              restart,
    input  logic            [  SlotWidth-1:0]                 restart_slot,
    input  logic            [   SeqWidth-1:0]                 restart_seq,
    output btw_win_offset_t                                   offset,
    output logic                                              unseen
);

  logic [SeqWidth-1:0] base;
  logic [SeqWidth-1:0] diff;

  // a command in the merge slot sets the commit point this cycle
  assign base = restart && restart_slot == slot ? restart_seq : commit_point[slot];
  assign diff = seq - base;

  assign offset.below = diff[SeqWidth-1];
  assign offset.distant = !diff[SeqWidth-1] && diff[SeqWidth-2:OffWidth] != '0;
  assign offset.off = diff[OffWidth-1:0];

  // not seen as the state stands now (the caller bounds the offset)
  assign unseen = record && !offset.below && !offset.distant && !rows[slot][seq[IdxWidth-1:0]];

endmodule
