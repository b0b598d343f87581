package btw_pkg;

  // ecc sizing
  function automatic int secded_check_bits(input int data_bits);
    int r = 1;
    while ((1 << r) < data_bits + r + 1) r++;
    return r + 1;
  endfunction

  // feed geometry
  localparam int NumLines = 2;
  localparam int SlotWidth = 3;
  localparam int SeqWidth = 64;
  localparam int RecordBytes = 32;
  localparam int FeedHeaderBytes = 16;

  // The window's proof runs at a reduced geometry, selected by this define.
  // Every build ships with the full sizes.
`ifdef BTW_SMALL_WINDOW
  localparam int NumSessions = 2;
  localparam int WindowSize = 16;
  localparam int MaxRecords = 4;
  localparam int ParkPerLine = 2;
`else
  localparam int NumSessions = 8;
  localparam int WindowSize = 512;
  localparam int MaxRecords = 8;
  localparam int ParkPerLine = 8;
`endif

  // tables
  localparam int NumOptions = 16384;
  localparam int OptIdWidth = 14;
  localparam int NumUnderlyings = 1024;
  localparam int UndWidth = 10;

  // arithmetic
  localparam int FracBits = 16;
  localparam int QtyWidth = 20;
  localparam int QtyMagWidth = QtyWidth - 1;
  localparam int QtyMax = 524287;
  localparam int UnitsWidth = 32;
  localparam int ProductWidth = QtyWidth + UnitsWidth;
  localparam int ResidualWidth = 64;
  localparam int NetHedgeWidth = 48;
  localparam int LotWidth = 16;
  localparam int RecipWidth = 33;
  localparam int BandWidth = 32;
  localparam int OrderCapWidth = 16;
  localparam int PosCapWidth = 32;
  localparam int InstrWidth = 32;
  localparam int OrderQtyWidth = 32;
  localparam int OrderUnitsWidth = 33;
  localparam int ClOrdIdWidth = 32;

  // queues and pools
  localparam int UndoPerLine = 16;
  localparam int UndoEntries = NumLines * UndoPerLine;
  localparam int UndoIdxWidth = $clog2(UndoEntries);
  localparam int CmdQueueDepth = 8;
  localparam int EvtQueueDepth = 64;
  localparam int EvtCriticalReserve = 16;
  localparam int StartCountWidth = 4;

  // egress template
  localparam int TplBytes = 128;
  localparam int TplBeats = TplBytes / 8;
  localparam int TplOffsetWidth = 7;

  // fixed pipeline latencies, in cycles between the interfaces named
  localparam int OptLookupLatency = 2;
  localparam int PosLatency = 4;
  localparam int LotLatency = 7;

  // host port
  localparam int HostAddrWidth = 12;
  localparam int HostDataWidth = 32;
  localparam int CmdArgs = 8;
  localparam int CmdResults = 8;
  localparam int GapTimerWidth = 32;

  // line numbering
  localparam bit LineA = 1'b0;
  localparam bit LineB = 1'b1;

  // record token, issued when the record's quantity completes
  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [SeqWidth-1:0]  seq;
    logic [31:0]          opt_id_raw;
    logic [7:0]           side_raw;
    logic [31:0]          qty_raw;
  } btw_rec_tok_t;

  // reasons a record contributes nothing
  typedef enum logic [3:0] {
    REJ_NONE         = 4'd0,
    REJ_OPT_ID       = 4'd1,
    REJ_SIDE         = 4'd2,
    REJ_QTY          = 4'd3,
    REJ_OPT_INVALID  = 4'd4,
    REJ_OPT_DATA_ECC = 4'd5,
    REJ_OPT_UND_ECC  = 4'd6
  } btw_reject_e;

  // verdict token, one per frame that issued records
  typedef enum logic [2:0] {
    VRD_OK       = 3'd0,
    VRD_MAC_ERR  = 3'd1,
    VRD_UDP_CSUM = 3'd2,
    VRD_LEN      = 3'd3
  } btw_verdict_e;

  // session commands through the merge
  typedef enum logic [1:0] {
    SES_ENABLE  = 2'd0,
    SES_DISABLE = 2'd1,
    SES_RESYNC  = 2'd2
  } btw_ses_kind_e;

  typedef struct packed {
    btw_ses_kind_e        kind;
    logic [SlotWidth-1:0] slot;
    logic [SeqWidth-1:0]  first_seq;
  } btw_ses_cmd_t;

  // window output to the position pipeline, in decision order. A verdict can
  // travel with a fill, and is then applied before that fill.
  typedef enum logic [1:0] {
    WIN_FILL     = 2'd0,
    WIN_COMMIT   = 2'd1,
    WIN_ROLLBACK = 2'd2
  } btw_win_kind_e;

  typedef struct packed {
    btw_win_kind_e          kind;
    logic                   line;
    logic                   pending;
    logic                   replay;
    logic [SlotWidth-1:0]   slot;
    logic [SeqWidth-1:0]    seq;
    logic [OptIdWidth-1:0]  opt_id;
    logic                   sell;
    logic [QtyMagWidth-1:0] qty;
    btw_reject_e            reject;
    logic [15:0]            opt_id_low;
    logic [7:0]             side_raw;
    logic [23:0]            qty_low;
    logic                   verdict_valid;
    logic                   verdict_good;
    logic                   verdict_line;
  } btw_win_item_t;

  // option table entry; the underlying index has its own code word
  typedef struct packed {
    logic                valid;
    logic [UndWidth-1:0] und;
  } btw_opt_index_t;

  typedef struct packed {
    btw_opt_index_t        index;
    logic [UnitsWidth-1:0] hedge_units;
  } btw_opt_entry_t;

  localparam int OptIndexBits = $bits(btw_opt_index_t);
  localparam int OptIndexCode = OptIndexBits + secded_check_bits(OptIndexBits);
  localparam int OptUnitsCode = UnitsWidth + secded_check_bits(UnitsWidth);
  localparam int OptWordBits = OptIndexCode + OptUnitsCode;

  typedef struct packed {
    btw_opt_entry_t entry;
    logic           index_err;
    logic           units_err;
  } btw_opt_rsp_t;

  // lot table entry
  typedef enum logic [1:0] {
    ROUND_ZERO    = 2'd0,
    ROUND_NEAREST = 2'd1,
    ROUND_AWAY    = 2'd2
  } btw_round_e;

  typedef struct packed {
    logic [InstrWidth-1:0]    instrument;
    logic [PosCapWidth-1:0]   pos_cap;
    logic [OrderCapWidth-1:0] order_cap;
    logic [BandWidth-1:0]     band;
    btw_round_e               mode;
    logic [RecipWidth-1:0]    recip;
    logic [LotWidth-1:0]      lot;
  } btw_lot_entry_t;

  localparam int LotEntryBits = $bits(btw_lot_entry_t);
  localparam int LotWordBits = LotEntryBits + secded_check_bits(LotEntryBits);

  // position entry
  typedef struct packed {
    logic signed [ResidualWidth-1:0] residual;
    logic signed [NetHedgeWidth-1:0] net_hedge;
  } btw_pos_entry_t;

  localparam int PosEntryBits = $bits(btw_pos_entry_t);
  localparam int PosWordBits = PosEntryBits + secded_check_bits(PosEntryBits);

  // ops through the position and lot pipeline
  typedef enum logic [3:0] {
    OP_NONE      = 4'd0,
    OP_FILL      = 4'd1,
    OP_UNDO      = 4'd2,
    OP_START     = 4'd3,
    OP_COMMIT    = 4'd4,
    OP_ABORT     = 4'd5,
    OP_ADJUST    = 4'd6,
    OP_IOC       = 4'd7,
    OP_POS_WRITE = 4'd8,
    OP_POS_READ  = 4'd9,
    OP_LOT_WRITE = 4'd10,
    OP_LOT_READ  = 4'd11,
    OP_UNFREEZE  = 4'd12,
    OP_EVAL      = 4'd13,
    OP_CLEAR     = 4'd14
  } btw_op_kind_e;

  // lot write checks, done by the controller before the op is issued
  typedef enum logic [3:0] {
    LOT_REJ_NONE  = 4'd0,
    LOT_REJ_LOT   = 4'd1,
    LOT_REJ_RECIP = 4'd2,
    LOT_REJ_BAND  = 4'd3,
    LOT_REJ_MODE  = 4'd4
  } btw_lot_reject_e;

  // host op into the position pipeline
  typedef struct packed {
    btw_op_kind_e                    kind;
    logic [UndWidth-1:0]             und;
    logic signed [ResidualWidth-1:0] value;
    logic signed [NetHedgeWidth-1:0] net_hedge;
    btw_lot_entry_t                  lot;
    btw_lot_reject_e                 lot_reject;
  } btw_host_op_t;

  // start, commit and abort ops from the order side
  typedef struct packed {
    btw_op_kind_e                      kind;
    logic [UndWidth-1:0]               und;
    logic signed [OrderUnitsWidth-1:0] amount;
  } btw_hedge_op_t;

  // why an underlying froze
  typedef enum logic [3:0] {
    FRZ_NONE         = 4'd0,
    FRZ_POS_ECC      = 4'd1,
    FRZ_LOT_ECC      = 4'd2,
    FRZ_RESIDUAL_OVF = 4'd3,
    FRZ_NET_OVF      = 4'd4,
    FRZ_OPT_ECC      = 4'd5
  } btw_freeze_e;

  // op as issued by the position arbiter, seen early by the lot unit
  typedef struct packed {
    btw_op_kind_e        kind;
    logic [UndWidth-1:0] und;
    btw_lot_entry_t      lot;
    btw_lot_reject_e     lot_reject;
  } btw_op_early_t;

  // op with its updated position, PosLatency cycles after issue
  typedef struct packed {
    btw_op_kind_e                      kind;
    logic [UndWidth-1:0]               und;
    btw_pos_entry_t                    pos;
    logic signed [OrderUnitsWidth-1:0] amount;
    btw_freeze_e                       freeze;
  } btw_op_late_t;

  // hedge decision, one per op
  typedef struct packed {
    btw_op_kind_e                      kind;
    logic [UndWidth-1:0]               und;
    logic                              order;
    logic                              sell;
    logic [LotWidth-1:0]               lots;
    logic [OrderQtyWidth-1:0]          qty;
    logic signed [OrderUnitsWidth-1:0] amount;
    logic [InstrWidth-1:0]             instrument;
    logic [StartCountWidth-1:0]        start_count;
  } btw_decision_t;

  // in-flight order, set at start and cleared by its commit or abort op
  typedef struct packed {
    logic [UndWidth-1:0]               und;
    logic signed [OrderUnitsWidth-1:0] amount;
  } btw_inflight_t;

  // order handed to the message builder
  typedef struct packed {
    logic [UndWidth-1:0]               und;
    logic                              sell;
    logic [OrderQtyWidth-1:0]          qty;
    logic signed [OrderUnitsWidth-1:0] amount;
    logic [InstrWidth-1:0]             instrument;
    logic [ClOrdIdWidth-1:0]           clordid;
  } btw_order_t;

  typedef enum logic [1:0] {
    ABT_NONE = 2'd0,
    ABT_DEP  = 2'd1,
    ABT_KILL = 2'd2
  } btw_abort_e;

  // host command results from the op pipeline
  typedef enum logic [1:0] {
    RES_OK       = 2'd0,
    RES_REJECTED = 2'd1
  } btw_result_e;

  typedef struct packed {
    btw_op_kind_e        kind;
    logic [UndWidth-1:0] und;
    btw_result_e         result;
    btw_pos_entry_t      pos;
    logic                frozen;
    btw_lot_entry_t      lot;
  } btw_host_rsp_t;

  // events
  typedef enum logic [7:0] {
    EVT_RECORD_REJECTED = 8'h01,
    EVT_FROZEN          = 8'h02,
    EVT_LOST            = 8'h03,
    EVT_STALE           = 8'h04,
    EVT_LOT_REJECTED    = 8'h05,
    EVT_OPT_INDEX_LOST  = 8'h06,
    EVT_QUEUE_REBUILD   = 8'h07,
    EVT_GAP_OPEN        = 8'h10,
    EVT_GAP_CLOSE       = 8'h11,
    EVT_MSG_COMMIT      = 8'h12,
    EVT_MSG_ABORT       = 8'h13
  } btw_evt_type_e;

  typedef struct packed {
    logic [31:0] w3;
    logic [31:0] w2;
    logic [31:0] w1;
    logic [31:0] w0;
  } btw_event_t;

  localparam int EventBits = $bits(btw_event_t);

  function automatic logic evt_is_critical(input logic [7:0] evt_type);
    return evt_type < 8'h10;
  endfunction

  // counters, one increment strobe each
  typedef enum int {
    CNT_RX_FRAMES        = 0,
    CNT_RX_RECORDS       = 1,
    CNT_RX_DROP_ETH      = 2,
    CNT_RX_DROP_IP_HDR   = 3,
    CNT_RX_DROP_IP_CSUM  = 4,
    CNT_RX_DROP_NO_MATCH = 5,
    CNT_RX_DROP_FEED_HDR = 6,
    CNT_RX_DROP_SHORT    = 7,
    CNT_RX_DROP_INIT     = 8,
    CNT_RX_VRD_MAC_ERR   = 9,
    CNT_RX_VRD_UDP_CSUM  = 10,
    CNT_RX_VRD_LEN       = 11
  } btw_rx_cnt_e;
  localparam int RxCounters = 12;

  typedef enum int {
    CNT_WIN_ACCEPTED  = 0,
    CNT_WIN_DUPLICATE = 1,
    CNT_WIN_PARKED    = 2,
    CNT_WIN_REPLAYED  = 3,
    CNT_WIN_LOST      = 4,
    CNT_WIN_STALE     = 5,
    CNT_WIN_DISABLED  = 6
  } btw_win_cnt_e;
  localparam int WinCounters = 7;

  typedef enum int {
    CNT_ECC_OPT_CORR   = 0,
    CNT_ECC_OPT_UNCORR = 1,
    CNT_ECC_POS_CORR   = 2,
    CNT_ECC_POS_UNCORR = 3,
    CNT_ECC_LOT_CORR   = 4,
    CNT_ECC_LOT_UNCORR = 5,
    CNT_ECC_ORD_CORR   = 6,
    CNT_ECC_ORD_UNCORR = 7,
    CNT_ECC_EVQ_CORR   = 8,
    CNT_ECC_EVQ_UNCORR = 9
  } btw_ecc_cnt_e;
  localparam int EccCounters = 10;

  typedef enum int {
    CNT_PIPE_REJECTED  = 0,
    CNT_PIPE_UNDONE    = 1,
    CNT_PIPE_COMMITTED = 2,
    CNT_PIPE_ABORTED   = 3,
    CNT_PIPE_EVT_DROP  = 4
  } btw_pipe_cnt_e;
  localparam int PipeCounters = 5;

  // per-line receive configuration
  typedef struct packed {
    logic [NumSessions-1:0][31:0] ip_addr;
    logic [NumSessions-1:0][15:0] udp_port;
  } btw_rx_line_cfg_t;

  // message template and fields
  typedef struct packed {
    logic                      enable;
    logic                      little_endian;
    logic [TplOffsetWidth-1:0] offset;
  } btw_field_cfg_t;

  typedef struct packed {
    logic [TplBytes-1:0][7:0] bytes;
    logic [7:0]               length;
    logic [7:0]               buy_code;
    logic [7:0]               sell_code;
    btw_field_cfg_t           side;
    btw_field_cfg_t           qty;
    btw_field_cfg_t           clordid;
    btw_field_cfg_t           instrument;
  } btw_tpl_cfg_t;

endpackage
