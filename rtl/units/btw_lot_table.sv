module btw_lot_table
  import btw_pkg::*;
#(
    parameter int WriteBackSlots = 4
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           early_valid,
    input  btw_op_early_t  early,
    output btw_lot_entry_t entry,
    output logic           entry_lost,
    output logic           init_busy,
    output logic           corr_inc,
    output logic           uncorr_inc
);

  localparam int SlotIndexWidth = $clog2(WriteBackSlots);

  // op at the port
  logic issued;
  logic writes;
  btw_lot_entry_t written;

  assign issued = early_valid && early.kind != OP_NONE;
  assign writes = issued && (early.kind == OP_CLEAR
      || (early.kind == OP_LOT_WRITE && early.lot_reject == LOT_REJ_NONE));
  assign written = early.kind == OP_CLEAR ? '0 : early.lot;

  // Corrected and cleared words wait here for an idle port cycle. Reads of
  // their underlying take the copy instead of the word in the array.
  logic [WriteBackSlots-1:0] slot_valid;
  logic [UndWidth-1:0] slot_und[WriteBackSlots];
  btw_lot_entry_t slot_entry[WriteBackSlots];

  logic [WriteBackSlots-1:0] slot_match;
  logic held;
  btw_lot_entry_t held_entry;

  always_comb begin
    held_entry = '0;
    for (int i = 0; i < WriteBackSlots; i++) begin
      slot_match[i] = slot_valid[i] && slot_und[i] == early.und;
      if (slot_match[i]) held_entry |= slot_entry[i];
    end
  end

  assign held = |slot_match;

  // write-back slot for an idle cycle
  logic write_back;
  logic [SlotIndexWidth-1:0] write_back_slot;

  always_comb begin
    write_back_slot = '0;
    for (int i = WriteBackSlots - 1; i >= 0; i--) begin
      if (slot_valid[i]) write_back_slot = SlotIndexWidth'(i);
    end
  end

  assign write_back = !issued && slot_valid != '0;

  // array port
  logic ram_enable;
  logic ram_write;
  logic [UndWidth-1:0] ram_addr;
  btw_lot_entry_t ram_data;
  logic [LotWordBits-1:0] ram_wdata;
  logic [LotWordBits-1:0] ram_rdata;

  assign ram_enable = issued || write_back;
  assign ram_write  = issued ? writes : 1'b1;
  assign ram_addr   = issued ? early.und : slot_und[write_back_slot];
  assign ram_data   = issued ? written : slot_entry[write_back_slot];

  btw_secded_enc #(
      .DataWidth(LotEntryBits)
  ) u_enc (
      .data(ram_data),
      .code(ram_wdata)
  );

  btw_ram_sp #(
      .Depth(NumUnderlyings),
      .Width(LotWordBits)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read stages
  typedef struct packed {
    logic [UndWidth-1:0] und;
    logic                writes;
    logic                held;
    btw_lot_entry_t      entry;
  } read_t;

  logic  read_valid_1;
  read_t read_1;

  always_ff @(posedge clk) begin
    if (!rst_n) read_valid_1 <= 1'b0;
    else read_valid_1 <= issued;
  end

  always_ff @(posedge clk) begin
    read_1.und <= early.und;
    read_1.writes <= writes;
    read_1.held <= writes || held;
    read_1.entry <= writes ? written : held_entry;
  end

  // decode
  btw_lot_entry_t decoded;
  logic single_err;
  logic double_err;

  btw_secded_dec #(
      .DataWidth(LotEntryBits)
  ) u_dec (
      .code      (ram_rdata),
      .data      (decoded),
      .single_err(single_err),
      .double_err(double_err)
  );

  logic read_valid_2;
  read_t read_2;
  btw_lot_entry_t decoded_2;
  logic single_2;
  logic double_2;

  always_ff @(posedge clk) begin
    if (!rst_n) read_valid_2 <= 1'b0;
    else read_valid_2 <= read_valid_1;
  end

  always_ff @(posedge clk) begin
    read_2 <= read_1;
    decoded_2 <= decoded;
    single_2 <= single_err;
    double_2 <= double_err;
  end

  // resolve against the two ops ahead, whose fixes are not in the slots yet
  typedef struct packed {
    logic [UndWidth-1:0] und;
    btw_lot_entry_t      entry;
    logic                lost;
  } resolved_t;

  logic resolved_valid_3;
  resolved_t resolved_3;
  logic resolved_valid_4;
  resolved_t resolved_4;

  logic ahead_3;
  logic ahead_4;
  logic from_array;
  logic corrected;
  logic lost;
  btw_lot_entry_t resolved_entry;

  assign ahead_3 = resolved_valid_3 && resolved_3.und == read_2.und;
  assign ahead_4 = resolved_valid_4 && resolved_4.und == read_2.und;
  assign from_array = read_valid_2 && !read_2.writes && !ahead_3 && !ahead_4 && !read_2.held;
  assign corrected = from_array && single_2;
  assign lost = from_array && double_2;

  always_comb begin
    if (read_2.writes) resolved_entry = read_2.entry;
    else if (ahead_3) resolved_entry = resolved_3.entry;
    else if (ahead_4) resolved_entry = resolved_4.entry;
    else if (read_2.held) resolved_entry = read_2.entry;
    else if (double_2) resolved_entry = '0;
    else resolved_entry = decoded_2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolved_valid_3 <= 1'b0;
      resolved_valid_4 <= 1'b0;
      corr_inc <= 1'b0;
      uncorr_inc <= 1'b0;
    end else begin
      resolved_valid_3 <= read_valid_2;
      resolved_valid_4 <= resolved_valid_3;
      corr_inc <= corrected;
      uncorr_inc <= lost;
    end
  end

  always_ff @(posedge clk) begin
    resolved_3.und <= read_2.und;
    resolved_3.entry <= resolved_entry;
    resolved_3.lost <= lost;
    resolved_4 <= resolved_3;
  end

  assign entry = resolved_4.entry;
  assign entry_lost = resolved_4.lost;

  // A fix is not kept when one of the two later ops already wrote the same
  // entry, because that write is newer than the fix.
  logic keep;
  logic [WriteBackSlots-1:0] slot_free;
  logic [SlotIndexWidth-1:0] free_slot;

  assign keep = (corrected || lost)
      && !(read_valid_1 && read_1.writes && read_1.und == read_2.und)
      && !(writes && early.und == read_2.und);

  always_comb begin
    slot_free = ~slot_valid;
    free_slot = '0;
    for (int i = WriteBackSlots - 1; i >= 0; i--) begin
      if (slot_free[i]) free_slot = SlotIndexWidth'(i);
    end
  end

  // A fix that finds every slot taken is dropped. The array keeps the bad
  // word, and its next read meets the error again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      for (int i = 0; i < WriteBackSlots; i++) begin
        if (writes && slot_match[i]) slot_valid[i] <= 1'b0;
      end
      if (write_back) slot_valid[write_back_slot] <= 1'b0;
      if (keep && slot_free != '0) slot_valid[free_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (keep && slot_free != '0) begin
      slot_und[free_slot]   <= read_2.und;
      slot_entry[free_slot] <= resolved_entry;
    end
  end

  // post-reset clear, one op per underlying
  logic [UndWidth-1:0] cleared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared   <= '0;
      init_busy <= 1'b1;
    end else if (init_busy && issued && early.kind == OP_CLEAR) begin
      cleared <= cleared + 1'b1;
      if (cleared == UndWidth'(NumUnderlyings - 1)) init_busy <= 1'b0;
    end
  end

endmodule
