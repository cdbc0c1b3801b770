// LZ round trip harness

module fz_lz_roundtrip_formal
  import fz_pkg::*;
#(
    parameter int unsigned WINDOW = 8,
    parameter int unsigned BYTES = 12,
    parameter int unsigned BOUND = 40,
    parameter int unsigned ENCODE_BOUND = 19,
    localparam int unsigned MESSAGE_W = 8 * BYTES,
    localparam int unsigned STREAM_W = 32 * ((9 * BYTES + 31) / 32),
    localparam int unsigned STREAM_WORDS = STREAM_W / 32,
    localparam int unsigned BIT_COUNT_W = $clog2(STREAM_W + 1),
    localparam int unsigned BYTE_INDEX_W = $clog2(BYTES + 1),
    localparam int unsigned CYCLE_W = $clog2(BOUND + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [MESSAGE_W-1:0] message
);

  logic started_q = 1'b0;
  logic [MESSAGE_W-1:0] message_value;
  logic [BYTE_INDEX_W-1:0] fed_q;
  logic [STREAM_W-1:0] stream_q;
  logic [BIT_COUNT_W-1:0] stream_bits_q;
  logic encoded_q;
  logic decoding_q;
  logic [BYTE_INDEX_W-1:0] word_index_q;
  logic [MESSAGE_W-1:0] decoded_q;
  logic [BYTE_INDEX_W-1:0] decoded_count_q;
  logic done_q;
  logic [CYCLE_W-1:0] cycle_q;

  logic encoder_in_valid;
  logic encoder_in_ready;
  logic token_valid;
  logic token_match;
  logic [7:0] token_literal;
  logic [4:0] token_length;
  logic [7:0] token_distance;
  logic token_last;
  logic decoder_start;
  logic word_valid;
  logic word_ready;
  logic [31:0] word_data;
  logic out_valid;
  logic [2:0] out_count;
  logic [31:0] out_data;
  logic decoder_busy;
  logic [13:0] token_value;
  logic [BIT_COUNT_W-1:0] token_bits;
  logic [7:0] in_byte;

  // Take the message once in the proofs, in the reset cycle, and hold it
`ifdef FORMAL
  logic [MESSAGE_W-1:0] message_held;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      message_held <= message;
    end
  end

  assign message_value = message_held;
`else
  assign message_value = message;
`endif

  // Encoder fed one byte a cycle
  assign encoder_in_valid = rst_n && started_q && (fed_q < BYTE_INDEX_W'(BYTES));

  always_comb begin
    in_byte = '0;
    for (int index = 0; index < BYTES; index++) begin
      if (fed_q == BYTE_INDEX_W'(index)) begin
        in_byte = message_value[8*index+:8];
      end
    end
  end

  fz_lz_encoder #(
      .WINDOW(WINDOW)
  ) u_encoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (encoder_in_valid),
      .in_ready      (encoder_in_ready),
      .in_byte       (in_byte),
      .in_last       (fed_q == BYTE_INDEX_W'(BYTES - 1)),
      .token_valid   (token_valid),
      .token_ready   (1'b1),
      .token_match   (token_match),
      .token_literal (token_literal),
      .token_length  (token_length),
      .token_distance(token_distance),
      .token_last    (token_last)
  );

  // Pack the tokens into the fuse bit stream
  assign token_value = token_match ? {token_distance, token_length, 1'b1}
                                   : {5'b0, token_literal, 1'b0};
  assign token_bits = token_match ? BIT_COUNT_W'(LZ_MATCH_BITS) : BIT_COUNT_W'(LZ_LITERAL_BITS);

  // Decoder fed the packed words, zeros after them
  assign decoder_start = encoded_q && !decoding_q;
  assign word_valid = decoding_q;
  always_comb begin
    word_data = '0;
    for (int word = 0; word < STREAM_WORDS; word++) begin
      if (word_index_q == BYTE_INDEX_W'(word)) begin
        word_data = stream_q[32*word+:32];
      end
    end
  end

  fz_lz_decoder #(
      .WINDOW      (WINDOW),
      .BYTE_COUNT_W(BYTE_INDEX_W)
  ) u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (decoder_start),
      .start_bytes(BYTE_INDEX_W'(BYTES)),
      .word_valid (word_valid),
      .word_ready (word_ready),
      .word_data  (word_data),
      .out_valid  (out_valid),
      .out_ready  (1'b1),
      .out_count  (out_count),
      .out_data   (out_data),
      .busy       (decoder_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fed_q <= '0;
      stream_q <= '0;
      stream_bits_q <= '0;
      encoded_q <= 1'b0;
      decoding_q <= 1'b0;
      word_index_q <= '0;
      decoded_q <= '0;
      decoded_count_q <= '0;
      done_q <= 1'b0;
      cycle_q <= '0;
    end else begin
      if (cycle_q != CYCLE_W'(BOUND)) begin
        cycle_q <= cycle_q + 1'b1;
      end
      if (encoder_in_valid && encoder_in_ready) begin
        fed_q <= fed_q + 1'b1;
      end
      if (token_valid && !encoded_q) begin
        stream_q <= stream_q | (STREAM_W'(token_value) << stream_bits_q);
        stream_bits_q <= stream_bits_q + token_bits;
        encoded_q <= token_last;
      end
      if (decoder_start) begin
        decoding_q <= 1'b1;
      end
      if (word_valid && word_ready) begin
        word_index_q <= word_index_q + 1'b1;
      end
      if (out_valid) begin
        for (int i = 0; i < 4; i++) begin
          if ((3'(i) < out_count) && (int'(decoded_count_q) + i < BYTES)) begin
            decoded_q[8*(int'(decoded_count_q)+i)+:8] <= out_data[8*i+:8];
          end
        end
        decoded_count_q <= decoded_count_q + BYTE_INDEX_W'(out_count);
      end
      done_q <= decoding_q && !decoder_start && !decoder_busy
              && (decoded_count_q == BYTE_INDEX_W'(BYTES));
    end
  end

  // First-cycle flag, harness state with a declared start value
  always @(posedge clk) begin
    started_q <= 1'b1;
  end

`ifdef FORMAL
  always @* begin
    // Hold reset in the first cycle only
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // The decoded bytes equal the message, and decoding ends within the bound
`ifndef FZ_LZ_ENCODE_ONLY
  always @(posedge clk) begin
    if (started_q && rst_n && done_q) begin
      assert (decoded_q == message_value);
    end
    if (started_q && rst_n && (cycle_q == CYCLE_W'(BOUND))) begin
      assert (done_q);
    end
  end
`endif
`endif

endmodule
