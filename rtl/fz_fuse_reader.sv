// Fuse reader and session merge

module fz_fuse_reader
  import fz_pkg::*;
(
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

  // SKELETON: a blank array until the reader is written
  logic unused;
  assign unused = ^{fuse_read_data, dist_reader_ready, regs_reader_req};
  logic answered_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answered_q <= 1'b0;
    else answered_q <= regs_reader_req.valid && !answered_q;
  end
  assign reader_regs_rsp.ready = answered_q;
  assign reader_regs_rsp.error = answered_q;
  assign reader_regs_rsp.rdata = '0;
  assign reader_fuse_read_en = 1'b0;
  assign reader_fuse_read_addr = '0;
  assign reader_busy = 1'b0;
  assign reader_dist_valid = 1'b0;
  assign reader_dist_tile = '0;
  assign reader_dist_data = '0;
  assign reader_dist_end = 1'b1;
  assign reader_prog_valid = 1'b1;
  assign reader_prog_next_free = '0;
  assign reader_prog_blocked = 1'b0;
  assign reader_bad_session = 1'b0;
  assign reader_truncated = 1'b0;
  assign reader_merge_flagged = 1'b0;

endmodule
