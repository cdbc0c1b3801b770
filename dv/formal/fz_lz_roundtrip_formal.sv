// LZ round trip harness

module fz_lz_roundtrip_formal
  import fz_pkg::*;
#(
    parameter int unsigned WINDOW = 8,
    parameter int unsigned BYTES = 12,
    parameter int unsigned BOUND = 40,
    parameter int unsigned ENCODE_BOUND = 19,
    parameter int unsigned DECODE_BOUND = 18,
    parameter bit FREE_STREAM = 1'b0,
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

  // The decoder part counts to its own bound from the decoder's start
  localparam int unsigned CYCLE_LIMIT = FREE_STREAM ? DECODE_BOUND : BOUND;

  logic started_q = 1'b0;
  logic [MESSAGE_W-1:0] message_value;
  logic [STREAM_W-1:0] stream_q;
  logic encoded_q;
  logic stream_ready;
  logic stream_read;
  logic decoding_q;
  logic [BYTE_INDEX_W-1:0] word_index_q;
  logic [MESSAGE_W-1:0] decoded_q;
  logic [BYTE_INDEX_W-1:0] decoded_count_q;
  logic done_q;
  logic [CYCLE_W-1:0] cycle_q;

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

  if (!FREE_STREAM) begin : g_encode
    logic [BYTE_INDEX_W-1:0] fed_q;
    logic [BIT_COUNT_W-1:0] stream_bits_q;
    logic encoder_in_valid;
    logic encoder_in_ready;
    logic [7:0] in_byte;
    logic [13:0] token_value;
    logic [BIT_COUNT_W-1:0] token_bits;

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

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fed_q <= '0;
        stream_q <= '0;
        stream_bits_q <= '0;
        encoded_q <= 1'b0;
      end else begin
        if (encoder_in_valid && encoder_in_ready) begin
          fed_q <= fed_q + 1'b1;
        end
        if (token_valid && !encoded_q) begin
          stream_q <= stream_q | (STREAM_W'(token_value) << stream_bits_q);
          stream_bits_q <= stream_bits_q + token_bits;
          encoded_q <= token_last;
        end
      end
    end

    assign stream_ready = encoded_q;
    assign stream_read  = 1'b1;
  end else begin : g_parse
    logic [STREAM_W-1:0] parse_stream_q;
    logic [BIT_COUNT_W-1:0] parse_bit_q;
    logic [POSITION_W-1:0] parse_position_q;
    logic parse_done_q;

    logic [13:0] next_window;
    logic next_match;
    logic [POSITION_W-1:0] next_bytes;
    logic [BIT_COUNT_W:0] next_bits;
    logic [8:0] next_distance;
    logic [POSITION_W-1:0] token_end;
    logic [BIT_COUNT_W:0] token_bit_end;
    logic [STREAM_W-1:0] stream_after;
    logic token_ok;
    logic tail_zero;

    // Take the free stream in the reset cycle and hold it
    always_ff @(posedge clk) begin
      if (!started_q) begin
        stream_q <= stream;
        parse_stream_q <= stream;
      end else if (!parse_done_q) begin
        parse_stream_q <= stream_after;
      end
    end

    // Read the next token of the stream, one a cycle, from a copy shifted by each token
    assign next_window = parse_stream_q[13:0];
    assign next_match = next_window[0];
    assign next_bytes = next_match ? POSITION_W'(next_window[5:1]) + POSITION_W'(3)
                                   : POSITION_W'(1);
    assign next_bits = next_match ? (BIT_COUNT_W + 1)'(LZ_MATCH_BITS)
                                  : (BIT_COUNT_W + 1)'(LZ_LITERAL_BITS);
    assign next_distance = 9'(next_window[13:6]) + 9'd1;
    assign token_end = parse_position_q + next_bytes;
    assign token_bit_end = (BIT_COUNT_W + 1)'(parse_bit_q) + next_bits;
    assign stream_after = next_match ? (parse_stream_q >> LZ_MATCH_BITS)
                                     : (parse_stream_q >> LZ_LITERAL_BITS);

    // A token gives the message bytes it covers, from the window behind it
    always_comb begin
      token_ok = (token_end <= POSITION_W'(BYTES)) &&
                 (token_bit_end <= (BIT_COUNT_W + 1)'(STREAM_W));
      if (next_match) begin
        token_ok = token_ok && (next_distance <= 9'(parse_position_q)) &&
                   (next_distance <= 9'(WINDOW));
      end
      for (int index = 0; index < BYTES; index++) begin
        if (!next_match && (parse_position_q == POSITION_W'(index)) &&
            (next_window[8:1] != message_value[8*index+:8])) begin
          token_ok = 1'b0;
        end
        for (int back = 1; back <= WINDOW; back++) begin
          if (next_match && (next_distance == 9'(back)) && (index >= back) &&
              (POSITION_W'(index) >= parse_position_q) && (POSITION_W'(index) < token_end) &&
              (message_value[8*index+:8] != message_value[8*(index-back)+:8])) begin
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

`ifdef FORMAL
    // Take only streams of tokens that an encoder may give for the message
    always @* begin
      if (started_q && !parse_done_q) begin
        assume (token_ok);
        if (token_end == POSITION_W'(BYTES)) begin
          assume (tail_zero);
        end
      end
    end
`endif

    // Start the decoder in the first cycle after reset, and count the stream as read
    // once the parse, one token a cycle, has reached its end
    assign stream_ready = rst_n && started_q;
    assign stream_read  = parse_done_q;
  end

  // Decoder fed the stream words, zeros after them
  assign decoder_start = stream_ready && !decoding_q;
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
      if (cycle_q != CYCLE_W'(CYCLE_LIMIT)) begin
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
  end

  // The decoded bytes equal the message, and decoding ends within the bound
`ifndef FZ_LZ_ENCODE_ONLY
  always @(posedge clk) begin
    if (started_q && rst_n && stream_read && done_q) begin
      assert (decoded_q == message_value);
    end
    if (started_q && rst_n && (cycle_q == CYCLE_W'(CYCLE_LIMIT))) begin
      assert (stream_read && done_q);
    end
  end
`endif
`endif

endmodule
