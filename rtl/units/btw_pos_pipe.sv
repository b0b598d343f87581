module btw_pos_pipe
  import btw_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // issued op
    input  logic                                 issue_valid,
    input  btw_op_kind_e                         issue_kind,
    input  logic           [       UndWidth-1:0] issue_und,
    input  logic                                 issue_opt_ecc,
    input  logic signed    [  ResidualWidth-1:0] issue_value,
    input  logic signed    [  NetHedgeWidth-1:0] issue_net_hedge,
    input  logic signed    [       QtyWidth-1:0] issue_qty,
    input  logic           [     UnitsWidth-1:0] issue_units,
    // logged operands of an undo op, one cycle after issue
    input  logic signed    [       QtyWidth-1:0] undo_qty,
    input  logic           [     UnitsWidth-1:0] undo_units,
    // updated position
    output logic                                 late_valid,
    output btw_op_kind_e                         late_kind,
    output logic           [       UndWidth-1:0] late_und,
    output btw_pos_entry_t                       late_pos,
    output logic signed    [OrderUnitsWidth-1:0] late_amount,
    output btw_freeze_e                          late_freeze,
    output logic                                 corr_inc,
    output logic                                 uncorr_inc
);

  localparam int FwdWidth = 3;
  localparam int HalfWidth = UnitsWidth / 2;
  localparam int PartialWidth = QtyWidth + HalfWidth + 1;
  localparam int ResidualWide = ResidualWidth + 1;
  localparam int NetWide = NetHedgeWidth + 1;

  typedef logic [FwdWidth-1:0] fwd_t;

  // distance back to the newest older op on the same underlying, zero for none
  localparam fwd_t FwdRam = 3'd0;
  localparam fwd_t FwdLate = 3'd1;
  localparam fwd_t FwdHist1 = 3'd2;
  localparam fwd_t FwdHist2 = 3'd3;
  localparam fwd_t FwdHist3 = 3'd4;

  typedef struct packed {
    btw_op_kind_e                      kind;
    logic [UndWidth-1:0]               und;
    logic                              multiply;
    logic                              set;
    logic                              opt_ecc;
    logic signed [OrderUnitsWidth-1:0] amount;
    fwd_t                              fwd;
  } stage_t;

  // stage 0, issue
  logic   s1_valid;
  logic   s2_valid;
  logic   s3_valid;
  stage_t s0;
  stage_t s1;
  stage_t s2;
  // verilator lint_off UNUSEDSIGNAL
  // the multiply flag has done its work by the last stage
  stage_t s3;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    s0.kind = issue_kind;
    s0.und = issue_und;
    s0.multiply = (issue_kind == OP_FILL && !issue_opt_ecc) || issue_kind == OP_UNDO;
    s0.set = issue_kind == OP_POS_WRITE || issue_kind == OP_CLEAR;
    s0.opt_ecc = issue_kind == OP_FILL && issue_opt_ecc;
    s0.amount = '0;
    if (issue_kind inside {OP_START, OP_COMMIT, OP_ABORT}) begin
      s0.amount = $signed(issue_value[OrderUnitsWidth-1:0]);
    end
    if (s1_valid && s1.und == issue_und) s0.fwd = FwdLate;
    else if (s2_valid && s2.und == issue_und) s0.fwd = FwdHist1;
    else if (s3_valid && s3.und == issue_und) s0.fwd = FwdHist2;
    else if (late_valid && late_und == issue_und) s0.fwd = FwdHist3;
    else s0.fwd = FwdRam;
  end

  logic signed [ResidualWidth-1:0] s1_value;
  logic signed [NetHedgeWidth-1:0] s1_net_hedge;
  logic signed [QtyWidth-1:0] s1_qty;
  logic [UnitsWidth-1:0] s1_units;
  logic s1_undo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= issue_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1 <= s0;
    s1_value <= issue_value;
    s1_net_hedge <= issue_net_hedge;
    s1_qty <= issue_qty;
    s1_units <= issue_units;
    s1_undo <= issue_kind == OP_UNDO;
  end

  // position array
  logic [PosWordBits-1:0] ram_rdata;
  logic [PosWordBits-1:0] ram_wdata;

  btw_secded_enc #(
      .DataWidth(PosEntryBits)
  ) u_enc (
      .data(late_pos),
      .code(ram_wdata)
  );

  btw_ram_1r1w #(
      .Depth(NumUnderlyings),
      .Width(PosWordBits)
  ) u_ram (
      .clk    (clk),
      .rd_en  (issue_valid),
      .rd_addr(issue_und),
      .rd_data(ram_rdata),
      .wr_en  (late_valid),
      .wr_addr(late_und),
      .wr_data(ram_wdata)
  );

  // stage 1: partial products, decode, addends
  logic signed [QtyWidth-1:0] mul_qty;
  logic [UnitsWidth-1:0] mul_units;
  logic signed [PartialWidth-1:0] partial_low;
  logic signed [PartialWidth-1:0] partial_high;

  // the operand select has a register of its own, as it fans out to 52 multiplexers
  assign mul_qty = s1_undo ? undo_qty : s1_qty;
  assign mul_units = s1_undo ? undo_units : s1_units;
  assign partial_low = PartialWidth'(mul_qty) * PartialWidth'($signed(
      {1'b0, mul_units[HalfWidth-1:0]}
  ));
  assign partial_high = PartialWidth'(mul_qty) * PartialWidth'($signed(
      mul_units[UnitsWidth-1:HalfWidth]
  ));

  btw_pos_entry_t ram_entry;
  logic ram_single;
  logic ram_double;

  btw_secded_dec #(
      .DataWidth(PosEntryBits)
  ) u_dec (
      .code      (ram_rdata),
      .data      (ram_entry),
      .single_err(ram_single),
      .double_err(ram_double)
  );

  logic signed [ResidualWidth-1:0] addend_residual;
  logic signed [NetWide-1:0] addend_net;
  logic signed [ResidualWidth-1:0] commit_units;
  logic signed [ResidualWidth-1:0] ioc_units;

  assign commit_units = ResidualWidth'($signed(s1.amount));
  assign ioc_units = ResidualWidth'($signed(s1_value[NetHedgeWidth-1:0]));

  always_comb begin
    addend_residual = '0;
    addend_net = '0;
    if (s1.kind == OP_COMMIT) begin
      addend_residual = -(commit_units <<< FracBits);
      addend_net = NetWide'($signed(s1.amount));
    end else if (s1.kind == OP_ADJUST) begin
      addend_residual = s1_value;
    end else if (s1.kind == OP_IOC) begin
      addend_residual = ioc_units <<< FracBits;
      addend_net = -NetWide'($signed(s1_value[NetHedgeWidth-1:0]));
    end else if (s1.kind == OP_POS_WRITE) begin
      addend_residual = s1_value;
      addend_net = NetWide'(s1_net_hedge);
    end
  end

  logic signed [PartialWidth-1:0] s2_partial_low;
  logic signed [PartialWidth-1:0] s2_partial_high;
  logic signed [ResidualWidth-1:0] s2_addend_residual;
  logic signed [NetWide-1:0] s2_addend_net;
  btw_pos_entry_t s2_ram_entry;
  logic s2_ram_single;
  logic s2_ram_double;

  always_ff @(posedge clk) begin
    s2 <= s1;
    s2_partial_low <= partial_low;
    s2_partial_high <= partial_high;
    s2_addend_residual <= addend_residual;
    s2_addend_net <= addend_net;
    s2_ram_entry <= ram_entry;
    s2_ram_single <= ram_single;
    s2_ram_double <= ram_double;
  end

  // stage 2: product
  logic signed [ProductWidth-1:0] product;

  assign product = (ProductWidth'(s2_partial_high) <<< HalfWidth) + ProductWidth'(s2_partial_low);

  logic signed [ResidualWidth-1:0] s3_addend_residual;
  logic signed [NetWide-1:0] s3_addend_net;
  btw_pos_entry_t s3_ram_entry;
  logic s3_ram_single;
  logic s3_ram_double;

  always_ff @(posedge clk) begin
    s3 <= s2;
    s3_addend_residual <= s2.multiply ? ResidualWidth'(product) : s2_addend_residual;
    s3_addend_net <= s2_addend_net;
    s3_ram_entry <= s2_ram_entry;
    s3_ram_single <= s2_ram_single;
    s3_ram_double <= s2_ram_double;
  end

  // stage 3: residual add, with the newest older result forwarded
  btw_pos_entry_t hist1;
  btw_pos_entry_t hist2;
  btw_pos_entry_t hist3;
  btw_pos_entry_t base;
  logic from_ram;
  logic signed [ResidualWide-1:0] sum_residual;
  logic signed [NetWide-1:0] sum_net;
  logic residual_ovf;
  logic net_ovf;
  btw_pos_entry_t result;
  btw_freeze_e freeze;

  always_comb begin
    case (s3.fwd)
      FwdLate:  base = late_pos;
      FwdHist1: base = hist1;
      FwdHist2: base = hist2;
      FwdHist3: base = hist3;
      default:  base = s3_ram_entry;
    endcase
  end

  assign from_ram = s3.fwd == FwdRam && !s3.set;
  assign sum_residual = ResidualWide'($signed(base.residual)) + ResidualWide'(s3_addend_residual);
  assign sum_net = NetWide'($signed(base.net_hedge)) + s3_addend_net;
  assign residual_ovf = sum_residual[ResidualWide-1] != sum_residual[ResidualWidth-1];
  assign net_ovf = sum_net[NetWide-1] != sum_net[NetHedgeWidth-1];

  always_comb begin
    if (s3.set) begin
      result.residual = s3_addend_residual;
      result.net_hedge = $signed(s3_addend_net[NetHedgeWidth-1:0]);
      freeze = FRZ_NONE;
    end else if (from_ram && s3_ram_double) begin
      result = '0;
      freeze = FRZ_POS_ECC;
    end else if (residual_ovf) begin
      result = base;
      freeze = FRZ_RESIDUAL_OVF;
    end else if (net_ovf) begin
      result = base;
      freeze = FRZ_NET_OVF;
    end else begin
      result.residual = $signed(sum_residual[ResidualWidth-1:0]);
      result.net_hedge = $signed(sum_net[NetHedgeWidth-1:0]);
      freeze = s3.opt_ecc ? FRZ_OPT_ECC : FRZ_NONE;
    end
  end

  // stage 4: late op, history for forwarding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid <= 1'b0;
      corr_inc   <= 1'b0;
      uncorr_inc <= 1'b0;
    end else begin
      late_valid <= s3_valid;
      corr_inc   <= s3_valid && from_ram && s3_ram_single;
      uncorr_inc <= s3_valid && from_ram && s3_ram_double;
    end
  end

  always_ff @(posedge clk) begin
    late_kind <= s3.kind;
    late_und <= s3.und;
    late_pos <= result;
    late_amount <= s3.amount;
    late_freeze <= freeze;
    hist1 <= late_pos;
    hist2 <= hist1;
    hist3 <= hist2;
  end

endmodule
