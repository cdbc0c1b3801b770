// Single-port RAM wrapper

module fz_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [WIDTH-1:0]  wdata,
    output logic [WIDTH-1:0]  rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > FLOP_LIMIT_BITS;

  // Macro geometry
  localparam bit DEEP_MACRO = DEPTH > 256;
  localparam int unsigned MACRO_DEPTH = DEEP_MACRO ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = DEEP_MACRO ? 39 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned BANK_SLOTS = 1 << BANK_W;
  localparam int unsigned PADDED_W = SLICES * MACRO_WIDTH;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk) begin
      if (enable && write) begin
        storage_q[addr] <= wdata;
      end
      if (enable && !write) begin
        rdata_q <= storage_q[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [BANK_W-1:0] bank_select;
    logic [PADDED_W-1:0] padded_wdata;
    logic [PADDED_W-1:0] bank_rdata[BANK_SLOTS];
    logic [BANKS-1:0] bank_enable;
    logic read_q;
    logic [BANK_W-1:0] read_bank_q;
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] hold_q;

    // Split the address into bank and row
    if (BANKS > 1) begin : g_banked
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign bank_select = BANK_W'(addr >> MACRO_ADDR_W);
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign bank_select = '0;
    end

    assign padded_wdata = PADDED_W'(wdata);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_enable[bank] = enable && (bank_select == BANK_W'(bank));

      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        if (DEEP_MACRO) begin : g_deep
          fakeram7_2048x39 u_macro (
              .rd_out (bank_rdata[bank][slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (write),
              .wd_in  (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .clk    (clk),
              .ce_in  (bank_enable[bank])
          );
        end else begin : g_shallow
          fakeram7_256x32 u_macro (
              .rd_out (bank_rdata[bank][slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (write),
              .wd_in  (padded_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .clk    (clk),
              .ce_in  (bank_enable[bank])
          );
        end
      end
    end

    // Fill the unused bank slots so the read select stays inside the array
    for (genvar slot = BANKS; slot < BANK_SLOTS; slot++) begin : g_unused_bank
      assign bank_rdata[slot] = '0;
    end

    // Track the last read. The macro output is not defined after a write or an idle
    // cycle, so a holding register keeps the last read word for those cycles.
    always_ff @(posedge clk) begin
      read_q <= enable && !write;
      if (enable && !write) begin
        read_bank_q <= bank_select;
      end
      if (read_q) begin
        hold_q <= read_word;
      end
    end

    assign read_word = bank_rdata[read_bank_q][WIDTH-1:0];
    assign rdata = read_q ? read_word : hold_q;

  end

endmodule
