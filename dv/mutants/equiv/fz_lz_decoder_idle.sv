// LZ decoder output idle until its first start

module fz_lz_decoder_idle
  import fz_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [14:0] start_bytes,
    input logic        word_valid,
    input logic [31:0] word_data,
    input logic        out_ready
);

  logic        started_q;
  logic        word_ready;
  logic        out_valid;
  logic [ 2:0] out_count;
  logic [31:0] out_data;
  logic        busy;

  fz_lz_decoder #(
      .WINDOW      (LZ_WINDOW),
      .BYTE_COUNT_W(15)
  ) u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_bytes(start_bytes),
      .word_valid (word_valid),
      .word_ready (word_ready),
      .word_data  (word_data),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_count  (out_count),
      .out_data   (out_data),
      .busy       (busy)
  );

  // Set from the cycle after the first start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (start) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !started_q) begin
      assert (!out_valid);
    end
  end

endmodule
