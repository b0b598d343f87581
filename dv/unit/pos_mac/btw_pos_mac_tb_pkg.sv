package btw_pos_mac_tb_pkg;
  import btw_pkg::*;

  typedef logic signed [127:0] wide_t;

  // one op as the position model applies it
  typedef struct {
    btw_op_kind_e kind;
    int           und;
    wide_t        delta_residual;
    wide_t        delta_net;
    bit           set;
    longint       set_residual;
    longint       set_net;
    bit           opt_ecc;
    int           flips;
  } model_op_t;

  typedef struct {
    longint      residual;
    longint      net_hedge;
    btw_freeze_e freeze;
  } model_result_t;

  function automatic bit fits_signed(wide_t value, int bits);
    wide_t limit;
    limit = wide_t'(1) <<< (bits - 1);
    return value >= -limit && value < limit;
  endfunction

  function automatic longint sext48(logic [47:0] value);
    return longint'($signed(value));
  endfunction

  // residual, net hedge and stored-word damage per underlying
  class btw_pos_model;
    longint residual[int];
    longint net_hedge[int];
    int corr_count;
    int uncorr_count;

    function void reset();
      residual.delete();
      net_hedge.delete();
      corr_count   = 0;
      uncorr_count = 0;
    endfunction

    function longint get_residual(int und);
      return residual.exists(und) ? residual[und] : 64'sd0;
    endfunction

    function longint get_net(int und);
      return net_hedge.exists(und) ? net_hedge[und] : 64'sd0;
    endfunction

    // whether subtracting c from the residual would overflow
    function bit undo_overflows(int und, wide_t contribution);
      return !fits_signed(wide_t'(get_residual(und)) - contribution, ResidualWidth);
    endfunction

    function model_result_t apply(model_op_t op);
      model_result_t result;
      wide_t sum_residual;
      wide_t sum_net;
      result.residual = get_residual(op.und);
      result.net_hedge = get_net(op.und);
      result.freeze = FRZ_NONE;

      // whole-word writes replace whatever the array held
      if (op.set) begin
        residual[op.und]  = op.set_residual;
        net_hedge[op.und] = op.set_net;
        result.residual   = op.set_residual;
        result.net_hedge  = op.set_net;
        return result;
      end

      if (op.flips >= 2) begin
        uncorr_count++;
        residual[op.und] = 0;
        net_hedge[op.und] = 0;
        result.residual = 0;
        result.net_hedge = 0;
        result.freeze = FRZ_POS_ECC;
        return result;
      end
      if (op.flips == 1) corr_count++;

      sum_residual = wide_t'(result.residual) + op.delta_residual;
      sum_net = wide_t'(result.net_hedge) + op.delta_net;
      if (!fits_signed(sum_residual, ResidualWidth)) begin
        result.freeze = FRZ_RESIDUAL_OVF;
      end else if (!fits_signed(sum_net, NetHedgeWidth)) begin
        result.freeze = FRZ_NET_OVF;
      end else begin
        residual[op.und]  = longint'(sum_residual);
        net_hedge[op.und] = longint'(sum_net);
        result.residual   = longint'(sum_residual);
        result.net_hedge  = longint'(sum_net);
        if (op.opt_ecc) result.freeze = FRZ_OPT_ECC;
      end
      return result;
    endfunction
  endclass

endpackage
