// LZ decoder harness

module fz_lz_decode_formal
  import fz_pkg::*;
#(
    parameter int unsigned WINDOW = 8,
    parameter int unsigned BYTES = 12,
    parameter int unsigned BOUND = 18,
    localparam int unsigned MESSAGE_W = 8 * BYTES,
    localparam int unsigned STREAM_W = 32 * ((9 * BYTES + 31) / 32),
    localparam int unsigned STREAM_WORDS = STREAM_W / 32,
    localparam int unsigned BIT_COUNT_W = $clog2(STREAM_W + 1),
    localparam int unsigned BYTE_INDEX_W = $clog2(BYTES + 1),
    localparam int unsigned POSITION_W = 7,
    localparam int unsigned CYCLE_W = $clog2(BOUND + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [MESSAGE_W-1:0] message,
    input logic [ STREAM_W-1:0] stream
);

  logic started_q = 1'b0;
  logic [MESSAGE_W-1:0] message_q;
  logic [STREAM_W-1:0] stream_q;
  logic [STREAM_W-1:0] parse_stream_q;
  logic [BIT_COUNT_W-1:0] parse_bit_q;
  logic [POSITION_W-1:0] parse_position_q;
  logic parse_done_q;
  logic decoding_q;
  logic [BYTE_INDEX_W-1:0] word_index_q;
  logic [MESSAGE_W-1:0] decoded_q;
  logic [BYTE_INDEX_W-1:0] decoded_count_q;
  logic done_q;
  logic [CYCLE_W-1:0] cycle_q;

  logic [13:0] token_window;
  logic token_match;
  logic [POSITION_W-1:0] token_bytes;
  logic [BIT_COUNT_W:0] token_bits;
  logic [8:0] token_distance;
  logic [POSITION_W-1:0] token_end;
  logic [BIT_COUNT_W:0] token_bit_end;
  logic [STREAM_W-1:0] stream_after;
  logic token_ok;
  logic tail_zero;

  logic decoder_start;
  logic word_valid;
  logic word_ready;
  logic [31:0] word_data;
  logic out_valid;
  logic [2:0] out_count;
  logic [31:0] out_data;
  logic decoder_busy;

  // Take the message and the stream in the reset cycle and hold them
  always_ff @(posedge clk) begin
    if (!started_q) begin
      message_q <= message;
      stream_q <= stream;
      parse_stream_q <= stream;
    end else if (!parse_done_q) begin
      parse_stream_q <= stream_after;
    end
  end

  // Read the next token of the stream, one a cycle, from a copy shifted by each token
  assign token_window = parse_stream_q[13:0];
  assign token_match = token_window[0];
  assign token_bytes = token_match ? POSITION_W'(token_window[5:1]) + POSITION_W'(3)
                                   : POSITION_W'(1);
  assign token_bits = token_match ? (BIT_COUNT_W + 1)'(LZ_MATCH_BITS)
                                  : (BIT_COUNT_W + 1)'(LZ_LITERAL_BITS);
  assign token_distance = 9'(token_window[13:6]) + 9'd1;
  assign token_end = parse_position_q + token_bytes;
  assign token_bit_end = (BIT_COUNT_W + 1)'(parse_bit_q) + token_bits;
  assign stream_after = token_match ? (parse_stream_q >> LZ_MATCH_BITS)
                                    : (parse_stream_q >> LZ_LITERAL_BITS);

  // A token gives the message bytes it covers, from the window behind it
  always_comb begin
    token_ok = (token_end <= POSITION_W'(BYTES)) &&
               (token_bit_end <= (BIT_COUNT_W + 1)'(STREAM_W));
    if (token_match) begin
      token_ok = token_ok && (token_distance <= 9'(parse_position_q)) &&
                 (token_distance <= 9'(WINDOW));
    end
    for (int index = 0; index < BYTES; index++) begin
      if (!token_match && (parse_position_q == POSITION_W'(index)) &&
          (token_window[8:1] != message_q[8*index+:8])) begin
        token_ok = 1'b0;
      end
      for (int back = 1; back <= WINDOW; back++) begin
        if (token_match && (token_distance == 9'(back)) && (index >= back) &&
            (POSITION_W'(index) >= parse_position_q) && (POSITION_W'(index) < token_end) &&
            (message_q[8*index+:8] != message_q[8*(index-back)+:8])) begin
          token_ok = 1'b0;
        end
      end
    end
  end

  // The bits past the last token are zero, as the packing leaves them
  assign tail_zero = (stream_after == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_bit_q <= '0;
      parse_position_q <= '0;
      parse_done_q <= 1'b0;
    end else if (!parse_done_q) begin
      parse_bit_q <= BIT_COUNT_W'(token_bit_end);
      parse_position_q <= token_end;
      parse_done_q <= (token_end == POSITION_W'(BYTES));
    end
  end

  // Decoder started in the first cycle after reset, fed the stream and zeros after it
  assign decoder_start = rst_n && started_q && !decoding_q;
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

    // Take only streams of tokens that an encoder may give for the message
    if (started_q && !parse_done_q) begin
      assume (token_ok);
      if (token_end == POSITION_W'(BYTES)) begin
        assume (tail_zero);
      end
    end
  end

  // The decoded bytes equal the message, and decoding ends within the bound. Every token
  // has been read by then, since the parse takes one a cycle.
  always @(posedge clk) begin
    if (started_q && rst_n && parse_done_q && done_q) begin
      assert (decoded_q == message_q);
    end
    if (started_q && rst_n && (cycle_q == CYCLE_W'(BOUND))) begin
      assert (parse_done_q && done_q);
    end
  end
`endif

endmodule
