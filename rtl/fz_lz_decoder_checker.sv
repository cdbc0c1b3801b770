// LZ decoder checker

`ifndef SYNTHESIS

module fz_lz_decoder_checker (
  input logic        clk,
  input logic        rst_n,
  input logic        start,
  input logic        word_ready,
  input logic        out_valid,
  input logic        out_ready,
  input logic [2:0]  out_count,
  input logic [31:0] out_data,
  input logic        busy,
  input logic        remain_some_q,
  input logic        remain_any,
  input logic        token_present_q,
  input logic        token_whole
);

  // Decoded bytes hold until taken, one to four at a time
  a_out_hold: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(out_count) && $stable(out_data));
  a_out_count: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (out_count >= 3'd1) && (out_count <= 3'd4));

  // A start takes no word and leaves nothing pending but the output register
  a_start_word: assert property (@(posedge clk) disable iff (!rst_n)
    start |-> !word_ready);
  a_busy_output: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> busy);

  // The flop for bytes left follows the byte count
  a_remain_some: assert property (@(posedge clk) disable iff (!rst_n)
    remain_some_q == remain_any);

  // The flop for a whole token follows the buffer
  a_token_present: assert property (@(posedge clk) disable iff (!rst_n)
    token_present_q == token_whole);

endmodule

bind fz_lz_decoder fz_lz_decoder_checker u_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .start     (start),
  .word_ready(word_ready),
  .out_valid (out_valid),
  .out_ready (out_ready),
  .out_count (out_count),
  .out_data  (out_data),
  .busy         (busy),
  .remain_some_q(remain_some_q),
  .remain_any   (remain_q != '0),
  .token_present_q(token_present_q),
  .token_whole    (buffer_bits_q >= (buffer_q[0] ? 7'(fz_pkg::LZ_MATCH_BITS)
                                                 : 7'(fz_pkg::LZ_LITERAL_BITS)))
);

`endif
