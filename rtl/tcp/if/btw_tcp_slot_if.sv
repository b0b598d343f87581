// A writer of payload slots (the message unit or the send buffer) and the
// transmit unit that owns the two slots.
interface btw_tcp_slot_if;
  import btw_tcp_pkg::*;

  // a free slot offered to this writer
  logic offer;
  logic [SlotIdWidth-1:0] offer_slot;

  // claim of the offered slot
  logic claim;
  btw_tcp_slot_kind_e claim_kind;
  logic [ConnWidth-1:0] claim_conn;
  logic [SeqWidth-1:0] claim_seq;
  logic [MsgLenWidth-1:0] claim_length;

  // payload, aligned to lane 0 of beat 0
  logic wr_valid;
  logic [SlotIdWidth-1:0] wr_slot;
  logic [SlotIndexWidth-1:0] wr_index;
  logic [DataWidth-1:0] wr_data;

  // whole payload written
  logic done;
  logic [SlotIdWidth-1:0] done_slot;
  logic [MsgLenWidth-1:0] done_length;
  logic [SumWidth-1:0] done_sum;
  logic done_held;

  // decision on a held message
  logic decide;
  logic [SlotIdWidth-1:0] decide_slot;
  logic decide_commit;

  // slot given back unsent (rejected message, aborted before done, bad read)
  logic drop;
  logic [SlotIdWidth-1:0] drop_slot;

  modport writer(
      input offer,
      input offer_slot,
      output claim,
      output claim_kind,
      output claim_conn,
      output claim_seq,
      output claim_length,
      output wr_valid,
      output wr_slot,
      output wr_index,
      output wr_data,
      output done,
      output done_slot,
      output done_length,
      output done_sum,
      output done_held,
      output decide,
      output decide_slot,
      output decide_commit,
      output drop,
      output drop_slot
  );

  modport tx(
      output offer,
      output offer_slot,
      input claim,
      input claim_kind,
      input claim_conn,
      input claim_seq,
      input claim_length,
      input wr_valid,
      input wr_slot,
      input wr_index,
      input wr_data,
      input done,
      input done_slot,
      input done_length,
      input done_sum,
      input done_held,
      input decide,
      input decide_slot,
      input decide_commit,
      input drop,
      input drop_slot
  );
endinterface
