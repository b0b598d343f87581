module btw_ctrl_exec
  import btw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       init_busy,
    input logic       kill,
    input logic [7:0] tpl_length,

    input  logic                                  head_valid,
    input  logic [        7:0]                    head_op,
    input  logic [CmdArgs-1:0][HostDataWidth-1:0] head_args,
    output logic                                  head_busy,
    output logic                                  pop,

           btw_ses_if.ctrl      ses,
           btw_opt_host_if.ctrl opt,
           btw_host_if.ctrl     host,
    output logic                arm,

    output logic        [HostDataWidth-1:0]                    cmd_done,
    output btw_result_e                                        cmd_result,
    output logic        [   CmdResults-1:0][HostDataWidth-1:0] results
);

  // command op codes
  localparam logic [7:0] CmdOptWrite = 8'h01;
  localparam logic [7:0] CmdOptRead = 8'h02;
  localparam logic [7:0] CmdLotWrite = 8'h03;
  localparam logic [7:0] CmdLotRead = 8'h04;
  localparam logic [7:0] CmdAdjust = 8'h05;
  localparam logic [7:0] CmdIocRemainder = 8'h06;
  localparam logic [7:0] CmdPosWrite = 8'h07;
  localparam logic [7:0] CmdPosRead = 8'h08;
  localparam logic [7:0] CmdUnfreeze = 8'h09;
  localparam logic [7:0] CmdEvaluate = 8'h0A;
  localparam logic [7:0] CmdSessionEnable = 8'h0B;
  localparam logic [7:0] CmdSessionDisable = 8'h0C;
  localparam logic [7:0] CmdSessionResync = 8'h0D;
  localparam logic [7:0] CmdArm = 8'h0E;

  localparam logic [7:0] TplLengthMin = 8'd9;
  localparam int LotProductWidth = LotWidth + RecipWidth;
  localparam logic [LotProductWidth-1:0] RecipScale = LotProductWidth'(64'h1_0000_0000);
  localparam logic [UndWidth-1:0] LastUnd = UndWidth'(NumUnderlyings - 1);
  localparam int PendingWidth = UndWidth + 2;

  typedef enum logic [3:0] {
    EXEC_IDLE,
    EXEC_OPT,
    EXEC_OPT_RSP,
    EXEC_SES,
    EXEC_LOT_MUL,
    EXEC_LOT_SUM,
    EXEC_LOT_CHECK,
    EXEC_HOST,
    EXEC_HOST_RSP,
    EXEC_ARM,
    EXEC_DONE
  } exec_state_e;

  exec_state_e state;
  logic start;
  logic complete;
  btw_result_e complete_result;
  logic complete_read;
  logic [CmdResults-1:0][HostDataWidth-1:0] complete_data;
  logic arm_stop;

  assign head_busy = state != EXEC_IDLE;

  // an arm at the head is dropped by a kill in the same cycle instead of starting
  assign start = state == EXEC_IDLE && head_valid && !init_busy && !(kill && head_op == CmdArm);

  // host op responses come back in issue order, and the evaluations of an
  // arm may still be answered after the arm completes
  logic [PendingWidth-1:0] host_pending;
  logic host_issue;
  logic own_rsp;

  assign host_issue = host.op_valid && host.op_ready;
  assign own_rsp = host.rsp_valid && host_pending == PendingWidth'(1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) host_pending <= '0;
    else host_pending <= host_pending + PendingWidth'(host_issue) - PendingWidth'(host.rsp_valid);
  end

  // lot write checks
  localparam int RecipSplit = 16;

  logic [LotWidth+RecipSplit-1:0] lot_low;
  logic [LotWidth+RecipWidth-RecipSplit-1:0] lot_high;
  logic [LotProductWidth-1:0] lot_product;
  logic [LotProductWidth-1:0] lot_product_next;
  btw_lot_reject_e lot_reject;
  logic [LotWidth-1:0] lot;
  btw_round_e lot_mode;
  logic [BandWidth-1:0] lot_band;

  assign lot = host.op.lot.lot;
  assign lot_mode = host.op.lot.mode;
  assign lot_band = host.op.lot.band;

  always_comb begin
    if (lot == '0) lot_reject = LOT_REJ_LOT;
    else if (lot_product > RecipScale || lot_product_next <= RecipScale) lot_reject = LOT_REJ_RECIP;
    else if (!(lot_mode inside {ROUND_ZERO, ROUND_NEAREST, ROUND_AWAY})) lot_reject = LOT_REJ_MODE;
    else if (lot_mode == ROUND_NEAREST && {1'b0, lot_band, 1'b0} <= 34'(lot))
      lot_reject = LOT_REJ_BAND;
    else if (lot_mode == ROUND_AWAY && lot_band < BandWidth'(lot)) lot_reject = LOT_REJ_BAND;
    else lot_reject = LOT_REJ_NONE;
  end

  // lot x recip in two halves, then summed, then compared, a step per cycle
  always_ff @(posedge clk) begin
    if (state == EXEC_LOT_MUL) begin
      lot_low  <= lot * host.op.lot.recip[RecipSplit-1:0];
      lot_high <= (RecipWidth - RecipSplit)'(lot) * host.op.lot.recip[RecipWidth-1:RecipSplit];
    end
    if (state == EXEC_LOT_SUM) begin
      lot_product <= LotProductWidth'(lot_low) + {lot_high, RecipSplit'(0)};
      lot_product_next <= LotProductWidth'(lot_low) + {lot_high, RecipSplit'(0)} +
          LotProductWidth'(lot);
    end
  end

  // host op from the head's arguments
  function automatic btw_host_op_t host_op_from(input logic [7:0] op,
                                                input logic [CmdArgs-1:0][HostDataWidth-1:0] args);
    btw_host_op_t host_op;
    host_op                = '0;
    host_op.und            = args[0][UndWidth-1:0];
    host_op.lot_reject     = LOT_REJ_NONE;
    host_op.lot.lot        = args[1][LotWidth-1:0];
    host_op.lot.mode       = btw_round_e'(args[1][LotWidth+:2]);
    host_op.lot.recip      = {args[3][0], args[2]};
    host_op.lot.band       = args[4];
    host_op.lot.order_cap  = args[5][OrderCapWidth-1:0];
    host_op.lot.pos_cap    = args[6];
    host_op.lot.instrument = args[7];
    case (op)
      CmdLotWrite: host_op.kind = OP_LOT_WRITE;
      CmdLotRead:  host_op.kind = OP_LOT_READ;
      CmdAdjust: begin
        host_op.kind  = OP_ADJUST;
        host_op.value = signed'({args[2], args[1]});
      end
      CmdIocRemainder: begin
        host_op.kind  = OP_IOC;
        host_op.value = ResidualWidth'(signed'(args[1]));
      end
      CmdPosWrite: begin
        host_op.kind      = OP_POS_WRITE;
        host_op.value     = signed'({args[2], args[1]});
        host_op.net_hedge = signed'({args[4][NetHedgeWidth-33:0], args[3]});
      end
      CmdPosRead:  host_op.kind = OP_POS_READ;
      CmdUnfreeze: host_op.kind = OP_UNFREEZE;
      CmdArm: begin
        host_op.kind = OP_EVAL;
        host_op.und  = '0;
      end
      default:     host_op.kind = OP_EVAL;
    endcase
    return host_op;
  endfunction

  // results of the read commands
  always_comb begin
    complete_data = '0;
    if (state == EXEC_OPT_RSP) begin
      complete_data[0][31] = opt.rsp_entry.index.valid;
      complete_data[0][UndWidth-1:0] = opt.rsp_entry.index.und;
      complete_data[1] = opt.rsp_entry.hedge_units;
      complete_data[2][0] = opt.rsp_index_err;
      complete_data[2][1] = opt.rsp_units_err;
    end else if (host.op.kind == OP_POS_READ) begin
      complete_data[0] = host.rsp.pos.residual[31:0];
      complete_data[1] = host.rsp.pos.residual[63:32];
      complete_data[2] = host.rsp.pos.net_hedge[31:0];
      complete_data[3] = unsigned'(32'(signed'(host.rsp.pos.net_hedge[NetHedgeWidth-1:32])));
      complete_data[4][0] = host.rsp.frozen;
    end else begin
      complete_data[1][LotWidth-1:0] = host.rsp.lot.lot;
      complete_data[1][LotWidth+:2] = host.rsp.lot.mode;
      complete_data[2] = host.rsp.lot.recip[31:0];
      complete_data[3][0] = host.rsp.lot.recip[RecipWidth-1];
      complete_data[4] = host.rsp.lot.band;
      complete_data[5][OrderCapWidth-1:0] = host.rsp.lot.order_cap;
      complete_data[6] = host.rsp.lot.pos_cap;
      complete_data[7] = host.rsp.lot.instrument;
    end
  end

  // completion
  always_comb begin
    complete        = 1'b0;
    complete_result = RES_OK;
    complete_read   = 1'b0;
    case (state)
      EXEC_IDLE: begin
        if (start && head_op == CmdArm && tpl_length < TplLengthMin) begin
          complete        = 1'b1;
          complete_result = RES_REJECTED;
        end else if (start && !(head_op inside {[CmdOptWrite : CmdArm]})) begin
          complete        = 1'b1;
          complete_result = RES_REJECTED;
        end
      end
      EXEC_OPT: complete = opt.ready && opt.write;
      EXEC_OPT_RSP: begin
        complete      = opt.rsp_valid;
        complete_read = 1'b1;
      end
      EXEC_SES: complete = ses.ready;
      EXEC_HOST_RSP: begin
        complete        = own_rsp;
        complete_result = host.rsp.result;
        complete_read   = host.op.kind inside {OP_POS_READ, OP_LOT_READ};
      end
      EXEC_ARM: begin
        complete = host.op_ready && (host.op.und == LastUnd || kill || arm_stop);
        complete_result = kill || arm_stop ? RES_REJECTED : RES_OK;
      end
      EXEC_LOT_MUL, EXEC_LOT_SUM, EXEC_LOT_CHECK, EXEC_HOST, EXEC_DONE: ;
      default: ;
    endcase
  end

  // The head leaves the queue the cycle after the command completes, which
  // keeps the unit handshakes off the queue's compaction logic.
  assign pop = state == EXEC_DONE;

  // sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= EXEC_IDLE;
      arm           <= 1'b0;
      arm_stop      <= 1'b0;
      ses.valid     <= 1'b0;
      ses.cmd       <= '0;
      opt.valid     <= 1'b0;
      opt.write     <= 1'b0;
      opt.opt_id    <= '0;
      opt.entry     <= '0;
      host.op_valid <= 1'b0;
      host.op       <= '0;
    end else begin
      arm <= 1'b0;

      case (state)
        EXEC_IDLE: begin
          if (start) begin
            host.op <= host_op_from(head_op, head_args);
            case (head_op)
              CmdOptWrite, CmdOptRead: begin
                opt.valid             <= 1'b1;
                opt.write             <= head_op == CmdOptWrite;
                opt.opt_id            <= head_args[0][OptIdWidth-1:0];
                opt.entry.index.valid <= head_args[1][31];
                opt.entry.index.und   <= head_args[1][UndWidth-1:0];
                opt.entry.hedge_units <= head_args[2];
                state                 <= EXEC_OPT;
              end
              CmdSessionEnable, CmdSessionDisable, CmdSessionResync: begin
                ses.valid <= 1'b1;
                ses.cmd.slot <= head_args[0][SlotWidth-1:0];
                ses.cmd.first_seq <= {head_args[2], head_args[1]};
                ses.cmd.kind      <= head_op == CmdSessionEnable ? SES_ENABLE :
                    head_op == CmdSessionDisable ? SES_DISABLE : SES_RESYNC;
                state <= EXEC_SES;
              end
              CmdLotWrite: state <= EXEC_LOT_MUL;
              CmdLotRead, CmdAdjust, CmdIocRemainder, CmdPosWrite, CmdPosRead, CmdUnfreeze,
                  CmdEvaluate: begin
                host.op_valid <= 1'b1;
                state         <= EXEC_HOST;
              end
              CmdArm: begin
                if (tpl_length >= TplLengthMin) begin
                  arm           <= 1'b1;
                  arm_stop      <= 1'b0;
                  host.op_valid <= 1'b1;
                  state         <= EXEC_ARM;
                end else begin
                  state <= EXEC_DONE;
                end
              end
              default:     state <= EXEC_DONE;
            endcase
          end
        end

        EXEC_OPT: begin
          if (opt.ready) begin
            opt.valid <= 1'b0;
            state     <= opt.write ? EXEC_DONE : EXEC_OPT_RSP;
          end
        end

        EXEC_OPT_RSP: begin
          if (opt.rsp_valid) state <= EXEC_DONE;
        end

        EXEC_SES: begin
          if (ses.ready) begin
            ses.valid <= 1'b0;
            state     <= EXEC_DONE;
          end
        end

        EXEC_LOT_MUL: state <= EXEC_LOT_SUM;

        EXEC_LOT_SUM: state <= EXEC_LOT_CHECK;

        EXEC_LOT_CHECK: begin
          host.op.lot_reject <= lot_reject;
          host.op_valid      <= 1'b1;
          state              <= EXEC_HOST;
        end

        EXEC_HOST: begin
          if (host.op_ready) begin
            host.op_valid <= 1'b0;
            state         <= EXEC_HOST_RSP;
          end
        end

        EXEC_HOST_RSP: begin
          if (own_rsp) state <= EXEC_DONE;
        end

        // a kill lets the evaluation on offer be taken, then stops
        EXEC_ARM: begin
          if (kill) arm_stop <= 1'b1;
          if (host.op_ready) begin
            if (complete) begin
              host.op_valid <= 1'b0;
              state         <= EXEC_DONE;
            end else begin
              host.op.und <= host.op.und + 1'b1;
            end
          end
        end

        EXEC_DONE: state <= EXEC_IDLE;

        default: state <= EXEC_IDLE;
      endcase
    end
  end

  // command status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_done   <= '0;
      cmd_result <= RES_OK;
      results    <= '0;
    end else begin
      cmd_done <= cmd_done + HostDataWidth'(complete) + HostDataWidth'(kill);
      if (complete) cmd_result <= complete_result;
      else if (kill) cmd_result <= RES_OK;
      if (complete && complete_read) results <= complete_data;
    end
  end

endmodule
