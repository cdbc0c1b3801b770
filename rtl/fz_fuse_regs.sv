// Fuse reader registers and merge flags

module fz_fuse_regs
  import fz_pkg::*;
#(
    localparam int unsigned COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Flagged memories of one tile
    input logic                     merge_flags_valid,
    input logic [ TILE_INDEX_W-1:0] merge_flags_tile,
    input logic [MEMS_PER_TILE-1:0] merge_flags_mask,

    // Walk and load state
    input logic                 walk_checked,
    input logic                 walk_busy,
    input logic                 merge_loaded,
    input logic [  COUNT_W-1:0] walk_committed,
    input logic [  COUNT_W-1:0] walk_good,
    input logic [  COUNT_W-1:0] walk_bad,
    input logic [  COUNT_W-1:0] walk_skipped,
    input logic                 walk_truncated,
    input logic [FUSE_ADDR_W:0] walk_next_free,
    input logic [         15:0] walk_crc_words,
    input logic [         15:0] walk_read_words,

    // Register window
    input  fz_reg_req_t regs_reader_req,
    output fz_reg_rsp_t reader_regs_rsp,

    output logic reader_merge_flagged
);

  localparam int unsigned PAIRS = NUM_TILES / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned FLAG_W = MEMS_PER_TILE;
  localparam int unsigned STATUS_CHECKED_BIT = 0;
  localparam int unsigned STATUS_RELEASED_BIT = 1;
  localparam int unsigned STATUS_LOADED_BIT = 2;
  localparam int unsigned STATUS_BAD_BIT = 3;
  localparam int unsigned STATUS_TRUNCATED_BIT = 4;
  localparam int unsigned STATUS_FLAGGED_BIT = 5;
  localparam int unsigned NEXT_FREE_BLOCKED_BIT = 31;
  localparam logic [APB_ADDR_W-1:0] FLAGS_END = REG_MERGE_FLAGS + APB_ADDR_W'(4 * PAIRS);

  typedef enum logic [1:0] {
    FLAG_IDLE  = 2'd0,
    FLAG_WRITE = 2'd1
  } flag_state_e;

  flag_state_e flag_state_q;
  logic [NUM_TILES-1:0] flagged_q;
  logic update_valid_q;
  logic [TILE_INDEX_W-1:0] update_tile_q;
  logic [FLAG_W-1:0] update_mask_q;
  logic ready_q;
  logic error_q;
  logic [31:0] rdata_q;
  logic flags_read_q;

  logic [1:0] bank_enable;
  logic [1:0] bank_write;
  logic [PAIR_W-1:0] bank_addr[2];
  logic [FLAG_W-1:0] bank_wdata[2];
  logic [FLAG_W-1:0] bank_rdata[2];
  logic update_read;
  logic update_write;
  logic [FLAG_W-1:0] update_value;
  logic request_flags;
  logic request_known;
  logic [PAIR_W-1:0] request_pair;
  logic flags_read;
  logic [31:0] local_rdata;

  // One update waits here; updates come at most once a tile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      update_tile_q  <= '0;
      update_mask_q  <= '0;
    end else if (merge_flags_valid) begin
      update_valid_q <= 1'b1;
      update_tile_q  <= merge_flags_tile;
      update_mask_q  <= merge_flags_mask;
    end else if (update_write) begin
      update_valid_q <= 1'b0;
    end
  end

  // Read the old flags of a flagged tile, then write the union
  assign update_read = (flag_state_q == FLAG_IDLE) && update_valid_q && flagged_q[update_tile_q];
  assign update_write = ((flag_state_q == FLAG_IDLE) && update_valid_q && !flagged_q[update_tile_q])
                      || (flag_state_q == FLAG_WRITE);
  assign update_value = update_mask_q
                      | ((flag_state_q == FLAG_WRITE) ? bank_rdata[update_tile_q[0]] : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_state_q <= FLAG_IDLE;
      flagged_q <= '0;
    end else begin
      flag_state_q <= update_read ? FLAG_WRITE : FLAG_IDLE;
      if (update_write) begin
        flagged_q[update_tile_q] <= 1'b1;
      end
    end
  end

  // Two banks, even and odd tiles, so one register read returns a pair
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write[bank] = update_write && (update_tile_q[0] == 1'(bank));
      bank_enable[bank] = bank_write[bank] || (update_read && (update_tile_q[0] == 1'(bank)))
                        || flags_read;
      bank_addr[bank] = (update_read || update_write) ? PAIR_W'(update_tile_q >> 1) : request_pair;
      bank_wdata[bank] = update_value;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    fz_ram_sp #(
        .WIDTH(FLAG_W),
        .DEPTH(PAIRS)
    ) u_flags (
        .clk   (clk),
        .enable(bank_enable[bank]),
        .write (bank_write[bank]),
        .addr  (bank_addr[bank]),
        .wdata (bank_wdata[bank]),
        .rdata (bank_rdata[bank])
    );
  end

  assign reader_merge_flagged = |flagged_q;

  // The window is read-only, so write data is never used
  logic unused_wdata;
  assign unused_wdata = ^regs_reader_req.wdata;

  // Address decode
  assign request_flags = (regs_reader_req.addr >= REG_MERGE_FLAGS)
                       && (regs_reader_req.addr < FLAGS_END) && (regs_reader_req.addr[1:0] == 2'b00);
  assign request_pair = PAIR_W'((regs_reader_req.addr - REG_MERGE_FLAGS) >> 2);

  always_comb begin
    request_known = 1'b1;
    local_rdata   = '0;
    case (regs_reader_req.addr)
      REG_BOOT_STATUS: begin
        local_rdata[STATUS_CHECKED_BIT] = walk_checked;
        local_rdata[STATUS_RELEASED_BIT] = !walk_busy;
        local_rdata[STATUS_LOADED_BIT] = merge_loaded;
        local_rdata[STATUS_BAD_BIT] = (walk_bad != '0);
        local_rdata[STATUS_TRUNCATED_BIT] = walk_truncated;
        local_rdata[STATUS_FLAGGED_BIT] = reader_merge_flagged;
      end
      REG_BOOT_SESSIONS: begin
        local_rdata = {walk_skipped, walk_bad, walk_good, walk_committed};
      end
      REG_BOOT_NEXT_FREE: begin
        local_rdata[FUSE_ADDR_W:0] = walk_next_free;
        local_rdata[NEXT_FREE_BLOCKED_BIT] = walk_truncated;
      end
      REG_BOOT_READ_WORDS: begin
        local_rdata = {walk_read_words, walk_crc_words};
      end
      default: begin
        request_known = 1'b0;
      end
    endcase
  end

  // Answer the window: plain registers after one cycle, flags after the bank read
  assign flags_read = regs_reader_req.valid && !ready_q && !flags_read_q && request_flags
                    && !regs_reader_req.write
                    && !update_valid_q && (flag_state_q == FLAG_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
      flags_read_q <= 1'b0;
    end else begin
      flags_read_q <= flags_read;
      ready_q <= regs_reader_req.valid && !ready_q && !flags_read_q
               && (!request_flags || regs_reader_req.write);
      error_q <= regs_reader_req.write || !request_known;
      rdata_q <= regs_reader_req.write ? '0 : local_rdata;
    end
  end

  always_comb begin
    reader_regs_rsp.ready = ready_q || flags_read_q;
    reader_regs_rsp.error = !flags_read_q && error_q;
    reader_regs_rsp.rdata = rdata_q;
    if (flags_read_q) begin
      reader_regs_rsp.rdata = {
        flagged_q[{request_pair, 1'b1}] ? bank_rdata[1] : '0,
        flagged_q[{request_pair, 1'b0}] ? bank_rdata[0] : '0
      };
    end
  end

endmodule
