module btw_opt_tbl
  import btw_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
           btw_lkp_if.tbl             lkp,
           btw_opt_host_if.tbl        host,
    input  logic               [15:0] scrub_interval,
    output logic                      init_busy,
    output logic                      corr_inc,
    output logic                      uncorr_inc
);

  typedef enum logic [1:0] {
    READ_LOOKUP = 2'd0,
    READ_HOST   = 2'd1,
    READ_SCRUB  = 2'd2
  } read_source_e;

  typedef logic [OptIdWidth-1:0] addr_t;
  typedef logic [OptWordBits-1:0] word_t;

  // word layout: index code in the upper bits, units code in the lower ones
  function automatic word_t word_of(input logic [OptIndexCode-1:0] index_word,
                                    input logic [OptUnitsCode-1:0] units_word);
    return {index_word, units_word};
  endfunction

  // post-reset clear
  addr_t clear_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy  <= 1'b1;
      clear_addr <= '0;
    end else if (init_busy) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_addr == addr_t'(NumOptions - 1)) init_busy <= 1'b0;
    end
  end

  // scrub timer
  logic [15:0] scrub_timer;
  addr_t scrub_addr;
  logic scrub_due;
  logic scrub_go;

  assign scrub_due = scrub_interval != '0 && scrub_timer >= scrub_interval;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_timer <= '0;
      scrub_addr  <= '0;
    end else begin
      if (scrub_go) begin
        scrub_timer <= 16'd1;
        scrub_addr  <= scrub_addr + 1'b1;
      end else if (scrub_timer < scrub_interval) begin
        scrub_timer <= scrub_timer + 1'b1;
      end
    end
  end

  // write-back slot
  logic wb_valid;
  addr_t wb_addr;
  word_t wb_word;
  logic wb_go;
  logic wb_set;
  word_t wb_set_word;

  // port schedule: clear, lookup, host, write-back, scrub
  logic lookup_go;
  logic host_go;
  logic ram_en;
  logic ram_write;
  addr_t ram_addr;
  word_t ram_wdata;
  word_t ram_rdata;
  logic [OptIndexCode-1:0] host_index_code;
  logic [OptUnitsCode-1:0] host_units_code;

  assign lookup_go = !init_busy && lkp.req_valid;
  assign host_go = !init_busy && !lkp.req_valid && host.valid;
  assign wb_go = !init_busy && !lkp.req_valid && !host.valid && wb_valid;
  assign scrub_go = !init_busy && !lkp.req_valid && !host.valid && !wb_valid && !wb_set
      && scrub_due;

  assign host.ready = host_go;

  btw_secded_enc #(
      .DataWidth(OptIndexBits)
  ) u_host_index_enc (
      .data(host.entry.index),
      .code(host_index_code)
  );

  btw_secded_enc #(
      .DataWidth(UnitsWidth)
  ) u_host_units_enc (
      .data(host.entry.hedge_units),
      .code(host_units_code)
  );

  always_comb begin
    ram_en    = 1'b1;
    ram_write = 1'b0;
    ram_addr  = lkp.req_opt_id;
    ram_wdata = '0;
    if (init_busy) begin
      ram_write = 1'b1;
      ram_addr  = clear_addr;
    end else if (lookup_go) begin
      ram_addr = lkp.req_opt_id;
    end else if (host_go) begin
      ram_write = host.write;
      ram_addr  = host.opt_id;
      ram_wdata = word_of(host_index_code, host_units_code);
    end else if (wb_go) begin
      ram_write = 1'b1;
      ram_addr  = wb_addr;
      ram_wdata = wb_word;
    end else if (scrub_go) begin
      ram_addr = scrub_addr;
    end else begin
      ram_en = 1'b0;
    end
  end

  btw_ram_sp #(
      .Depth(NumOptions),
      .Width(OptWordBits)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read in flight
  logic read_valid;
  read_source_e read_source;
  addr_t read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      read_source <= READ_LOOKUP;
      read_addr   <= '0;
    end else begin
      read_valid  <= lookup_go || (host_go && !host.write) || scrub_go;
      read_source <= lookup_go ? READ_LOOKUP : host_go ? READ_HOST : READ_SCRUB;
      read_addr   <= ram_addr;
    end
  end

  // decode
  logic [OptIndexCode-1:0] index_code;
  logic [OptUnitsCode-1:0] units_code;
  btw_opt_entry_t read_entry;
  logic index_single;
  logic index_double;
  logic units_single;
  logic units_double;
  logic [OptIndexCode-1:0] index_fixed;
  logic [OptUnitsCode-1:0] units_fixed;

  assign {index_code, units_code} = ram_rdata;

  btw_secded_dec #(
      .DataWidth(OptIndexBits)
  ) u_index_dec (
      .code      (index_code),
      .data      (read_entry.index),
      .single_err(index_single),
      .double_err(index_double)
  );

  btw_secded_dec #(
      .DataWidth(UnitsWidth)
  ) u_units_dec (
      .code      (units_code),
      .data      (read_entry.hedge_units),
      .single_err(units_single),
      .double_err(units_double)
  );

  btw_secded_enc #(
      .DataWidth(OptIndexBits)
  ) u_fix_index_enc (
      .data(read_entry.index),
      .code(index_fixed)
  );

  btw_secded_enc #(
      .DataWidth(UnitsWidth)
  ) u_fix_units_enc (
      .data(read_entry.hedge_units),
      .code(units_fixed)
  );

  // A host write after the read makes the corrected word stale, so it
  // cancels the write-back both before and after the slot is taken.
  logic host_writes_read;
  logic host_writes_slot;

  assign host_writes_read = host_go && host.write && host.opt_id == read_addr;
  assign host_writes_slot = wb_valid && host_go && host.write && host.opt_id == wb_addr;

  // a code word that cannot be corrected is written back as it was read
  assign wb_set_word = word_of(
      index_double ? index_code : index_fixed, units_double ? units_code : units_fixed
  );
  assign wb_set = read_valid && (index_single || units_single) && !host_writes_read
      && (!wb_valid || wb_go);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
    end else if (wb_set) begin
      wb_valid <= 1'b1;
    end else if (wb_go || host_writes_slot) begin
      wb_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_set) begin
      wb_addr <= read_addr;
      wb_word <= wb_set_word;
    end
  end

  // responses, two cycles after the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lkp.rsp_valid  <= 1'b0;
      host.rsp_valid <= 1'b0;
      corr_inc       <= 1'b0;
      uncorr_inc     <= 1'b0;
    end else begin
      lkp.rsp_valid  <= read_valid && read_source == READ_LOOKUP;
      host.rsp_valid <= read_valid && read_source == READ_HOST;
      corr_inc       <= read_valid && (index_single || units_single);
      uncorr_inc     <= read_valid && (index_double || units_double);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      lkp.rsp.entry      <= read_entry;
      lkp.rsp.index_err  <= index_double;
      lkp.rsp.units_err  <= units_double;
      host.rsp_entry     <= read_entry;
      host.rsp_index_err <= index_double;
      host.rsp_units_err <= units_double;
    end
  end

endmodule
