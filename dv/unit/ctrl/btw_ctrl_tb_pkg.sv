package btw_ctrl_tb_pkg;

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO
  } access_e;

  typedef struct {
    string           name;
    access_e access;
    bit [31:0]       mask;
    bit [31:0]       reset;
    bit              locked;
  } reg_info_t;

  // register offsets
  localparam int RegId = 'h000;
  localparam int RegBuild = 'h004;
  localparam int RegStatus = 'h008;
  localparam int RegStatusClear = 'h00C;
  localparam int RegGapTimer = 'h010;
  localparam int RegScrubInterval = 'h014;
  localparam int RegClOrdId = 'h018;
  localparam int RegSideCodes = 'h01C;
  localparam int RegTplLength = 'h020;
  localparam int RegFieldSide = 'h024;
  localparam int RegFieldQty = 'h028;
  localparam int RegFieldClOrdId = 'h02C;
  localparam int RegFieldInstrument = 'h030;
  localparam int RegSessionState = 'h034;
  localparam int RegCmdArg = 'h040;
  localparam int RegCmdOp = 'h060;
  localparam int RegCmdPending = 'h064;
  localparam int RegCmdDone = 'h068;
  localparam int RegCmdResult = 'h06C;
  localparam int RegResult = 'h070;
  localparam int RegEvqCount = 'h090;
  localparam int RegEvqWord = 'h094;
  localparam int RegEvqPop = 'h0A4;
  localparam int RegLineIp = 'h100;
  localparam int RegLinePort = 'h104;
  localparam int RegSessionId = 'h180;
  localparam int RegCounter = 'h200;
  localparam int RegTemplate = 'h400;

  function automatic int line_ip(int line, int slot);
    return RegLineIp + 'h40 * line + 8 * slot;
  endfunction

  function automatic int line_port(int line, int slot);
    return RegLinePort + 'h40 * line + 8 * slot;
  endfunction

  // command codes
  localparam bit [7:0] CmdOptWrite = 8'h01;
  localparam bit [7:0] CmdOptRead = 8'h02;
  localparam bit [7:0] CmdLotWrite = 8'h03;
  localparam bit [7:0] CmdLotRead = 8'h04;
  localparam bit [7:0] CmdAdjust = 8'h05;
  localparam bit [7:0] CmdIocRemainder = 8'h06;
  localparam bit [7:0] CmdPosWrite = 8'h07;
  localparam bit [7:0] CmdPosRead = 8'h08;
  localparam bit [7:0] CmdUnfreeze = 8'h09;
  localparam bit [7:0] CmdEvaluate = 8'h0A;
  localparam bit [7:0] CmdSessionEnable = 8'h0B;
  localparam bit [7:0] CmdSessionDisable = 8'h0C;
  localparam bit [7:0] CmdSessionResync = 8'h0D;
  localparam bit [7:0] CmdArm = 8'h0E;
  localparam bit [7:0] CmdKill = 8'h0F;

  // status bits
  localparam int StatusInitBusy = 0;
  localparam int StatusArmed = 1;
  localparam int StatusInhibit = 2;
  localparam int StatusGapInhibit = 3;
  localparam int StatusEvqOverflow = 4;
  localparam int StatusOptIndexLost = 5;
  localparam int StatusMsgInFlight = 6;
  localparam int StatusCmdqFull = 7;

  // counter indices that exist
  function automatic bit counter_mapped(int index);
    return (index >= 0 && index <= 11) || (index >= 16 && index <= 27) ||
        (index >= 32 && index <= 38) || (index >= 48 && index <= 57) ||
        (index >= 64 && index <= 68);
  endfunction

  // register map with access and reset values
  class btw_ctrl_reg_model;
    reg_info_t info[int];
    bit [31:0] mirror[int];

    function new(bit line_b, bit coalesce);
      add(RegId, "ID", ACCESS_RO, 0, 32'h4254_5701, 0);
      add(RegBuild, "BUILD", ACCESS_RO, 0, {30'b0, coalesce, line_b}, 0);
      add(RegStatus, "STATUS", ACCESS_RO, 0, 32'h1, 0);
      add(RegStatusClear, "STATUS_CLEAR", ACCESS_WO, 0, 0, 0);
      add(RegGapTimer, "GAP_TIMER", ACCESS_RW, 32'hFFFF_FFFF, 0, 0);
      add(RegScrubInterval, "SCRUB_INTERVAL", ACCESS_RW, 32'h0000_FFFF, 0, 0);
      add(RegClOrdId, "CLORDID", ACCESS_RW, 32'hFFFF_FFFF, 0, 1);
      add(RegSideCodes, "SIDE_CODES", ACCESS_RW, 32'h0000_FFFF, 0, 1);
      add(RegTplLength, "TPL_LENGTH", ACCESS_RW, 32'h0000_00FF, 0, 1);
      add(RegFieldSide, "FIELD_SIDE", ACCESS_RW, 32'h8000_017F, 0, 1);
      add(RegFieldQty, "FIELD_QTY", ACCESS_RW, 32'h8000_017F, 0, 1);
      add(RegFieldClOrdId, "FIELD_CLORDID", ACCESS_RW, 32'h8000_017F, 0, 1);
      add(RegFieldInstrument, "FIELD_INSTRUMENT", ACCESS_RW, 32'h8000_017F, 0, 1);
      add(RegSessionState, "SESSION_STATE", ACCESS_RO, 0, 0, 0);
      for (int i = 0; i < 8; i++) add(RegCmdArg + 4 * i, "CMD_ARG", ACCESS_RW, 32'hFFFF_FFFF, 0, 0);
      add(RegCmdOp, "CMD_OP", ACCESS_WO, 0, 0, 0);
      add(RegCmdPending, "CMD_PENDING", ACCESS_RO, 0, 0, 0);
      add(RegCmdDone, "CMD_DONE", ACCESS_RO, 0, 0, 0);
      add(RegCmdResult, "CMD_RESULT", ACCESS_RO, 0, 0, 0);
      for (int i = 0; i < 8; i++) add(RegResult + 4 * i, "RESULT", ACCESS_RO, 0, 0, 0);
      add(RegEvqCount, "EVQ_COUNT", ACCESS_RO, 0, 0, 0);
      for (int i = 0; i < 4; i++) add(RegEvqWord + 4 * i, "EVQ_W", ACCESS_RO, 0, 0, 0);
      add(RegEvqPop, "EVQ_POP", ACCESS_WO, 0, 0, 0);
      for (int line = 0; line < 2; line++) begin
        for (int slot = 0; slot < 8; slot++) begin
          add(line_ip(line, slot), "LINE_IP", ACCESS_RW, 32'hFFFF_FFFF, 0, 0);
          add(line_port(line, slot), "LINE_PORT", ACCESS_RW, 32'h0000_FFFF, 0, 0);
        end
      end
      for (int slot = 0; slot < 8; slot++) begin
        add(RegSessionId + 4 * slot, "SESSION_ID", ACCESS_RW, 32'hFFFF_FFFF, 0, 0);
      end
      for (int i = 0; i < 128; i++) begin
        if (counter_mapped(i)) add(RegCounter + 4 * i, "COUNTER", ACCESS_RO, 0, 0, 0);
      end
      for (int j = 0; j < 32; j++)
        add(RegTemplate + 4 * j, "TEMPLATE", ACCESS_RW, 32'hFFFF_FFFF, 0, 1);
      reset();
    endfunction

    function void add(int addr, string name, access_e access, bit [31:0] mask, bit [31:0] reset,
                      bit locked);
      info[addr] = '{name, access, mask, reset, locked};
    endfunction

    function void reset();
      mirror.delete();
      foreach (info[addr]) mirror[addr] = info[addr].reset;
    endfunction

    function bit mapped(int addr);
      return info.exists(addr);
    endfunction

    // whether a write is refused, for registers that can be written
    function bit refused(int addr, bit [31:0] data, bit locked_now);
      if (!mapped(addr) || info[addr].access == ACCESS_RO) return 1;
      if (info[addr].locked && locked_now) return 1;
      if (addr == RegTplLength && (data < 9 || data > 128)) return 1;
      return 0;
    endfunction

    function void write(int addr, bit [31:0] data, bit locked_now);
      if (refused(addr, data, locked_now)) return;
      if (info[addr].access == ACCESS_RW) mirror[addr] = data & info[addr].mask;
    endfunction
  endclass

endpackage
