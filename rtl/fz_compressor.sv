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
    output logic [         31:0] comp_prog_cycles,
    output logic                 comp_prog_timeout
);

  localparam int unsigned PACK_W = 48;
  localparam int unsigned FILL_W = 6;

  typedef enum logic [1:0] {
    COMP_IDLE  = 2'd0,
    COMP_RUN   = 2'd1,
    COMP_FLUSH = 2'd2,
    COMP_END   = 2'd3
  } comp_state_e;

  comp_state_e              state_q;
  logic                     fetch_done_q;
  logic                     tokens_done_q;
  logic                     encoding_q;
  logic        [PACK_W-1:0] pack_q;
  logic        [FILL_W-1:0] fill_q;
  logic        [      15:0] token_bits_q;
  logic        [      31:0] bytes_q;
  logic        [      31:0] cycles_q;

  logic                     fetch_comp_done;
  logic                     fetch_enc_valid;
  logic                     enc_fetch_ready;
  logic        [       7:0] fetch_enc_byte;
  logic                     fetch_enc_last;
  logic                     enc_pack_valid;
  logic                     pack_enc_ready;
  logic                     enc_pack_match;
  logic        [       7:0] enc_pack_literal;
  logic        [       4:0] enc_pack_length;
  logic        [       7:0] enc_pack_distance;
  logic                     enc_pack_last;
  logic                     token_take;
  logic        [      13:0] token_value;
  logic        [FILL_W-1:0] token_size;
  logic        [PACK_W-1:0] pack_merged;
  logic        [FILL_W-1:0] fill_merged;
  logic                     word_push;
  logic        [      31:0] word_data;
  logic                     word_ready;
  logic                     word_pending;
  logic                     flush_push;
  logic                     byte_take;
  logic                     start_q;
  logic                     fetch_timeout;

  // Clear the session's registers one cycle after the start, from a flop, because the start
  // comes late from the register file and clears many registers. The read timeout of the
  // last session is hidden in that cycle, as the fetch clears it only then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= prog_comp_start && (state_q == COMP_IDLE);
    end
  end

  assign comp_prog_timeout = fetch_timeout && !start_q;

  // Fetch the repair fields and hand out their bytes
  fz_comp_fetch u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .comp_fetch_start  (start_q),
      .fetch_comp_done   (fetch_comp_done),
      .fetch_comp_timeout(fetch_timeout),
      .fetch_inject_valid(comp_inject_valid),
      .inject_fetch_ready(inject_comp_ready),
      .fetch_inject_data (comp_inject_data),
      .sink_fetch_flit   (sink_comp_flit),
      .fetch_enc_valid   (fetch_enc_valid),
      .enc_fetch_ready   (enc_fetch_ready),
      .fetch_enc_byte    (fetch_enc_byte),
      .fetch_enc_last    (fetch_enc_last),
      .fetch_comp_mask   (comp_prog_mask)
  );

  assign comp_inject_head = 1'b1;
  assign comp_inject_tail = 1'b1;

  // Encode the bytes into tokens
  fz_lz_encoder #(
      .WINDOW(LZ_WINDOW)
  ) u_encoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (fetch_enc_valid),
      .in_ready      (enc_fetch_ready),
      .in_byte       (fetch_enc_byte),
      .in_last       (fetch_enc_last),
      .token_valid   (enc_pack_valid),
      .token_ready   (pack_enc_ready),
      .token_match   (enc_pack_match),
      .token_literal (enc_pack_literal),
      .token_length  (enc_pack_length),
      .token_distance(enc_pack_distance),
      .token_last    (enc_pack_last)
  );

  // Append each token to the bit stream, least significant bit first
  always_comb begin
    if (enc_pack_match) begin
      token_value = {enc_pack_distance, enc_pack_length, 1'b1};
      token_size  = FILL_W'(LZ_MATCH_BITS);
    end else begin
      token_value = {5'd0, enc_pack_literal, 1'b0};
      token_size  = FILL_W'(LZ_LITERAL_BITS);
    end
  end

  assign pack_enc_ready = word_ready && (state_q == COMP_RUN);
  assign token_take = enc_pack_valid && pack_enc_ready;
  assign pack_merged = pack_q | (PACK_W'(token_value) << fill_q);
  assign fill_merged = fill_q + token_size;
  assign word_pending = token_take && (fill_merged >= FILL_W'(32));
  assign flush_push = (state_q == COMP_FLUSH) && (fill_q != '0);
  assign word_push = word_pending || flush_push;
  assign word_data = flush_push ? pack_q[31:0] : pack_merged[31:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_q <= '0;
      fill_q <= '0;
    end else if (start_q) begin
      pack_q <= '0;
      fill_q <= '0;
    end else if (token_take) begin
      if (word_pending) begin
        pack_q <= pack_merged >> 32;
        fill_q <= fill_merged - FILL_W'(32);
      end else begin
        pack_q <= pack_merged;
        fill_q <= fill_merged;
      end
    end else if (flush_push && word_ready) begin
      pack_q <= '0;
      fill_q <= '0;
    end
  end

  fz_fifo #(
      .WIDTH(32),
      .DEPTH(4)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_push),
      .in_ready (word_ready),
      .in_data  (word_data),
      .out_valid(comp_prog_word_valid),
      .out_ready(prog_comp_word_ready),
      .out_data (comp_prog_word),
      .count    ()
  );

  // Session counters
  assign byte_take = fetch_enc_valid && enc_fetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_bits_q <= '0;
      bytes_q <= '0;
      cycles_q <= '0;
      encoding_q <= 1'b0;
    end else if (start_q) begin
      token_bits_q <= '0;
      bytes_q <= '0;
      cycles_q <= '0;
      encoding_q <= 1'b0;
    end else begin
      if (token_take && (token_bits_q <= 16'hffff - 16'(LZ_MATCH_BITS))) begin
        token_bits_q <= token_bits_q + 16'(token_size);
      end else if (token_take) begin
        token_bits_q <= 16'hffff;
      end
      if (byte_take) begin
        bytes_q <= bytes_q + 1'b1;
      end
      if (fetch_enc_valid || encoding_q) begin
        cycles_q <= cycles_q + 1'b1;
      end
      if (byte_take && fetch_enc_last) begin
        encoding_q <= 1'b1;
      end else if (token_take && enc_pack_last) begin
        encoding_q <= 1'b0;
      end
    end
  end

  // Session state: run until every tile is fetched and the last token is packed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COMP_IDLE;
      fetch_done_q <= 1'b0;
      tokens_done_q <= 1'b0;
    end else begin
      case (state_q)
        COMP_IDLE: begin
          if (prog_comp_start) begin
            state_q <= COMP_RUN;
            fetch_done_q <= 1'b0;
            tokens_done_q <= 1'b0;
          end
        end
        COMP_RUN: begin
          if (fetch_comp_done) begin
            fetch_done_q <= 1'b1;
          end
          if (token_take && enc_pack_last) begin
            tokens_done_q <= 1'b1;
          end
          if (fetch_done_q && ((bytes_q == '0) || tokens_done_q)) begin
            state_q <= COMP_FLUSH;
          end
        end
        COMP_FLUSH: begin
          if (!flush_push || word_ready) begin
            state_q <= COMP_END;
          end
        end
        default: begin
          if (comp_prog_end_valid && prog_comp_end_ready) begin
            state_q <= COMP_IDLE;
          end
        end
      endcase
    end
  end

  // The summary follows the last word
  assign comp_prog_end_valid = (state_q == COMP_END) && !comp_prog_word_valid;
  assign comp_prog_token_bits = token_bits_q;
  assign comp_prog_bytes = bytes_q;
  assign comp_prog_cycles = cycles_q;
  assign comp_prog_busy = (state_q != COMP_IDLE);

endmodule
