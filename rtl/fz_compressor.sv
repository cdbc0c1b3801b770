// Repair compressor

module fz_compressor
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Session control from the programmer
    input  logic prog_comp_start,
    output logic comp_prog_busy,

    // Signature reads into the mesh, unicast read packets with an internal tag
    output logic              comp_inject_valid,
    input  logic              inject_comp_ready,
    output logic [FLIT_W-1:0] comp_inject_data,
    output logic              comp_inject_head,
    output logic              comp_inject_tail,

    // Read data of internal reads, every flit from the response sink
    input fz_flit_t sink_comp_flit,

    // Token words in stream order, then the session summary
    output logic                 comp_prog_word_valid,
    input  logic                 prog_comp_word_ready,
    output logic [         31:0] comp_prog_word,
    output logic                 comp_prog_end_valid,
    input  logic                 prog_comp_end_ready,
    output logic [NUM_TILES-1:0] comp_prog_mask,
    output logic [         15:0] comp_prog_token_bits,
    output logic [         31:0] comp_prog_bytes,
    output logic [         31:0] comp_prog_cycles
);

  // SKELETON: outputs held idle until the compressor is written
  logic unused;
  assign unused = ^{clk, rst_n, prog_comp_start, inject_comp_ready, sink_comp_flit, prog_comp_word_ready,
                    prog_comp_end_ready};
  assign comp_prog_busy = 1'b0;
  assign comp_inject_valid = 1'b0;
  assign comp_inject_data = '0;
  assign comp_inject_head = 1'b0;
  assign comp_inject_tail = 1'b0;
  assign comp_prog_word_valid = 1'b0;
  assign comp_prog_word = '0;
  assign comp_prog_end_valid = 1'b0;
  assign comp_prog_mask = '0;
  assign comp_prog_token_bits = '0;
  assign comp_prog_bytes = '0;
  assign comp_prog_cycles = '0;

endmodule
