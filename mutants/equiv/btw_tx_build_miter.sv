module btw_tx_build_miter
  import btw_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         start,
    input btw_order_t                                   order,
    input logic         [UndoEntries-1:0]               pending,
    input logic         [UndoEntries-1:0]               failed,
    input logic         [UndoEntries-1:0][UndWidth-1:0] und,
    input logic                                         kill,
    input btw_tpl_cfg_t                                 tpl,
    input logic                                         m_tready
);

  typedef struct packed {
    logic                busy;
    logic                done;
    logic                done_commit;
    logic [UndWidth-1:0] done_und;
    logic                hop_valid;
    btw_hedge_op_t       hop_op;
    logic                evt_valid;
    btw_event_t          event_data;
    logic [63:0]         m_tdata;
    logic [7:0]          m_tkeep;
    logic                m_tvalid;
    logic                m_tlast;
    logic                m_tuser;
    logic                msg_in_flight;
    logic                committed_inc;
    logic                aborted_inc;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  // original unit
  btw_ord_if original_ord ();
  btw_dep_if original_dep ();
  btw_hop_if original_hop ();
  btw_evt_if original_evt ();

  assign original_ord.start = start;
  assign original_ord.order = order;
  assign original_dep.pending = pending;
  assign original_dep.failed = failed;
  assign original_dep.und = und;

  btw_tx_build u_original (
      .clk          (clk),
      .rst_n        (rst_n),
      .ord          (original_ord),
      .dep          (original_dep),
      .hop          (original_hop),
      .kill         (kill),
      .tpl          (tpl),
      .m_tdata      (original.m_tdata),
      .m_tkeep      (original.m_tkeep),
      .m_tvalid     (original.m_tvalid),
      .m_tlast      (original.m_tlast),
      .m_tuser      (original.m_tuser),
      .m_tready     (m_tready),
      .evt          (original_evt),
      .msg_in_flight(original.msg_in_flight),
      .committed_inc(original.committed_inc),
      .aborted_inc  (original.aborted_inc)
  );

  assign original.busy = original_ord.busy;
  assign original.done = original_ord.done;
  assign original.done_commit = original_ord.done_commit;
  assign original.done_und = original_ord.done_und;
  assign original.hop_valid = original_hop.valid;
  assign original.hop_op = original_hop.op;
  assign original.evt_valid = original_evt.valid;
  assign original.event_data = original_evt.event_data;

  // mutated copy
  btw_ord_if mutant_ord ();
  btw_dep_if mutant_dep ();
  btw_hop_if mutant_hop ();
  btw_evt_if mutant_evt ();

  assign mutant_ord.start = start;
  assign mutant_ord.order = order;
  assign mutant_dep.pending = pending;
  assign mutant_dep.failed = failed;
  assign mutant_dep.und = und;

  btw_tx_build_mutant u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .ord          (mutant_ord),
      .dep          (mutant_dep),
      .hop          (mutant_hop),
      .kill         (kill),
      .tpl          (tpl),
      .m_tdata      (mutant.m_tdata),
      .m_tkeep      (mutant.m_tkeep),
      .m_tvalid     (mutant.m_tvalid),
      .m_tlast      (mutant.m_tlast),
      .m_tuser      (mutant.m_tuser),
      .m_tready     (m_tready),
      .evt          (mutant_evt),
      .msg_in_flight(mutant.msg_in_flight),
      .committed_inc(mutant.committed_inc),
      .aborted_inc  (mutant.aborted_inc)
  );

  assign mutant.busy = mutant_ord.busy;
  assign mutant.done = mutant_ord.done;
  assign mutant.done_commit = mutant_ord.done_commit;
  assign mutant.done_und = mutant_ord.done_und;
  assign mutant.hop_valid = mutant_hop.valid;
  assign mutant.hop_op = mutant_hop.op;
  assign mutant.evt_valid = mutant_evt.valid;
  assign mutant.event_data = mutant_evt.event_data;

  // one reset cycle, then every input is free, reset included
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assume property (@(posedge clk) started || !rst_n);

  always_comb begin
    if (started) assert (original == mutant);
  end

endmodule
