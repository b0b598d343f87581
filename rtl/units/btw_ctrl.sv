module btw_ctrl
  import btw_pkg::*;
#(
    parameter bit LineBEnable = 1'b1,
    parameter bit Coalesce    = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic [  HostAddrWidth-1:0] awaddr,
    input  logic                       awvalid,
    output logic                       awready,
    input  logic [  HostDataWidth-1:0] wdata,
    input  logic [HostDataWidth/8-1:0] wstrb,
    input  logic                       wvalid,
    output logic                       wready,
    output logic [                1:0] bresp,
    output logic                       bvalid,
    input  logic                       bready,
    input  logic [  HostAddrWidth-1:0] araddr,
    input  logic                       arvalid,
    output logic                       arready,
    output logic [  HostDataWidth-1:0] rdata,
    output logic [                1:0] rresp,
    output logic                       rvalid,
    input  logic                       rready,

    output logic irq,

    output btw_rx_line_cfg_t                           rx_cfg_a,
    output btw_rx_line_cfg_t                           rx_cfg_b,
    output logic             [  NumSessions-1:0][31:0] session_id,
    output logic             [GapTimerWidth-1:0]       gap_timer,
    output logic             [             15:0]       scrub_interval,
    output btw_tpl_cfg_t                               tpl,

    btw_ses_if.ctrl          ses,
    btw_opt_host_if.ctrl     opt,
    btw_host_if.ctrl         host,
    btw_evt_if.ctrl          evt_win,
    btw_evt_if.buffered_ctrl evt_pos,
    btw_evt_if.ctrl          evt_lot,
    btw_evt_if.ctrl          evt_tx,
    btw_evt_if.ctrl          evt_queue,

    output logic                    kill,
    output logic                    arm,
    input  logic                    armed,
    output logic                    clordid_write,
    output logic [ClOrdIdWidth-1:0] clordid_value,
    input  logic [ClOrdIdWidth-1:0] clordid_next,
    input  logic                    gap_inhibit,
    output logic                    host_inhibit,

    input logic [NumSessions-1:0][1:0] session_state,
    input logic                        init_busy,
    input logic                        msg_in_flight,

    input logic [  RxCounters-1:0] rx_cnt_a,
    input logic [  RxCounters-1:0] rx_cnt_b,
    input logic [ WinCounters-1:0] win_cnt,
    input logic [ EccCounters-1:0] ecc_cnt,
    input logic [PipeCounters-1:0] pipe_cnt
);

  // every write writes the whole word
  // verilator lint_off UNUSEDSIGNAL
  logic [HostDataWidth/8-1:0] unused_wstrb;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_wstrb = wstrb;

  // host port
  logic reg_write;
  logic [HostAddrWidth-1:0] reg_write_addr;
  logic [HostDataWidth-1:0] reg_write_data;
  logic reg_write_stall;
  logic reg_write_error;
  logic [HostAddrWidth-1:0] reg_read_addr;
  logic [HostDataWidth-1:0] reg_read_data;
  logic reg_read_error;

  btw_ctrl_axil u_axil (
      .clk            (clk),
      .rst_n          (rst_n),
      .awaddr         (awaddr),
      .awvalid        (awvalid),
      .awready        (awready),
      .wdata          (wdata),
      .wvalid         (wvalid),
      .wready         (wready),
      .bresp          (bresp),
      .bvalid         (bvalid),
      .bready         (bready),
      .araddr         (araddr),
      .arvalid        (arvalid),
      .arready        (arready),
      .rdata          (rdata),
      .rresp          (rresp),
      .rvalid         (rvalid),
      .rready         (rready),
      .reg_write      (reg_write),
      .reg_write_addr (reg_write_addr),
      .reg_write_data (reg_write_data),
      .reg_write_stall(reg_write_stall),
      .reg_write_error(reg_write_error),
      .reg_read_addr  (reg_read_addr),
      .reg_read_data  (reg_read_data),
      .reg_read_error (reg_read_error)
  );

  // registers
  logic cmd_push;
  logic [7:0] cmd_push_op;
  logic [CmdArgs-1:0][HostDataWidth-1:0] cmd_args;
  logic cmdq_full;
  logic [$clog2(CmdQueueDepth+1)-1:0] cmd_pending;
  logic [HostDataWidth-1:0] cmd_done;
  btw_result_e cmd_result;
  logic [CmdResults-1:0][HostDataWidth-1:0] results;
  logic evq_pop;
  logic [$clog2(EvtQueueDepth+1)-1:0] evq_count;
  btw_event_t evq_head;
  logic evq_overflow;
  logic index_lost;
  logic [6:0] counter_index;
  logic counter_mapped;
  logic [HostDataWidth-1:0] counter_value;

  btw_ctrl_regs #(
      .LineBEnable(LineBEnable),
      .Coalesce   (Coalesce)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .write           (reg_write),
      .write_addr      (reg_write_addr),
      .write_data      (reg_write_data),
      .write_stall     (reg_write_stall),
      .write_error     (reg_write_error),
      .read_addr       (reg_read_addr),
      .read_data       (reg_read_data),
      .read_error      (reg_read_error),
      .rx_cfg_a        (rx_cfg_a),
      .rx_cfg_b        (rx_cfg_b),
      .session_id      (session_id),
      .gap_timer       (gap_timer),
      .scrub_interval  (scrub_interval),
      .tpl             (tpl),
      .armed           (armed),
      .arm             (arm),
      .gap_inhibit     (gap_inhibit),
      .init_busy       (init_busy),
      .msg_in_flight   (msg_in_flight),
      .session_state   (session_state),
      .host_inhibit    (host_inhibit),
      .kill            (kill),
      .clordid_write   (clordid_write),
      .clordid_value   (clordid_value),
      .clordid_next    (clordid_next),
      .cmd_push        (cmd_push),
      .cmd_push_op     (cmd_push_op),
      .cmd_args        (cmd_args),
      .cmdq_full       (cmdq_full),
      .cmd_pending     (cmd_pending),
      .cmd_done        (cmd_done),
      .cmd_result      (cmd_result),
      .results         (results),
      .evq_pop         (evq_pop),
      .evq_count       (evq_count),
      .evq_head        (evq_head),
      .evq_overflow_set(evq_overflow),
      .index_lost_set  (index_lost),
      .counter_index   (counter_index),
      .counter_mapped  (counter_mapped),
      .counter_value   (counter_value)
  );

  // command queue and executor
  logic head_valid;
  logic [7:0] head_op;
  logic [CmdArgs-1:0][HostDataWidth-1:0] head_args;
  logic head_busy;
  logic cmd_pop;

  btw_ctrl_cmdq u_cmdq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (cmd_push),
      .push_op   (cmd_push_op),
      .push_args (cmd_args),
      .full      (cmdq_full),
      .count     (cmd_pending),
      .kill      (kill),
      .head_busy (head_busy),
      .pop       (cmd_pop),
      .head_valid(head_valid),
      .head_op   (head_op),
      .head_args (head_args)
  );

  btw_ctrl_exec u_exec (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_busy (init_busy),
      .kill      (kill),
      .tpl_length(tpl.length),
      .head_valid(head_valid),
      .head_op   (head_op),
      .head_args (head_args),
      .head_busy (head_busy),
      .pop       (cmd_pop),
      .ses       (ses),
      .opt       (opt),
      .host      (host),
      .arm       (arm),
      .cmd_done  (cmd_done),
      .cmd_result(cmd_result),
      .results   (results)
  );

  // event queue
  logic evt_drop_inc;
  logic evq_corr_inc;
  logic evq_uncorr_inc;

  btw_ctrl_evq u_evq (
      .clk       (clk),
      .rst_n     (rst_n),
      .evt_win   (evt_win),
      .evt_pos   (evt_pos),
      .evt_lot   (evt_lot),
      .evt_tx    (evt_tx),
      .evt_queue (evt_queue),
      .pop       (evq_pop),
      .count     (evq_count),
      .head      (evq_head),
      .overflow  (evq_overflow),
      .index_lost(index_lost),
      .drop_inc  (evt_drop_inc),
      .corr_inc  (evq_corr_inc),
      .uncorr_inc(evq_uncorr_inc)
  );

  assign irq = evq_count != '0;

  // counters
  logic [ EccCounters-1:0] ecc_inc;
  logic [PipeCounters-1:0] pipe_inc;

  always_comb begin
    ecc_inc = ecc_cnt;
    ecc_inc[CNT_ECC_EVQ_CORR] = ecc_cnt[CNT_ECC_EVQ_CORR] || evq_corr_inc;
    ecc_inc[CNT_ECC_EVQ_UNCORR] = ecc_cnt[CNT_ECC_EVQ_UNCORR] || evq_uncorr_inc;
    pipe_inc = pipe_cnt;
    pipe_inc[CNT_PIPE_EVT_DROP] = pipe_cnt[CNT_PIPE_EVT_DROP] || evt_drop_inc;
  end

  btw_ctrl_counters u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_a_inc   (rx_cnt_a),
      .rx_b_inc   (rx_cnt_b),
      .win_inc    (win_cnt),
      .ecc_inc    (ecc_inc),
      .pipe_inc   (pipe_inc),
      .read_index (counter_index),
      .read_mapped(counter_mapped),
      .read_value (counter_value)
  );

endmodule
