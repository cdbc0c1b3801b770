// LZ decoder idle properties

`ifndef SYNTHESIS

module fz_lz_decoder_idle_props
  import fz_pkg::*;
#(
  parameter int unsigned TOKEN_W = 24,
  parameter int unsigned BYTE_COUNT_W = 4
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    start,
  input logic                    word_valid,
  input logic [63:0]             buffer_q,
  input logic [6:0]              buffer_bits_q,
  input logic [TOKEN_W-1:0]      token_q,
  input logic                    token_valid_q,
  input logic                    copy_active_q,
  input logic [5:0]              copy_left_q,
  input logic [8:0]              copy_distance_q,
  input logic [BYTE_COUNT_W-1:0] position_q,
  input logic [BYTE_COUNT_W-1:0] remain_q,
  input logic                    out_valid_q,
  input logic [2:0]              out_count_q,
  input logic [31:0]             out_data_q
);

  logic started_q;
  logic at_reset;

  // Note any start or word since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (start || word_valid) begin
      started_q <= 1'b1;
    end
  end

  // Every register but the history holds its reset value until the first start
  assign at_reset = (buffer_q == '0) && (buffer_bits_q == '0) && (token_q == '0) &&
                    !token_valid_q && !copy_active_q && (copy_left_q == '0) &&
                    (copy_distance_q == '0) && (position_q == '0) && (remain_q == '0) &&
                    !out_valid_q && (out_count_q == '0) && (out_data_q == '0);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n && !started_q) begin
      assert (at_reset);
    end
  end
`else
  p_at_reset: assert property (@(posedge clk) disable iff (!rst_n) !started_q |-> at_reset);
`endif

endmodule

bind fz_lz_decoder fz_lz_decoder_idle_props #(
  .TOKEN_W     ($bits(token_q)),
  .BYTE_COUNT_W(BYTE_COUNT_W)
) u_idle_props (
  .clk            (clk),
  .rst_n          (rst_n),
  .start          (start),
  .word_valid     (word_valid),
  .buffer_q       (buffer_q),
  .buffer_bits_q  (buffer_bits_q),
  .token_q        (token_q),
  .token_valid_q  (token_valid_q),
  .copy_active_q  (copy_active_q),
  .copy_left_q    (copy_left_q),
  .copy_distance_q(copy_distance_q),
  .position_q     (position_q),
  .remain_q       (remain_q),
  .out_valid_q    (out_valid_q),
  .out_count_q    (out_count_q),
  .out_data_q     (out_data_q)
);

`endif
