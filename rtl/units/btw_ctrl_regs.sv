module btw_ctrl_regs
  import btw_pkg::*;
#(
    parameter bit LineBEnable = 1'b1,
    parameter bit Coalesce    = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic                     write,
    input  logic [HostAddrWidth-1:0] write_addr,
    input  logic [HostDataWidth-1:0] write_data,
    output logic                     write_stall,
    output logic                     write_error,
    input  logic [HostAddrWidth-1:0] read_addr,
    output logic [HostDataWidth-1:0] read_data,
    output logic                     read_error,

    output btw_rx_line_cfg_t                           rx_cfg_a,
    output btw_rx_line_cfg_t                           rx_cfg_b,
    output logic             [  NumSessions-1:0][31:0] session_id,
    output logic             [GapTimerWidth-1:0]       gap_timer,
    output logic             [             15:0]       scrub_interval,
    output btw_tpl_cfg_t                               tpl,

    input  logic                         armed,
    input  logic                         arm,
    input  logic                         gap_inhibit,
    input  logic                         init_busy,
    input  logic                         msg_in_flight,
    input  logic [ NumSessions-1:0][1:0] session_state,
    output logic                         host_inhibit,
    output logic                         kill,
    output logic                         clordid_write,
    output logic [ClOrdIdWidth-1:0]      clordid_value,
    input  logic [ClOrdIdWidth-1:0]      clordid_next,

    output logic                                                         cmd_push,
    output logic        [                        7:0]                    cmd_push_op,
    output logic        [                CmdArgs-1:0][HostDataWidth-1:0] cmd_args,
    input  logic                                                         cmdq_full,
    input  logic        [$clog2(CmdQueueDepth+1)-1:0]                    cmd_pending,
    input  logic        [          HostDataWidth-1:0]                    cmd_done,
    input  btw_result_e                                                  cmd_result,
    input  logic        [             CmdResults-1:0][HostDataWidth-1:0] results,

    output logic                                     evq_pop,
    input  logic       [$clog2(EvtQueueDepth+1)-1:0] evq_count,
    input  btw_event_t                               evq_head,
    input  logic                                     evq_overflow_set,
    input  logic                                     index_lost_set,

    output logic [              6:0] counter_index,
    input  logic                     counter_mapped,
    input  logic [HostDataWidth-1:0] counter_value
);

  localparam logic [31:0] IdValue = 32'h4254_5701;
  localparam logic [7:0] CmdKill = 8'h0F;
  localparam int TplWords = TplBytes / 4;
  localparam int FieldRegs = 4;
  localparam logic [31:0] TplLengthMin = 32'd9;
  localparam logic [31:0] TplLengthMax = TplBytes;

  // register offsets
  localparam logic [HostAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [HostAddrWidth-1:0] AddrBuild = 12'h004;
  localparam logic [HostAddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [HostAddrWidth-1:0] AddrStatusClear = 12'h00C;
  localparam logic [HostAddrWidth-1:0] AddrGapTimer = 12'h010;
  localparam logic [HostAddrWidth-1:0] AddrScrubInterval = 12'h014;
  localparam logic [HostAddrWidth-1:0] AddrClOrdId = 12'h018;
  localparam logic [HostAddrWidth-1:0] AddrSideCodes = 12'h01C;
  localparam logic [HostAddrWidth-1:0] AddrTplLength = 12'h020;
  localparam logic [HostAddrWidth-1:0] AddrFieldFirst = 12'h024;
  localparam logic [HostAddrWidth-1:0] AddrFieldLast = 12'h030;
  localparam logic [HostAddrWidth-1:0] AddrSessionState = 12'h034;
  localparam logic [HostAddrWidth-1:0] AddrCmdArgFirst = 12'h040;
  localparam logic [HostAddrWidth-1:0] AddrCmdArgLast = 12'h05C;
  localparam logic [HostAddrWidth-1:0] AddrCmdOp = 12'h060;
  localparam logic [HostAddrWidth-1:0] AddrCmdPending = 12'h064;
  localparam logic [HostAddrWidth-1:0] AddrCmdDone = 12'h068;
  localparam logic [HostAddrWidth-1:0] AddrCmdResult = 12'h06C;
  localparam logic [HostAddrWidth-1:0] AddrResultFirst = 12'h070;
  localparam logic [HostAddrWidth-1:0] AddrResultLast = 12'h08C;
  localparam logic [HostAddrWidth-1:0] AddrEvqCount = 12'h090;
  localparam logic [HostAddrWidth-1:0] AddrEvqWordFirst = 12'h094;
  localparam logic [HostAddrWidth-1:0] AddrEvqWordLast = 12'h0A0;
  localparam logic [HostAddrWidth-1:0] AddrEvqPop = 12'h0A4;
  localparam logic [HostAddrWidth-1:0] AddrLineFirst = 12'h100;
  localparam logic [HostAddrWidth-1:0] AddrLineLast = 12'h17C;
  localparam logic [HostAddrWidth-1:0] AddrSessionIdFirst = 12'h180;
  localparam logic [HostAddrWidth-1:0] AddrSessionIdLast = 12'h19C;
  localparam logic [HostAddrWidth-1:0] AddrCounterFirst = 12'h200;
  localparam logic [HostAddrWidth-1:0] AddrCounterLast = 12'h3FC;
  localparam logic [HostAddrWidth-1:0] AddrTemplateFirst = 12'h400;
  localparam logic [HostAddrWidth-1:0] AddrTemplateLast = 12'h47C;

  // status bits
  localparam int StatusInitBusy = 0;
  localparam int StatusArmed = 1;
  localparam int StatusInhibit = 2;
  localparam int StatusGapInhibit = 3;
  localparam int StatusEvqOverflow = 4;
  localparam int StatusOptIndexLost = 5;
  localparam int StatusMsgInFlight = 6;
  localparam int StatusCmdqFull = 7;

  // field register bits
  localparam int FieldLittleBit = 8;
  localparam int FieldEnableBit = 31;

  typedef enum logic [4:0] {
    REG_UNMAPPED,
    REG_ID,
    REG_BUILD,
    REG_STATUS,
    REG_STATUS_CLEAR,
    REG_GAP_TIMER,
    REG_SCRUB_INTERVAL,
    REG_CLORDID,
    REG_SIDE_CODES,
    REG_TPL_LENGTH,
    REG_FIELD,
    REG_SESSION_STATE,
    REG_CMD_ARG,
    REG_CMD_OP,
    REG_CMD_PENDING,
    REG_CMD_DONE,
    REG_CMD_RESULT,
    REG_RESULT,
    REG_EVQ_COUNT,
    REG_EVQ_WORD,
    REG_EVQ_POP,
    REG_LINE_IP,
    REG_LINE_PORT,
    REG_SESSION_ID,
    REG_COUNTER,
    REG_TEMPLATE
  } reg_kind_e;

  typedef struct packed {
    reg_kind_e  kind;
    logic [6:0] index;
  } reg_sel_t;

  function automatic reg_sel_t decode(input logic [HostAddrWidth-1:0] addr);
    reg_sel_t sel;
    sel.kind  = REG_UNMAPPED;
    sel.index = addr[8:2];
    if (addr[1:0] == 2'b00) begin
      if (addr == AddrId) sel.kind = REG_ID;
      else if (addr == AddrBuild) sel.kind = REG_BUILD;
      else if (addr == AddrStatus) sel.kind = REG_STATUS;
      else if (addr == AddrStatusClear) sel.kind = REG_STATUS_CLEAR;
      else if (addr == AddrGapTimer) sel.kind = REG_GAP_TIMER;
      else if (addr == AddrScrubInterval) sel.kind = REG_SCRUB_INTERVAL;
      else if (addr == AddrClOrdId) sel.kind = REG_CLORDID;
      else if (addr == AddrSideCodes) sel.kind = REG_SIDE_CODES;
      else if (addr == AddrTplLength) sel.kind = REG_TPL_LENGTH;
      else if (addr == AddrSessionState) sel.kind = REG_SESSION_STATE;
      else if (addr == AddrCmdOp) sel.kind = REG_CMD_OP;
      else if (addr == AddrCmdPending) sel.kind = REG_CMD_PENDING;
      else if (addr == AddrCmdDone) sel.kind = REG_CMD_DONE;
      else if (addr == AddrCmdResult) sel.kind = REG_CMD_RESULT;
      else if (addr == AddrEvqCount) sel.kind = REG_EVQ_COUNT;
      else if (addr == AddrEvqPop) sel.kind = REG_EVQ_POP;
      else if (addr >= AddrFieldFirst && addr <= AddrFieldLast) begin
        sel.kind  = REG_FIELD;
        sel.index = 7'((addr - AddrFieldFirst) >> 2);
      end else if (addr >= AddrCmdArgFirst && addr <= AddrCmdArgLast) begin
        sel.kind  = REG_CMD_ARG;
        sel.index = 7'((addr - AddrCmdArgFirst) >> 2);
      end else if (addr >= AddrResultFirst && addr <= AddrResultLast) begin
        sel.kind  = REG_RESULT;
        sel.index = 7'((addr - AddrResultFirst) >> 2);
      end else if (addr >= AddrEvqWordFirst && addr <= AddrEvqWordLast) begin
        sel.kind  = REG_EVQ_WORD;
        sel.index = 7'((addr - AddrEvqWordFirst) >> 2);
      end else if (addr >= AddrLineFirst && addr <= AddrLineLast) begin
        // line in address bit 6, slot in bits 5:3, port in bit 2
        sel.kind  = addr[2] ? REG_LINE_PORT : REG_LINE_IP;
        sel.index = 7'(addr[6:3]);
      end else if (addr >= AddrSessionIdFirst && addr <= AddrSessionIdLast) begin
        sel.kind  = REG_SESSION_ID;
        sel.index = 7'(addr[4:2]);
      end else if (addr >= AddrCounterFirst && addr <= AddrCounterLast) begin
        sel.kind = REG_COUNTER;
      end else if (addr >= AddrTemplateFirst && addr <= AddrTemplateLast) begin
        sel.kind  = REG_TEMPLATE;
        sel.index = 7'(addr[6:2]);
      end
    end
    return sel;
  endfunction

  // stored registers
  logic [GapTimerWidth-1:0] gap_timer_q;
  logic [15:0] scrub_interval_q;
  logic [7:0] buy_code_q;
  logic [7:0] sell_code_q;
  logic [7:0] tpl_length_q;
  btw_field_cfg_t [FieldRegs-1:0] field_q;
  logic [TplWords-1:0][31:0] template_q;
  logic [NumLines-1:0][NumSessions-1:0][31:0] line_ip_q;
  logic [NumLines-1:0][NumSessions-1:0][15:0] line_port_q;
  logic [NumSessions-1:0][31:0] session_id_q;
  logic [CmdArgs-1:0][HostDataWidth-1:0] cmd_args_q;
  logic evq_overflow_q;
  logic opt_index_lost_q;

  // write decode
  reg_sel_t write_sel;
  logic template_locked;
  logic length_bad;
  logic write_take;
  logic is_kill;

  assign write_sel = decode(write_addr);
  assign template_locked = armed || arm || msg_in_flight;
  assign length_bad = write_data < TplLengthMin || write_data > TplLengthMax;
  assign is_kill = write_data[7:0] == CmdKill;

  // a doorbell into a full queue waits here until a slot frees
  assign write_stall = write && write_sel.kind == REG_CMD_OP && !is_kill && cmdq_full;
  assign write_take = write && !write_stall;

  always_comb begin
    case (write_sel.kind)
      REG_STATUS_CLEAR, REG_GAP_TIMER, REG_SCRUB_INTERVAL, REG_CMD_ARG, REG_CMD_OP, REG_EVQ_POP,
          REG_LINE_IP, REG_LINE_PORT, REG_SESSION_ID:
      write_error = 1'b0;
      REG_CLORDID, REG_SIDE_CODES, REG_FIELD, REG_TEMPLATE: write_error = template_locked;
      REG_TPL_LENGTH: write_error = template_locked || length_bad;
      REG_UNMAPPED, REG_ID, REG_BUILD, REG_STATUS, REG_SESSION_STATE, REG_CMD_PENDING, REG_CMD_DONE,
          REG_CMD_RESULT, REG_RESULT, REG_EVQ_COUNT, REG_EVQ_WORD, REG_COUNTER:
      write_error = 1'b1;
      default: write_error = 1'b1;
    endcase
  end

  logic write_ok;
  assign write_ok = write_take && !write_error;

  // Doorbells and pops are never refused, so their pulses leave out the
  // lock checks, which start at input ports late in the cycle.
  assign kill = write_take && write_sel.kind == REG_CMD_OP && is_kill;
  assign cmd_push = write_take && write_sel.kind == REG_CMD_OP && !is_kill;
  assign cmd_push_op = write_data[7:0];
  assign evq_pop = write_take && write_sel.kind == REG_EVQ_POP;
  assign clordid_write = write_ok && write_sel.kind == REG_CLORDID;
  assign clordid_value = write_data;

  // configuration writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_timer_q      <= '0;
      scrub_interval_q <= '0;
      buy_code_q       <= '0;
      sell_code_q      <= '0;
      tpl_length_q     <= '0;
      field_q          <= '0;
      template_q       <= '0;
      line_ip_q        <= '0;
      line_port_q      <= '0;
      session_id_q     <= '0;
      cmd_args_q       <= '0;
    end else if (write_ok) begin
      case (write_sel.kind)
        REG_GAP_TIMER: gap_timer_q <= write_data;
        REG_SCRUB_INTERVAL: scrub_interval_q <= write_data[15:0];
        REG_SIDE_CODES: begin
          buy_code_q  <= write_data[7:0];
          sell_code_q <= write_data[15:8];
        end
        REG_TPL_LENGTH: tpl_length_q <= write_data[7:0];
        REG_FIELD: begin
          field_q[write_sel.index[1:0]].enable        <= write_data[FieldEnableBit];
          field_q[write_sel.index[1:0]].little_endian <= write_data[FieldLittleBit];
          field_q[write_sel.index[1:0]].offset        <= write_data[TplOffsetWidth-1:0];
        end
        REG_TEMPLATE: template_q[write_sel.index[4:0]] <= write_data;
        REG_LINE_IP: line_ip_q[write_sel.index[3]][write_sel.index[2:0]] <= write_data;
        REG_LINE_PORT: line_port_q[write_sel.index[3]][write_sel.index[2:0]] <= write_data[15:0];
        REG_SESSION_ID: session_id_q[write_sel.index[2:0]] <= write_data;
        REG_CMD_ARG: cmd_args_q[write_sel.index[2:0]] <= write_data;
        REG_UNMAPPED, REG_ID, REG_BUILD, REG_STATUS, REG_STATUS_CLEAR, REG_CLORDID, REG_SESSION_STATE,
            REG_CMD_OP, REG_CMD_PENDING, REG_CMD_DONE, REG_CMD_RESULT, REG_RESULT, REG_EVQ_COUNT,
            REG_EVQ_WORD, REG_EVQ_POP, REG_COUNTER:
        ;
        default: ;
      endcase
    end
  end

  // sticky status
  logic clear_overflow;
  logic clear_index_lost;

  assign clear_overflow = write_ok && write_sel.kind == REG_STATUS_CLEAR &&
      write_data[StatusEvqOverflow];
  assign clear_index_lost = write_ok && write_sel.kind == REG_STATUS_CLEAR &&
      write_data[StatusOptIndexLost];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evq_overflow_q   <= 1'b0;
      opt_index_lost_q <= 1'b0;
    end else begin
      // a new loss in the cycle of the clear keeps the bit set
      evq_overflow_q   <= evq_overflow_set || (evq_overflow_q && !clear_overflow);
      opt_index_lost_q <= index_lost_set || (opt_index_lost_q && !clear_index_lost);
    end
  end

  assign host_inhibit = evq_overflow_q || opt_index_lost_q;

  // outputs to the units
  assign cmd_args = cmd_args_q;
  assign gap_timer = gap_timer_q;
  assign scrub_interval = scrub_interval_q;
  assign session_id = session_id_q;
  assign rx_cfg_a.ip_addr = line_ip_q[LineA];
  assign rx_cfg_a.udp_port = line_port_q[LineA];
  assign rx_cfg_b.ip_addr = line_ip_q[LineB];
  assign rx_cfg_b.udp_port = line_port_q[LineB];
  assign tpl.length = tpl_length_q;
  assign tpl.buy_code = buy_code_q;
  assign tpl.sell_code = sell_code_q;
  assign tpl.side = field_q[0];
  assign tpl.qty = field_q[1];
  assign tpl.clordid = field_q[2];
  assign tpl.instrument = field_q[3];

  for (genvar i = 0; i < TplBytes; i++) begin : g_template_byte
    assign tpl.bytes[i] = template_q[i/4][8*(i%4)+:8];
  end

  // read mux
  reg_sel_t read_sel;
  logic [HostDataWidth-1:0] status;
  btw_field_cfg_t read_field;

  assign read_sel = decode(read_addr);
  assign counter_index = read_sel.index;
  assign read_field = field_q[read_sel.index[1:0]];

  always_comb begin
    status                     = '0;
    status[StatusInitBusy]     = init_busy;
    status[StatusArmed]        = armed;
    status[StatusInhibit]      = gap_inhibit || host_inhibit;
    status[StatusGapInhibit]   = gap_inhibit;
    status[StatusEvqOverflow]  = evq_overflow_q;
    status[StatusOptIndexLost] = opt_index_lost_q;
    status[StatusMsgInFlight]  = msg_in_flight;
    status[StatusCmdqFull]     = cmdq_full;
  end

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    case (read_sel.kind)
      REG_ID: read_data = IdValue;
      REG_BUILD: read_data = {30'b0, Coalesce, LineBEnable};
      REG_STATUS: read_data = status;
      REG_GAP_TIMER: read_data = gap_timer_q;
      REG_SCRUB_INTERVAL: read_data = 32'(scrub_interval_q);
      REG_CLORDID: read_data = clordid_next;
      REG_SIDE_CODES: read_data = {16'b0, sell_code_q, buy_code_q};
      REG_TPL_LENGTH: read_data = 32'(tpl_length_q);
      REG_FIELD: begin
        read_data[FieldEnableBit]     = read_field.enable;
        read_data[FieldLittleBit]     = read_field.little_endian;
        read_data[TplOffsetWidth-1:0] = read_field.offset;
      end
      REG_SESSION_STATE: read_data = 32'(session_state);
      REG_CMD_ARG: read_data = cmd_args_q[read_sel.index[2:0]];
      REG_CMD_PENDING: read_data = 32'(cmd_pending);
      REG_CMD_DONE: read_data = cmd_done;
      REG_CMD_RESULT: read_data = 32'(cmd_result);
      REG_RESULT: read_data = results[read_sel.index[2:0]];
      REG_EVQ_COUNT: read_data = 32'(evq_count);
      REG_EVQ_WORD: begin
        case (read_sel.index[1:0])
          2'd0: read_data = evq_head.w0;
          2'd1: read_data = evq_head.w1;
          2'd2: read_data = evq_head.w2;
          default: read_data = evq_head.w3;
        endcase
      end
      REG_LINE_IP: read_data = line_ip_q[read_sel.index[3]][read_sel.index[2:0]];
      REG_LINE_PORT: read_data = 32'(line_port_q[read_sel.index[3]][read_sel.index[2:0]]);
      REG_SESSION_ID: read_data = session_id_q[read_sel.index[2:0]];
      REG_COUNTER: begin
        read_data  = counter_value;
        read_error = !counter_mapped;
      end
      REG_TEMPLATE: read_data = template_q[read_sel.index[4:0]];
      REG_STATUS_CLEAR, REG_CMD_OP, REG_EVQ_POP: read_data = '0;
      REG_UNMAPPED: read_error = 1'b1;
      default: read_error = 1'b1;
    endcase
  end

endmodule
