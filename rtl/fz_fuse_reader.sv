// Fuse reader and session merge

module fz_fuse_reader
  import fz_pkg::*;
#(
    parameter int unsigned READ_LATENCY = FUSE_BOOT_READ_LATENCY
) (
    input logic clk,
    input logic rst_n,

    // Fuse macro read port, owned while reader_busy is high
    output logic                   reader_fuse_read_en,
    output logic [FUSE_ADDR_W-1:0] reader_fuse_read_addr,
    input  logic [           31:0] fuse_read_data,
    output logic                   reader_busy,

    // Merged repair fields to the distributor, tiles in increasing order, 20 words each
    output logic                    reader_dist_valid,
    input  logic                    dist_reader_ready,
    output logic [TILE_INDEX_W-1:0] reader_dist_tile,
    output logic [      FLIT_W-1:0] reader_dist_data,
    output logic                    reader_dist_end,

    // Walk result for the programmer
    output logic                 reader_prog_valid,
    output logic [FUSE_ADDR_W:0] reader_prog_next_free,
    output logic                 reader_prog_blocked,

    // Register window 0x0500 to 0x07ff
    input  fz_reg_req_t regs_reader_req,
    output fz_reg_rsp_t reader_regs_rsp,

    // Status flags
    output logic reader_bad_session,
    output logic reader_truncated,
    output logic reader_merge_flagged
);

  localparam int unsigned MASK_INDEX_W = (FUSE_MASK_WORDS > 1) ? $clog2(FUSE_MASK_WORDS) : 1;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned BYTE_COUNT_W = 15;

  logic                     walk_merge_mask_valid;
  logic [ MASK_INDEX_W-1:0] walk_merge_mask_index;
  logic [             31:0] walk_merge_mask_word;
  logic                     walk_merge_start;
  logic                     walk_merge_last;
  logic                     merge_walk_done;
  logic                     walk_merge_finished;
  logic                     walk_decoder_word_valid;
  logic                     decoder_walk_word_ready;
  logic [             31:0] walk_decoder_word_data;
  logic                     walk_checked;
  logic [      COUNT_W-1:0] walk_committed;
  logic [      COUNT_W-1:0] walk_good;
  logic [      COUNT_W-1:0] walk_bad;
  logic [      COUNT_W-1:0] walk_skipped;
  logic                     walk_truncated;
  logic [    FUSE_ADDR_W:0] walk_next_free;
  logic [             15:0] walk_crc_words;
  logic [             15:0] walk_read_words;
  logic [ BYTE_COUNT_W-1:0] merge_decoder_bytes;
  logic                     decoder_merge_valid;
  logic                     merge_decoder_ready;
  logic [              2:0] decoder_merge_count;
  logic [             31:0] decoder_merge_data;
  logic                     decoder_busy;
  logic                     merge_flags_valid;
  logic [ TILE_INDEX_W-1:0] merge_flags_tile;
  logic [MEMS_PER_TILE-1:0] merge_flags_mask;

  // Header walk, CRC check and token words
  fz_fuse_walk #(
      .READ_LATENCY(READ_LATENCY)
  ) u_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .walk_fuse_read_en      (reader_fuse_read_en),
      .walk_fuse_read_addr    (reader_fuse_read_addr),
      .fuse_read_data         (fuse_read_data),
      .walk_busy              (reader_busy),
      .walk_merge_mask_valid  (walk_merge_mask_valid),
      .walk_merge_mask_index  (walk_merge_mask_index),
      .walk_merge_mask_word   (walk_merge_mask_word),
      .walk_merge_start       (walk_merge_start),
      .walk_merge_last        (walk_merge_last),
      .merge_walk_done        (merge_walk_done),
      .walk_merge_finished    (walk_merge_finished),
      .walk_decoder_word_valid(walk_decoder_word_valid),
      .decoder_walk_word_ready(decoder_walk_word_ready),
      .walk_decoder_word_data (walk_decoder_word_data),
      .walk_checked           (walk_checked),
      .walk_committed         (walk_committed),
      .walk_good              (walk_good),
      .walk_bad               (walk_bad),
      .walk_skipped           (walk_skipped),
      .walk_truncated         (walk_truncated),
      .walk_next_free         (walk_next_free),
      .walk_crc_words         (walk_crc_words),
      .walk_read_words        (walk_read_words)
  );

  // Token decode, four bytes a cycle
  fz_lz_decoder #(
      .WINDOW      (LZ_WINDOW),
      .BYTE_COUNT_W(BYTE_COUNT_W)
  ) u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (walk_merge_start),
      .start_bytes(merge_decoder_bytes),
      .word_valid (walk_decoder_word_valid),
      .word_ready (decoder_walk_word_ready),
      .word_data  (walk_decoder_word_data),
      .out_valid  (decoder_merge_valid),
      .out_ready  (merge_decoder_ready),
      .out_count  (decoder_merge_count),
      .out_data   (decoder_merge_data),
      .busy       (decoder_busy)
  );

  // Merge RAM and merged stream
  fz_fuse_merge u_merge (
      .clk                  (clk),
      .rst_n                (rst_n),
      .walk_merge_mask_valid(walk_merge_mask_valid),
      .walk_merge_mask_index(walk_merge_mask_index),
      .walk_merge_mask_word (walk_merge_mask_word),
      .walk_merge_start     (walk_merge_start),
      .walk_merge_last      (walk_merge_last),
      .merge_walk_done      (merge_walk_done),
      .walk_merge_finished  (walk_merge_finished),
      .merge_decoder_bytes  (merge_decoder_bytes),
      .decoder_merge_valid  (decoder_merge_valid),
      .merge_decoder_ready  (merge_decoder_ready),
      .decoder_merge_count  (decoder_merge_count),
      .decoder_merge_data   (decoder_merge_data),
      .decoder_merge_busy   (decoder_busy),
      .merge_flags_valid    (merge_flags_valid),
      .merge_flags_tile     (merge_flags_tile),
      .merge_flags_mask     (merge_flags_mask),
      .reader_dist_valid    (reader_dist_valid),
      .dist_reader_ready    (dist_reader_ready),
      .reader_dist_tile     (reader_dist_tile),
      .reader_dist_data     (reader_dist_data),
      .reader_dist_end      (reader_dist_end)
  );

  // Register window and merge flags
  fz_fuse_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .merge_flags_valid   (merge_flags_valid),
      .merge_flags_tile    (merge_flags_tile),
      .merge_flags_mask    (merge_flags_mask),
      .walk_checked        (walk_checked),
      .walk_busy           (reader_busy),
      .merge_loaded        (reader_dist_end),
      .walk_committed      (walk_committed),
      .walk_good           (walk_good),
      .walk_bad            (walk_bad),
      .walk_skipped        (walk_skipped),
      .walk_truncated      (walk_truncated),
      .walk_next_free      (walk_next_free),
      .walk_crc_words      (walk_crc_words),
      .walk_read_words     (walk_read_words),
      .regs_reader_req     (regs_reader_req),
      .reader_regs_rsp     (reader_regs_rsp),
      .reader_merge_flagged(reader_merge_flagged)
  );

  // Walk result, given once the fuse port is free
  assign reader_prog_valid = walk_checked && !reader_busy;
  assign reader_prog_next_free = walk_next_free;
  assign reader_prog_blocked = walk_truncated;
  assign reader_bad_session = (walk_bad != '0);
  assign reader_truncated = walk_truncated;

endmodule
