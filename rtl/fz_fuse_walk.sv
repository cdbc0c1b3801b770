// Fuse session walk and CRC check

module fz_fuse_walk
  import fz_pkg::*;
#(
    parameter int unsigned READ_LATENCY = FUSE_BOOT_READ_LATENCY,
    localparam int unsigned MASK_INDEX_W = (FUSE_MASK_WORDS > 1) ? $clog2(FUSE_MASK_WORDS) : 1,
    localparam int unsigned COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Fuse read port
    output logic                   walk_fuse_read_en,
    output logic [FUSE_ADDR_W-1:0] walk_fuse_read_addr,
    input  logic [           31:0] fuse_read_data,
    output logic                   walk_busy,

    // Tile mask and start of each session to decode
    output logic                    walk_merge_mask_valid,
    output logic [MASK_INDEX_W-1:0] walk_merge_mask_index,
    output logic [            31:0] walk_merge_mask_word,
    output logic                    walk_merge_start,
    output logic                    walk_merge_last,
    input  logic                    merge_walk_done,
    output logic                    walk_merge_finished,

    // Token words
    output logic        walk_decoder_word_valid,
    input  logic        decoder_walk_word_ready,
    output logic [31:0] walk_decoder_word_data,

    // Walk result
    output logic                 walk_checked,
    output logic [  COUNT_W-1:0] walk_committed,
    output logic [  COUNT_W-1:0] walk_good,
    output logic [  COUNT_W-1:0] walk_bad,
    output logic [  COUNT_W-1:0] walk_skipped,
    output logic                 walk_truncated,
    output logic [FUSE_ADDR_W:0] walk_next_free,
    output logic [         15:0] walk_crc_words,
    output logic [         15:0] walk_read_words
);

  localparam int unsigned ADDRESS_W = FUSE_ADDR_W + 1;
  localparam int unsigned SESSION_LIMIT = FUSE_WORDS / (FUSE_MASK_WORDS + 2);
  localparam int unsigned ORDINAL_W = $clog2(SESSION_LIMIT + 1);
  localparam int unsigned ORDINAL_SLOTS = 1 << ORDINAL_W;
  localparam int unsigned TOKEN_DEPTH = READ_LATENCY + 2;
  localparam int unsigned TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam int unsigned LATENCY_W = (READ_LATENCY > 1) ? READ_LATENCY : 1;
  localparam logic [FUSE_LENGTH_W-1:0] MASK_WORDS = FUSE_LENGTH_W'(FUSE_MASK_WORDS);
  localparam logic [FUSE_LENGTH_W-1:0] SHORTEST = FUSE_LENGTH_W'(FUSE_MASK_WORDS + 2);

  typedef enum logic [3:0] {
    CHECK_HEADER_READ = 4'd0,
    CHECK_HEADER_WAIT = 4'd1,
    CHECK_BODY        = 4'd2,
    LOAD_HEADER_READ  = 4'd3,
    LOAD_HEADER_WAIT  = 4'd4,
    LOAD_MASK         = 4'd5,
    LOAD_START        = 4'd6,
    LOAD_TOKENS       = 4'd7,
    LOAD_PAD          = 4'd8,
    LOAD_DRAIN        = 4'd9,
    WALK_DONE         = 4'd10
  } walk_state_e;

  walk_state_e state_q;
  logic [ADDRESS_W-1:0] address_q;
  logic [ADDRESS_W-1:0] end_address_q;
  logic [FUSE_LENGTH_W-1:0] length_q;
  logic [FUSE_LENGTH_W-1:0] issued_q;
  logic [FUSE_LENGTH_W-1:0] returned_q;
  logic [31:0] crc_q;
  logic [ORDINAL_W-1:0] ordinal_q;
  logic [ORDINAL_W-1:0] last_good_q;
  logic [ORDINAL_SLOTS-1:0] good_q;
  logic last_q;
  logic done_seen_q;
  logic busy_q;
  logic active_q;
  logic checked_q;
  logic truncated_q;
  logic [COUNT_W-1:0] committed_q;
  logic [COUNT_W-1:0] good_count_q;
  logic [COUNT_W-1:0] bad_q;
  logic [COUNT_W-1:0] skipped_q;
  logic [15:0] crc_words_q;
  logic [15:0] read_words_q;
  logic [LATENCY_W-1:0] pending_q;
  logic [TOKEN_COUNT_W-1:0] token_flight_q;

  fz_fuse_header_t header;
  logic header_blank;
  logic header_broken;
  logic [ADDRESS_W-1:0] header_end;
  logic [ADDRESS_W-1:0] next_address;
  logic read_back;
  logic issue;
  logic [ADDRESS_W-1:0] issue_offset;
  logic body_word_last;
  logic [31:0] crc_next;
  logic session_good;
  logic [FUSE_LENGTH_W-1:0] token_end;
  logic tokens_issued;
  logic token_issue;
  logic token_push;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [31:0] fifo_out_data;
  logic [TOKEN_COUNT_W-1:0] fifo_count;

  // Header fields. The reserved bit is not checked, and the token FIFO always has room
  // because reads are issued against its free entries.
  logic unused_walk;
  assign unused_walk = ^{header.reserved, fifo_in_ready};

  assign header = fz_fuse_header_t'(fuse_read_data);
  assign header_blank = (fuse_read_data == '0);
  assign header_end = address_q + ADDRESS_W'(header.length);
  assign header_broken = (header.marker != FUSE_MARKER) || (header.length != header.length_copy)
                       || (header.length < SHORTEST) || (header_end > ADDRESS_W'(FUSE_WORDS));
  assign next_address = address_q + ADDRESS_W'(length_q);
  assign token_end = length_q - FUSE_LENGTH_W'(2);

  // The first read waits for the first edge after reset, so the port is quiet in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Reads in flight, one bit per cycle of latency
  assign read_back = pending_q[LATENCY_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (LATENCY_W > 1) begin
      pending_q <= {pending_q[LATENCY_W-2:0], issue};
    end else begin
      pending_q <= LATENCY_W'(issue);
    end
  end

  // Read issue
  assign tokens_issued = (issued_q > token_end);
  assign token_issue = (state_q == LOAD_TOKENS) && !tokens_issued && !done_seen_q
                     && (TOKEN_COUNT_W'(fifo_count + token_flight_q) < TOKEN_COUNT_W'(TOKEN_DEPTH));

  always_comb begin
    issue = 1'b0;
    issue_offset = '0;
    case (state_q)
      CHECK_HEADER_READ: begin
        issue = active_q && (address_q < ADDRESS_W'(FUSE_WORDS));
      end
      LOAD_HEADER_READ: begin
        issue = (address_q < ADDRESS_W'(FUSE_WORDS));
      end
      CHECK_BODY: begin
        issue = (issued_q < length_q);
        issue_offset = ADDRESS_W'(issued_q);
      end
      LOAD_MASK: begin
        issue = (issued_q <= MASK_WORDS);
        issue_offset = ADDRESS_W'(issued_q);
      end
      LOAD_TOKENS: begin
        issue = token_issue;
        issue_offset = ADDRESS_W'(issued_q);
      end
      default: issue = 1'b0;
    endcase
  end

  assign walk_fuse_read_en   = issue;
  assign walk_fuse_read_addr = FUSE_ADDR_W'(address_q + issue_offset);

  assign crc_next = fuse_crc_word(crc_q, fuse_read_data);
  assign body_word_last = (returned_q == length_q - FUSE_LENGTH_W'(1));
  assign session_good = (fuse_read_data == ~crc_q);

  // Walk states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CHECK_HEADER_READ;
      address_q <= '0;
      end_address_q <= '0;
      length_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      crc_q <= '0;
      ordinal_q <= '0;
      last_good_q <= '0;
      good_q <= '0;
      last_q <= 1'b0;
      checked_q <= 1'b0;
      truncated_q <= 1'b0;
      committed_q <= '0;
      good_count_q <= '0;
      bad_q <= '0;
      skipped_q <= '0;
      crc_words_q <= '0;
    end else begin
      if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
      case (state_q)
        CHECK_HEADER_READ: begin
          if (!active_q) begin
            state_q <= CHECK_HEADER_READ;
          end else if (address_q >= ADDRESS_W'(FUSE_WORDS)) begin
            end_address_q <= address_q;
            checked_q <= 1'b1;
            address_q <= '0;
            ordinal_q <= '0;
            state_q <= (good_count_q != '0) ? LOAD_HEADER_READ : WALK_DONE;
          end else begin
            state_q <= CHECK_HEADER_WAIT;
          end
        end
        CHECK_HEADER_WAIT: begin
          if (read_back) begin
            length_q <= header.length;
            issued_q <= FUSE_LENGTH_W'(1);
            returned_q <= FUSE_LENGTH_W'(1);
            crc_q <= '1;
            if (header_blank || header_broken) begin
              truncated_q <= !header_blank;
              end_address_q <= address_q;
              checked_q <= 1'b1;
              address_q <= '0;
              ordinal_q <= '0;
              state_q <= (good_count_q != '0) ? LOAD_HEADER_READ : WALK_DONE;
            end else if (!header.commit) begin
              skipped_q <= skipped_q + 1'b1;
              address_q <= header_end;
              state_q   <= CHECK_HEADER_READ;
            end else begin
              crc_words_q <= crc_words_q + 16'(header.length);
              state_q <= CHECK_BODY;
            end
          end
        end
        CHECK_BODY: begin
          if (read_back) begin
            returned_q <= returned_q + 1'b1;
            crc_q <= crc_next;
            if (body_word_last) begin
              good_q[ordinal_q] <= session_good;
              if (session_good) begin
                last_good_q  <= ordinal_q;
                good_count_q <= good_count_q + 1'b1;
              end else begin
                bad_q <= bad_q + 1'b1;
              end
              committed_q <= committed_q + 1'b1;
              ordinal_q <= ordinal_q + 1'b1;
              address_q <= next_address;
              state_q <= CHECK_HEADER_READ;
            end
          end
        end
        LOAD_HEADER_READ: begin
          state_q <= LOAD_HEADER_WAIT;
        end
        LOAD_HEADER_WAIT: begin
          if (read_back) begin
            length_q   <= header.length;
            issued_q   <= FUSE_LENGTH_W'(1);
            returned_q <= FUSE_LENGTH_W'(1);
            if (!header.commit) begin
              address_q <= header_end;
              state_q   <= LOAD_HEADER_READ;
            end else begin
              ordinal_q <= ordinal_q + 1'b1;
              last_q <= (ordinal_q == last_good_q);
              if (good_q[ordinal_q]) begin
                state_q <= LOAD_MASK;
              end else begin
                address_q <= header_end;
                state_q   <= LOAD_HEADER_READ;
              end
            end
          end
        end
        LOAD_MASK: begin
          if (read_back) begin
            returned_q <= returned_q + 1'b1;
            if (returned_q == MASK_WORDS) begin
              state_q <= LOAD_START;
            end
          end
        end
        LOAD_START: begin
          state_q <= LOAD_TOKENS;
        end
        LOAD_TOKENS: begin
          if ((tokens_issued || done_seen_q) && (token_flight_q == '0) && !read_back) begin
            state_q <= done_seen_q ? LOAD_DRAIN : LOAD_PAD;
          end
        end
        LOAD_PAD: begin
          if (done_seen_q) begin
            state_q <= LOAD_DRAIN;
          end
        end
        LOAD_DRAIN: begin
          if (!fifo_out_valid) begin
            address_q <= next_address;
            state_q   <= last_q ? WALK_DONE : LOAD_HEADER_READ;
          end
        end
        default: begin
          state_q <= WALK_DONE;
        end
      endcase
    end
  end

  // Session merged; the word supply stops after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
    end else if (state_q == LOAD_HEADER_READ || state_q == LOAD_START) begin
      done_seen_q <= 1'b0;
    end else if (merge_walk_done) begin
      done_seen_q <= 1'b1;
    end
  end

  // Read count and fuse port ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_words_q <= '0;
      busy_q <= 1'b1;
    end else begin
      if (issue) begin
        read_words_q <= read_words_q + 1'b1;
      end
      if ((state_q == WALK_DONE) || ((state_q == LOAD_PAD || state_q == LOAD_DRAIN) && last_q)) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Token words wait here for the decoder
  assign token_push = read_back && (state_q == LOAD_TOKENS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_flight_q <= '0;
    end else if (token_issue != token_push) begin
      token_flight_q <= token_issue ? token_flight_q + 1'b1 : token_flight_q - 1'b1;
    end
  end

  fz_fifo #(
      .WIDTH(32),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (token_push),
      .in_ready (fifo_in_ready),
      .in_data  (fuse_read_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // Words to the decoder, zeros once the session's words are used up
  always_comb begin
    walk_decoder_word_valid = 1'b0;
    walk_decoder_word_data = fifo_out_data;
    fifo_out_ready = 1'b0;
    case (state_q)
      LOAD_TOKENS: begin
        walk_decoder_word_valid = fifo_out_valid;
        fifo_out_ready = decoder_walk_word_ready;
      end
      LOAD_PAD: begin
        walk_decoder_word_valid = 1'b1;
        walk_decoder_word_data = fifo_out_valid ? fifo_out_data : '0;
        fifo_out_ready = decoder_walk_word_ready;
      end
      LOAD_DRAIN: begin
        fifo_out_ready = 1'b1;
      end
      default: begin
        walk_decoder_word_valid = 1'b0;
      end
    endcase
  end

  // Session to the merge
  assign walk_merge_mask_valid = read_back && (state_q == LOAD_MASK);
  assign walk_merge_mask_index = MASK_INDEX_W'(returned_q - FUSE_LENGTH_W'(1));
  assign walk_merge_mask_word = fuse_read_data;
  assign walk_merge_start = (state_q == LOAD_START);
  assign walk_merge_last = last_q;
  assign walk_merge_finished = (state_q == WALK_DONE);

  // Results
  assign walk_busy = busy_q;
  assign walk_checked = checked_q;
  assign walk_committed = committed_q;
  assign walk_good = good_count_q;
  assign walk_bad = bad_q;
  assign walk_skipped = skipped_q;
  assign walk_truncated = truncated_q;
  assign walk_next_free = end_address_q;
  assign walk_crc_words = crc_words_q;
  assign walk_read_words = read_words_q;

endmodule
