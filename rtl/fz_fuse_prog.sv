// Fuse programmer

module fz_fuse_prog
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input fz_ctrl_cfg_t regs_ctrl_cfg,

    // Register window 0x0400 to 0x04ff
    input  fz_reg_req_t regs_prog_req,
    output fz_reg_rsp_t prog_regs_rsp,

    // Boot walk result: first free word, and a cut-off session that blocks appends
    input logic                 reader_prog_valid,
    input logic [FUSE_ADDR_W:0] reader_prog_next_free,
    input logic                 reader_prog_blocked,

    // Compressor
    output logic                 prog_comp_start,
    input  logic                 comp_prog_busy,
    input  logic                 comp_prog_word_valid,
    output logic                 prog_comp_word_ready,
    input  logic [         31:0] comp_prog_word,
    input  logic                 comp_prog_end_valid,
    output logic                 prog_comp_end_ready,
    input  logic [NUM_TILES-1:0] comp_prog_mask,
    input  logic [         15:0] comp_prog_token_bits,
    input  logic [         31:0] comp_prog_bytes,
    input  logic [         31:0] comp_prog_cycles,

    // Fuse macro
    output logic                       prog_fuse_read_en,
    output logic [    FUSE_ADDR_W-1:0] prog_fuse_read_addr,
    input  logic [               31:0] fuse_read_data,
    output logic                       fuse_prog_pulse,
    output logic [FUSE_BIT_ADDR_W-1:0] fuse_prog_addr,

    output logic prog_busy
);

  // SKELETON: outputs held idle until the programmer is written
  logic unused;
  assign unused = ^{regs_ctrl_cfg, regs_prog_req, reader_prog_valid, reader_prog_next_free,
                    reader_prog_blocked, comp_prog_busy, comp_prog_word_valid, comp_prog_word,
                    comp_prog_end_valid, comp_prog_mask, comp_prog_token_bits, comp_prog_bytes,
                    comp_prog_cycles, fuse_read_data};
  logic answered_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answered_q <= 1'b0;
    else answered_q <= regs_prog_req.valid && !answered_q;
  end
  assign prog_regs_rsp.ready = answered_q;
  assign prog_regs_rsp.error = answered_q;
  assign prog_regs_rsp.rdata = '0;
  assign prog_comp_start = 1'b0;
  assign prog_comp_word_ready = 1'b0;
  assign prog_comp_end_ready = 1'b0;
  assign prog_fuse_read_en = 1'b0;
  assign prog_fuse_read_addr = '0;
  assign fuse_prog_pulse = 1'b0;
  assign fuse_prog_addr = '0;
  assign prog_busy = 1'b0;

endmodule
