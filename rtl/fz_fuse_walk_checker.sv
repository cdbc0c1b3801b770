// Fuse walk checker

`ifndef SYNTHESIS

module fz_fuse_walk_checker (
  input logic clk,
  input logic rst_n,
  input logic token_push,
  input logic fifo_in_ready,
  input logic walk_merge_start,
  input logic merge_walk_done,
  input logic walk_decoder_word_valid,
  input logic decoder_walk_word_ready,
  input logic walk_merge_mask_valid
);

  // Token words are read only against free FIFO entries
  a_token_room: assert property (@(posedge clk) disable iff (!rst_n)
    token_push |-> fifo_in_ready);

  // A session starts after its mask words and is merged before the next one
  a_start_alone: assert property (@(posedge clk) disable iff (!rst_n)
    walk_merge_start |-> !walk_merge_mask_valid && !merge_walk_done);
  a_words_after_start: assert property (@(posedge clk) disable iff (!rst_n)
    walk_merge_start |-> !(walk_decoder_word_valid && decoder_walk_word_ready));

endmodule

bind fz_fuse_walk fz_fuse_walk_checker u_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .token_push             (token_push),
  .fifo_in_ready          (fifo_in_ready),
  .walk_merge_start       (walk_merge_start),
  .merge_walk_done        (merge_walk_done),
  .walk_decoder_word_valid(walk_decoder_word_valid),
  .decoder_walk_word_ready(decoder_walk_word_ready),
  .walk_merge_mask_valid  (walk_merge_mask_valid)
);

`endif
