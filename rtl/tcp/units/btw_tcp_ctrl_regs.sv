module btw_tcp_ctrl_regs
  import btw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     write,
    input  logic [HostAddrWidth-1:0] write_addr,
    input  logic [HostDataWidth-1:0] write_data,
    output logic                     write_error,
    input  logic                     read_take,
    input  logic [HostAddrWidth-1:0] read_addr,
    output logic [HostDataWidth-1:0] read_data,
    output logic                     read_error,

    btw_tcp_view_if.ctrl view,
    btw_tcp_cmd_if.ctrl  cmd,

    input  btw_tcp_event_t                                      evq_head,
    input  logic                                                evq_empty,
    input  logic                                                evq_lost,
    output logic                                                evq_pop,
    input  logic           [NumCounters-1:0][HostDataWidth-1:0] counters,
    output logic           [            1:0]                    irq_enable,
    output logic                                                evq_overflow
);

  localparam logic [TickWidth-1:0] TickReset = TickWidth'(390);
  localparam logic [FrameLenWidth-1:0] MaxFrameReset = FrameLenWidth'(1514);
  localparam int MaxFrameMinBits = 6;
  localparam logic [HostAddrWidth-1:0] CounterLast =
      RegCounterBase + HostAddrWidth'(4 * (NumCounters - 1));
  localparam logic [HostAddrWidth-1:0] ConnSpaceLast =
      RegConnBase + HostAddrWidth'(NumConns * ConnStride - 4);
  localparam int StatusEvqOverflow = 0;
  localparam int EvtValidBit = 31;
  localparam int EvtCodeLsb = 24;
  localparam int EvtConnLsb = 16;
  localparam int StateTakesBit = 8;
  localparam int CommandLsb = 8;

  typedef enum logic [3:0] {
    SelUnmapped,
    SelId,
    SelStatus,
    SelTick,
    SelMaxFrame,
    SelIrqEnable,
    SelCommand,
    SelEvtHead,
    SelEvtValue,
    SelEvtPop,
    SelCounter,
    SelConnCfg,
    SelConnStatus
  } reg_kind_e;

  typedef struct packed {
    reg_kind_e kind;
    logic [ConnWidth-1:0] conn;
    logic [6:0] offset;
  } reg_sel_t;

  function automatic reg_sel_t decode(input logic [HostAddrWidth-1:0] addr);
    reg_sel_t sel;
    sel.kind   = SelUnmapped;
    sel.conn   = addr[9:7];
    sel.offset = addr[6:0];
    if (addr[1:0] == 2'b00) begin
      if (addr >= RegConnBase && addr <= ConnSpaceLast) begin
        if (addr[6:0] <= ConnRetry) sel.kind = SelConnCfg;
        else if (addr[6:0] >= ConnState && addr[6:0] <= ConnRetries) sel.kind = SelConnStatus;
      end else if (addr >= RegCounterBase && addr <= CounterLast) begin
        sel.kind = SelCounter;
      end else begin
        case (addr)
          RegId: sel.kind = SelId;
          RegStatus: sel.kind = SelStatus;
          RegTick: sel.kind = SelTick;
          RegMaxFrame: sel.kind = SelMaxFrame;
          RegIrqEnable: sel.kind = SelIrqEnable;
          RegCommand: sel.kind = SelCommand;
          RegEvtHead: sel.kind = SelEvtHead;
          RegEvtValue: sel.kind = SelEvtValue;
          RegEvtPop: sel.kind = SelEvtPop;
          default: sel.kind = SelUnmapped;
        endcase
      end
    end
    return sel;
  endfunction

  // write decode
  reg_sel_t write_sel;
  btw_tcp_cmd_e write_cmd;
  logic max_frame_ok;
  logic conn_closed;
  logic write_ok;

  assign write_sel = decode(write_addr);
  assign write_cmd = btw_tcp_cmd_e'(write_data[CommandLsb+:2]);
  assign max_frame_ok = write_data[HostDataWidth-1:FrameLenWidth] == '0 &&
      write_data[FrameLenWidth-1:MaxFrameMinBits] != '0;
  assign conn_closed = view.state[write_sel.conn] == StClosed;

  always_comb begin
    case (write_sel.kind)
      SelStatus, SelTick, SelIrqEnable, SelEvtPop: write_error = 1'b0;
      SelMaxFrame: write_error = !max_frame_ok;
      SelCommand: write_error = write_cmd == CmdNone || !cmd.accept;
      SelConnCfg: write_error = !conn_closed;
      default: write_error = 1'b1;
    endcase
  end

  assign write_ok = write && !write_error;

  // commands and pops are pulses of the write cycle
  assign cmd.valid = write && write_sel.kind == SelCommand && write_cmd != CmdNone;
  assign cmd.cmd = write_cmd;
  assign cmd.conn_id = write_data[ConnWidth-1:0];
  assign evq_pop = write && write_sel.kind == SelEvtPop && !evq_empty;

  // global registers
  logic [TickWidth-1:0] tick_period;
  logic [TickWidth-1:0] tick_count;
  logic tick_write;
  logic [FrameLenWidth-1:0] max_frame;
  logic clear_overflow;

  assign tick_write = write_ok && write_sel.kind == SelTick;
  assign clear_overflow = write_ok && write_sel.kind == SelStatus && write_data[StatusEvqOverflow];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_frame  <= MaxFrameReset;
      irq_enable <= '0;
    end else if (write_ok) begin
      if (write_sel.kind == SelMaxFrame) max_frame <= write_data[FrameLenWidth-1:0];
      if (write_sel.kind == SelIrqEnable) irq_enable <= write_data[1:0];
    end
  end

  // a loss in the cycle of the clear keeps the bit set
  always_ff @(posedge clk) begin
    if (!rst_n) evq_overflow <= 1'b0;
    else evq_overflow <= evq_lost || (evq_overflow && !clear_overflow);
  end

  assign view.max_frame = max_frame;

  // timer tick, counting 1 to TICK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_period <= TickReset;
      tick_count  <= TickWidth'(1);
      view.tick   <= 1'b0;
    end else if (tick_write) begin
      tick_period <= write_data[TickWidth-1:0];
      tick_count  <= TickWidth'(1);
      view.tick   <= 1'b0;
    end else if (tick_period == '0 || tick_count == tick_period) begin
      tick_count <= TickWidth'(1);
      view.tick  <= tick_period != '0;
    end else begin
      tick_count <= tick_count + 1'b1;
      view.tick  <= 1'b0;
    end
  end

  // connection configuration
  btw_tcp_conn_cfg_t [NumConns-1:0] cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '0;
    end else if (write_ok && write_sel.kind == SelConnCfg) begin
      case (write_sel.offset)
        ConnLocalMacHi: cfg[write_sel.conn].local_mac[47:32] <= write_data[15:0];
        ConnLocalMacLo: cfg[write_sel.conn].local_mac[31:0] <= write_data;
        ConnRemoteMacHi: cfg[write_sel.conn].remote_mac[47:32] <= write_data[15:0];
        ConnRemoteMacLo: cfg[write_sel.conn].remote_mac[31:0] <= write_data;
        ConnTag: begin
          cfg[write_sel.conn].tag_enable <= write_data[16];
          cfg[write_sel.conn].tag_tci    <= write_data[15:0];
        end
        ConnLocalIp: cfg[write_sel.conn].local_ip <= write_data;
        ConnRemoteIp: cfg[write_sel.conn].remote_ip <= write_data;
        ConnPorts: begin
          cfg[write_sel.conn].local_port  <= write_data[31:16];
          cfg[write_sel.conn].remote_port <= write_data[15:0];
        end
        ConnIss: cfg[write_sel.conn].iss <= write_data;
        ConnWindow: begin
          cfg[write_sel.conn].rcv_window <= write_data[15:0];
          cfg[write_sel.conn].local_mss  <= write_data[31:16];
        end
        ConnRto: begin
          cfg[write_sel.conn].rto_init <= write_data[15:0];
          cfg[write_sel.conn].rto_max  <= write_data[31:16];
        end
        ConnRetry: begin
          cfg[write_sel.conn].retry_limit <= write_data[RetryWidth-1:0];
          cfg[write_sel.conn].time_wait   <= write_data[31:16];
        end
        default: ;
      endcase
    end
  end

  assign view.cfg = cfg;

  // read mux, first stage: one word per group and per connection
  reg_sel_t read_sel;
  logic [HostDataWidth-1:0] global_word;
  logic [HostDataWidth-1:0] counter_word;
  logic [NumConns-1:0][HostDataWidth-1:0] conn_word;

  assign read_sel = decode(read_addr);

  always_comb begin
    global_word = '0;
    case (read_sel.kind)
      SelId: global_word = IdValue;
      SelStatus: global_word[StatusEvqOverflow] = evq_overflow;
      SelTick: global_word = HostDataWidth'(tick_period);
      SelMaxFrame: global_word = HostDataWidth'(max_frame);
      SelIrqEnable: global_word = HostDataWidth'(irq_enable);
      SelEvtHead: begin
        global_word[EvtValidBit] = !evq_empty;
        global_word[EvtCodeLsb+:4] = evq_head.code;
        global_word[EvtConnLsb+:ConnWidth] = evq_head.conn;
        global_word[3:0] = evq_head.reason;
      end
      SelEvtValue: global_word = evq_head.value;
      default: global_word = '0;
    endcase
  end

  always_comb begin
    counter_word = '0;
    for (int i = 0; i < NumCounters; i++) begin
      if (read_sel.offset[6:2] == 5'(i)) counter_word = counters[i];
    end
  end

  always_comb begin
    for (int c = 0; c < NumConns; c++) begin
      conn_word[c] = '0;
      case (read_sel.offset)
        ConnLocalMacHi: conn_word[c] = HostDataWidth'(cfg[c].local_mac[47:32]);
        ConnLocalMacLo: conn_word[c] = cfg[c].local_mac[31:0];
        ConnRemoteMacHi: conn_word[c] = HostDataWidth'(cfg[c].remote_mac[47:32]);
        ConnRemoteMacLo: conn_word[c] = cfg[c].remote_mac[31:0];
        ConnTag: conn_word[c] = {15'b0, cfg[c].tag_enable, cfg[c].tag_tci};
        ConnLocalIp: conn_word[c] = cfg[c].local_ip;
        ConnRemoteIp: conn_word[c] = cfg[c].remote_ip;
        ConnPorts: conn_word[c] = {cfg[c].local_port, cfg[c].remote_port};
        ConnIss: conn_word[c] = cfg[c].iss;
        ConnWindow: conn_word[c] = {cfg[c].local_mss, cfg[c].rcv_window};
        ConnRto: conn_word[c] = {cfg[c].rto_max, cfg[c].rto_init};
        ConnRetry: conn_word[c] = {cfg[c].time_wait, 8'b0, cfg[c].retry_limit};
        ConnState: begin
          conn_word[c][3:0] = view.state[c];
          conn_word[c][StateTakesBit] = view.takes[c];
        end
        ConnSndUna: conn_word[c] = view.una[c];
        ConnSndMax: conn_word[c] = view.max[c];
        ConnSndSch: conn_word[c] = view.sch[c];
        ConnSndNxt: conn_word[c] = view.nxt[c];
        ConnSndSpec: conn_word[c] = view.spec[c];
        ConnSndWnd: conn_word[c] = {view.mss[c], view.snd_wnd[c]};
        ConnRcvNxt: conn_word[c] = view.rcv_nxt[c];
        ConnRetries: conn_word[c] = HostDataWidth'(view.retries[c]);
        default: conn_word[c] = '0;
      endcase
    end
  end

  reg_kind_e read_kind_q;
  logic [ConnWidth-1:0] read_conn_q;
  logic [HostDataWidth-1:0] global_word_q;
  logic [HostDataWidth-1:0] counter_word_q;
  logic [NumConns-1:0][HostDataWidth-1:0] conn_word_q;

  always_ff @(posedge clk) begin
    if (read_take) begin
      read_kind_q    <= read_sel.kind;
      read_conn_q    <= read_sel.conn;
      global_word_q  <= global_word;
      counter_word_q <= counter_word;
      conn_word_q    <= conn_word;
    end
  end

  // second stage
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    case (read_kind_q)
      SelUnmapped: read_error = 1'b1;
      SelCounter: read_data = counter_word_q;
      SelConnCfg, SelConnStatus: read_data = conn_word_q[read_conn_q];
      default: read_data = global_word_q;
    endcase
  end

endmodule
