// Fuse programmer

module fz_fuse_prog
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input fz_ctrl_cfg_t regs_ctrl_cfg,

    // Register window 0x0400 to 0x04ff
    input  fz_reg_req_t regs_prog_req,
    output fz_reg_rsp_t prog_regs_rsp,

    // Boot walk result: first free word, and a cut-off session that blocks appends
    input logic                 reader_prog_valid,
    input logic [FUSE_ADDR_W:0] reader_prog_next_free,
    input logic                 reader_prog_blocked,

    // Compressor
    output logic                 prog_comp_start,
    input  logic                 comp_prog_busy,
    input  logic                 comp_prog_word_valid,
    output logic                 prog_comp_word_ready,
    input  logic [         31:0] comp_prog_word,
    input  logic                 comp_prog_end_valid,
    output logic                 prog_comp_end_ready,
    input  logic [NUM_TILES-1:0] comp_prog_mask,
    input  logic [         15:0] comp_prog_token_bits,
    input  logic [         31:0] comp_prog_bytes,
    input  logic [         31:0] comp_prog_cycles,
    input  logic                 comp_prog_timeout,

    // One pulse for each signature read timeout
    output logic prog_regs_timeout,

    // Fuse macro
    output logic                       prog_fuse_read_en,
    output logic [    FUSE_ADDR_W-1:0] prog_fuse_read_addr,
    input  logic [               31:0] fuse_read_data,
    output logic                       fuse_prog_pulse,
    output logic [FUSE_BIT_ADDR_W-1:0] fuse_prog_addr,

    output logic prog_busy
);

  localparam int unsigned WORD_ADDR_W = FUSE_ADDR_W + 1;
  localparam int unsigned MASK_INDEX_W = (FUSE_MASK_WORDS > 1) ? $clog2(FUSE_MASK_WORDS) : 1;
  localparam int unsigned LATENCY_MAX = 16;
  localparam logic [WORD_ADDR_W-1:0] ARRAY_END = WORD_ADDR_W'(FUSE_WORDS);
  localparam logic [WORD_ADDR_W-1:0] MASK_WORDS = WORD_ADDR_W'(FUSE_MASK_WORDS);
  localparam logic [WORD_ADDR_W-1:0] MIN_LENGTH = WORD_ADDR_W'(FUSE_MASK_WORDS + 2);
  localparam logic [31:0] MARKER_WORD = {FUSE_MARKER, 24'd0};

  // Register fields
  localparam int unsigned PROG_CONTROL_START_BIT = 0;
  localparam int unsigned PROG_CONTROL_DRY_RUN_BIT = 1;
  localparam int unsigned PROG_STATUS_BUSY_BIT = 0;
  localparam int unsigned PROG_STATUS_DONE_BIT = 1;
  localparam int unsigned PROG_STATUS_COMMITTED_BIT = 2;
  localparam int unsigned PROG_STATUS_ABORTED_BIT = 3;
  localparam int unsigned PROG_STATUS_REFUSED_BIT = 4;
  localparam int unsigned PROG_STATUS_EMPTY_BIT = 5;
  localparam int unsigned PROG_STATUS_DRY_RUN_BIT = 6;
  localparam int unsigned PROG_STATUS_BLOCKED_BIT = 7;
  localparam int unsigned PROG_STATUS_CAUSE_SHIFT = 8;
  localparam int unsigned PROG_STATUS_LENGTH_LOST_BIT = 12;

  typedef enum logic [3:0] {
    CAUSE_NONE     = 4'd0,
    CAUSE_HIGH_BIT = 4'd1,
    CAUSE_RETRIES  = 4'd2,
    CAUSE_FULL     = 4'd3,
    CAUSE_BLOCKED  = 4'd4,
    CAUSE_NO_WALK  = 4'd5,
    CAUSE_TIMEOUT  = 4'd6
  } prog_cause_e;

  typedef enum logic [3:0] {
    PROG_IDLE         = 4'd0,
    PROG_WAIT_FIRST   = 4'd1,
    PROG_MARKER       = 4'd2,
    PROG_TOKENS       = 4'd3,
    PROG_MASK         = 4'd4,
    PROG_CRC_MASK     = 4'd5,
    PROG_CRC_READ     = 4'd6,
    PROG_CRC          = 4'd7,
    PROG_LENGTH       = 4'd8,
    PROG_COMMIT       = 4'd9,
    PROG_DRAIN        = 4'd10,
    PROG_ABORT_LENGTH = 4'd11,
    PROG_FINISH       = 4'd12,
    PROG_DISCARD      = 4'd13
  } prog_state_e;

  prog_state_e                          state_q;
  logic                                 writing_q;
  logic                                 dry_run_q;
  logic                                 check_q;
  logic                                 own_free_q;
  logic        [       WORD_ADDR_W-1:0] next_free_q;
  logic                                 blocked_q;
  logic        [       WORD_ADDR_W-1:0] start_q;
  logic        [       WORD_ADDR_W-1:0] token_addr_q;
  logic        [       WORD_ADDR_W-1:0] length_q;
  logic        [       WORD_ADDR_W-1:0] abort_length_q;
  logic        [      MASK_INDEX_W-1:0] mask_index_q;
  logic        [       FUSE_ADDR_W-1:0] read_addr_q;
  logic        [       WORD_ADDR_W-1:0] read_left_q;
  logic        [       WORD_ADDR_W-1:0] arrive_left_q;
  logic        [       LATENCY_MAX-1:0] read_pipe_q;
  logic        [                  31:0] crc_q;
  logic                                 crc_arrive_q;
  logic        [                  31:0] crc_data_q;
  logic                                 ended_q;
  logic                                 timeout_seen_q;

  logic                                 status_done_q;
  logic                                 status_committed_q;
  logic                                 status_aborted_q;
  logic                                 status_refused_q;
  logic                                 status_empty_q;
  logic                                 status_length_lost_q;
  prog_cause_e                          cause_q;
  logic        [       WORD_ADDR_W-1:0] session_words_q;
  logic        [                  15:0] token_bits_q;
  logic        [                  31:0] retries_q;
  logic        [                  31:0] encode_bytes_q;
  logic        [                  31:0] encode_cycles_q;
  logic        [        TILE_INDEX_W:0] session_tiles_q;

  logic                                 answered_q;
  logic                                 answer_error_q;
  logic        [                  31:0] answer_data_q;

  logic        [       WORD_ADDR_W-1:0] free_word;
  logic                                 free_blocked;
  logic                                 control_write;
  logic                                 start_request;
  logic                                 start_dry;
  logic                                 start_allowed;
  logic                                 word_start;
  logic        [       FUSE_ADDR_W-1:0] word_addr;
  logic        [                  31:0] word_bits;
  logic        [                  31:0] word_expected;
  logic                                 word_done;
  logic                                 word_high_bit;
  logic                                 word_exhausted;
  logic                                 word_repulse;
  logic                                 word_read_en;
  logic        [       FUSE_ADDR_W-1:0] word_read_addr;
  logic                                 word_failed;
  logic        [                  31:0] mask_word;
  logic        [32*FUSE_MASK_WORDS-1:0] mask_padded;
  logic        [                  31:0] length_bits;
  logic        [                  31:0] abort_length_bits;
  logic        [                  31:0] header_word;
  logic                                 crc_read;
  logic                                 crc_arrive;
  logic        [                  31:0] read_data;
  logic                                 read_error;
  logic        [       WORD_ADDR_W-1:0] timeout_length;
  logic                                 dry_pass;
  logic                                 check_done;

  // Where the next session goes
  assign free_word = own_free_q ? next_free_q : reader_prog_next_free;
  assign free_blocked = own_free_q ? blocked_q : reader_prog_blocked;

  // Passes that program nothing: a dry run, and the check pass of a session
  assign dry_pass = dry_run_q || check_q;
  assign check_done = check_q && (state_q == PROG_CRC_MASK) &&
                      (mask_index_q == MASK_INDEX_W'(FUSE_MASK_WORDS - 1));

  // Register requests
  assign control_write = regs_prog_req.valid && !answered_q && regs_prog_req.write &&
                         (regs_prog_req.addr == REG_PROG_CONTROL);
  assign start_request = control_write && regs_prog_req.wdata[PROG_CONTROL_START_BIT] &&
                         (state_q == PROG_IDLE) && !comp_prog_busy;
  assign start_dry = regs_prog_req.wdata[PROG_CONTROL_DRY_RUN_BIT];
  assign start_allowed = start_dry || (reader_prog_valid && !free_blocked &&
                                       (free_word + MIN_LENGTH <= ARRAY_END));

  always_comb begin
    read_error = 1'b0;
    read_data  = '0;
    case (regs_prog_req.addr)
      REG_PROG_CONTROL: begin
        read_data[PROG_CONTROL_START_BIT]   = prog_busy;
        read_data[PROG_CONTROL_DRY_RUN_BIT] = dry_run_q;
      end
      REG_PROG_STATUS: begin
        read_data[PROG_STATUS_BUSY_BIT] = prog_busy;
        read_data[PROG_STATUS_DONE_BIT] = status_done_q;
        read_data[PROG_STATUS_COMMITTED_BIT] = status_committed_q;
        read_data[PROG_STATUS_ABORTED_BIT] = status_aborted_q;
        read_data[PROG_STATUS_REFUSED_BIT] = status_refused_q;
        read_data[PROG_STATUS_EMPTY_BIT] = status_empty_q;
        read_data[PROG_STATUS_DRY_RUN_BIT] = dry_run_q;
        read_data[PROG_STATUS_BLOCKED_BIT] = reader_prog_valid && free_blocked;
        read_data[PROG_STATUS_CAUSE_SHIFT+:4] = cause_q;
        read_data[PROG_STATUS_LENGTH_LOST_BIT] = status_length_lost_q;
      end
      REG_PROG_SESSION_WORDS: read_data = 32'(session_words_q);
      REG_PROG_TOKEN_BITS: read_data = 32'(token_bits_q);
      REG_PROG_RETRIES: read_data = retries_q;
      REG_PROG_NEXT_FREE: read_data = reader_prog_valid ? 32'(free_word) : '0;
      REG_PROG_ENCODE_BYTES: read_data = encode_bytes_q;
      REG_PROG_ENCODE_CYCLES: read_data = encode_cycles_q;
      REG_PROG_SESSION_TILES: read_data = 32'(session_tiles_q);
      default: read_error = 1'b1;
    endcase
    if (regs_prog_req.write && (regs_prog_req.addr != REG_PROG_CONTROL)) begin
      read_error = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= 1'b0;
      answer_error_q <= 1'b0;
      answer_data_q <= '0;
    end else begin
      answered_q <= regs_prog_req.valid && !answered_q;
      if (regs_prog_req.valid && !answered_q) begin
        answer_error_q <= read_error;
        answer_data_q  <= regs_prog_req.write ? '0 : read_data;
      end
    end
  end

  assign prog_regs_rsp.ready = answered_q;
  assign prog_regs_rsp.error = answered_q && answer_error_q;
  assign prog_regs_rsp.rdata = answer_data_q;

  // Place a length in both header fields
  function automatic logic [31:0] length_field(input logic [WORD_ADDR_W-1:0] words);
    fz_fuse_header_t field;
    field = '0;
    field.length = FUSE_LENGTH_W'(words);
    field.length_copy = FUSE_LENGTH_W'(words);
    return field;
  endfunction

  assign length_bits = length_field(length_q);
  assign abort_length_bits = length_field(abort_length_q);

  // Word to program in each state
  assign header_word = MARKER_WORD | length_bits;
  // Copy the tile mask into flops here, so each mask bit of the compressor drives one load.
  // The mask is complete some cycles before the compressor ends, and it is read only after.
  logic [NUM_TILES-1:0] mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else begin
      mask_q <= comp_prog_mask;
    end
  end

  assign mask_padded = (32 * FUSE_MASK_WORDS)'(mask_q);
  assign mask_word = mask_padded[32*mask_index_q+:32];

  always_comb begin
    word_addr = FUSE_ADDR_W'(start_q);
    word_bits = '0;
    word_expected = '0;
    case (state_q)
      PROG_MARKER: begin
        word_bits = MARKER_WORD;
        word_expected = MARKER_WORD;
      end
      PROG_TOKENS: begin
        word_addr = FUSE_ADDR_W'(token_addr_q);
        word_bits = comp_prog_word;
        word_expected = comp_prog_word;
      end
      PROG_MASK: begin
        word_addr = FUSE_ADDR_W'(start_q + WORD_ADDR_W'(1) + WORD_ADDR_W'(mask_index_q));
        word_bits = mask_word;
        word_expected = mask_word;
      end
      PROG_CRC: begin
        word_addr = FUSE_ADDR_W'(token_addr_q);
        word_bits = ~crc_q;
        word_expected = ~crc_q;
      end
      PROG_LENGTH: begin
        word_bits = length_bits;
        word_expected = header_word;
      end
      PROG_COMMIT: begin
        word_bits = 32'd1;
        word_expected = header_word | 32'd1;
      end
      PROG_ABORT_LENGTH: begin
        word_bits = abort_length_bits;
        word_expected = MARKER_WORD | abort_length_bits;
      end
      default: begin
      end
    endcase
  end

  assign word_failed = word_done && (word_high_bit || word_exhausted);

  // Start each word, a token word as it is taken
  always_comb begin
    case (state_q)
      PROG_TOKENS:
      prog_comp_word_ready = !comp_prog_timeout &&
          (dry_pass || (!writing_q && (token_addr_q < ARRAY_END - WORD_ADDR_W'(1))));
      PROG_DRAIN, PROG_DISCARD: prog_comp_word_ready = 1'b1;
      default: prog_comp_word_ready = 1'b0;
    endcase
  end
  assign prog_comp_end_ready = ((state_q == PROG_TOKENS) || (state_q == PROG_WAIT_FIRST) ||
                                (state_q == PROG_DRAIN) || (state_q == PROG_DISCARD)) &&
                               !writing_q && !comp_prog_word_valid;
  always_comb begin
    case (state_q)
      PROG_MARKER, PROG_MASK, PROG_CRC, PROG_LENGTH, PROG_COMMIT, PROG_ABORT_LENGTH:
      word_start = !writing_q;
      PROG_TOKENS: word_start = !dry_pass && comp_prog_word_valid && prog_comp_word_ready;
      default: word_start = 1'b0;
    endcase
  end

  // Copy the fuse settings into flops here, so each setting bit of the register file
  // drives one load. A setting written by a register access is used a cycle later.
  logic [15:0] pulse_width_q;
  logic [3:0] read_latency_q;
  logic [3:0] retry_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_width_q <= '0;
      read_latency_q <= '0;
      retry_limit_q <= '0;
    end else begin
      pulse_width_q <= regs_ctrl_cfg.fuse_pulse_width;
      read_latency_q <= regs_ctrl_cfg.fuse_read_latency;
      retry_limit_q <= regs_ctrl_cfg.fuse_retry_limit;
    end
  end

  // Count a repeated pulse a cycle after its word asks for it, to keep the word's
  // bit scan out of the counter's carry
  logic repulse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repulse_q <= 1'b0;
    end else begin
      repulse_q <= word_repulse;
    end
  end

  fz_fuse_word u_word (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_pulse_width    (pulse_width_q),
      .cfg_read_latency   (read_latency_q),
      .cfg_retry_limit    (retry_limit_q),
      .prog_word_start    (word_start),
      .prog_word_addr     (word_addr),
      .prog_word_bits     (word_bits),
      .prog_word_expected (word_expected),
      .word_prog_done     (word_done),
      .word_prog_high_bit (word_high_bit),
      .word_prog_exhausted(word_exhausted),
      .word_prog_repulse  (word_repulse),
      .word_fuse_read_en  (word_read_en),
      .word_fuse_read_addr(word_read_addr),
      .fuse_read_data     (fuse_read_data),
      .fuse_prog_pulse    (fuse_prog_pulse),
      .fuse_prog_addr     (fuse_prog_addr)
  );

  // Read the token words back for the CRC, one per cycle
  assign crc_read = (state_q == PROG_CRC_READ) && (read_left_q != '0);
  assign crc_arrive = read_pipe_q[(read_latency_q == '0) ? 4'd0 : read_latency_q - 4'd1];
  assign prog_fuse_read_en = word_read_en || crc_read;
  assign prog_fuse_read_addr = crc_read ? read_addr_q : word_read_addr;

  // Register the read data before the CRC, which starts at a macro output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q  <= '0;
      crc_arrive_q <= 1'b0;
      crc_data_q   <= '0;
    end else begin
      read_pipe_q  <= {read_pipe_q[LATENCY_MAX-2:0], crc_read};
      crc_arrive_q <= crc_arrive;
      if (crc_arrive) begin
        crc_data_q <= fuse_read_data;
      end
    end
  end

  // Session sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PROG_IDLE;
      writing_q <= 1'b0;
      dry_run_q <= 1'b0;
      check_q <= 1'b0;
      own_free_q <= 1'b0;
      next_free_q <= '0;
      blocked_q <= 1'b0;
      start_q <= '0;
      token_addr_q <= '0;
      length_q <= '0;
      abort_length_q <= '0;
      mask_index_q <= '0;
      read_addr_q <= '0;
      read_left_q <= '0;
      arrive_left_q <= '0;
      crc_q <= '0;
      ended_q <= 1'b0;
      status_done_q <= 1'b0;
      status_committed_q <= 1'b0;
      status_aborted_q <= 1'b0;
      status_refused_q <= 1'b0;
      status_empty_q <= 1'b0;
      status_length_lost_q <= 1'b0;
      cause_q <= CAUSE_NONE;
      session_words_q <= '0;
      token_bits_q <= '0;
      retries_q <= '0;
      encode_bytes_q <= '0;
      encode_cycles_q <= '0;
      session_tiles_q <= '0;
    end else begin
      if (word_start) begin
        writing_q <= 1'b1;
      end else if (word_done) begin
        writing_q <= 1'b0;
      end
      if (repulse_q) begin
        retries_q <= retries_q + 1'b1;
      end
      if (comp_prog_end_valid && prog_comp_end_ready) begin
        ended_q <= 1'b1;
        token_bits_q <= comp_prog_token_bits;
        encode_bytes_q <= comp_prog_bytes;
        encode_cycles_q <= comp_prog_cycles;
      end

      case (state_q)
        PROG_IDLE: begin
          if (start_request) begin
            status_done_q <= 1'b0;
            status_committed_q <= 1'b0;
            status_aborted_q <= 1'b0;
            status_refused_q <= 1'b0;
            status_empty_q <= 1'b0;
            status_length_lost_q <= 1'b0;
            cause_q <= CAUSE_NONE;
            dry_run_q <= start_dry;
            check_q <= !start_dry;
            retries_q <= '0;
            session_tiles_q <= '0;
            ended_q <= 1'b0;
            start_q <= free_word;
            token_addr_q <= free_word + MASK_WORDS + WORD_ADDR_W'(1);
            if (!start_dry && !reader_prog_valid) begin
              status_refused_q <= 1'b1;
              status_done_q <= 1'b1;
              cause_q <= CAUSE_NO_WALK;
            end else if (!start_dry && free_blocked) begin
              status_refused_q <= 1'b1;
              status_done_q <= 1'b1;
              cause_q <= CAUSE_BLOCKED;
            end else if (!start_dry && (free_word + MIN_LENGTH > ARRAY_END)) begin
              status_refused_q <= 1'b1;
              status_done_q <= 1'b1;
              cause_q <= CAUSE_FULL;
            end else begin
              state_q <= PROG_WAIT_FIRST;
              if (!own_free_q && reader_prog_valid) begin
                own_free_q  <= 1'b1;
                next_free_q <= reader_prog_next_free;
                blocked_q   <= reader_prog_blocked;
              end
            end
          end
        end

        PROG_WAIT_FIRST: begin
          if (comp_prog_timeout) begin
            cause_q <= CAUSE_TIMEOUT;
            state_q <= PROG_DISCARD;
          end else if (comp_prog_word_valid) begin
            state_q <= dry_pass ? PROG_TOKENS : PROG_MARKER;
          end else if (comp_prog_end_valid && prog_comp_end_ready) begin
            status_empty_q <= 1'b1;
            status_done_q <= 1'b1;
            session_words_q <= '0;
            state_q <= PROG_IDLE;
          end
        end

        PROG_MARKER: begin
          if (word_failed) begin
            cause_q <= word_high_bit ? CAUSE_HIGH_BIT : CAUSE_RETRIES;
            abort_length_q <= MIN_LENGTH;
            state_q <= PROG_DRAIN;
          end else if (word_done) begin
            state_q <= PROG_TOKENS;
          end
        end

        PROG_TOKENS: begin
          if (comp_prog_timeout && !writing_q) begin
            cause_q <= CAUSE_TIMEOUT;
            abort_length_q <= timeout_length;
            state_q <= dry_pass ? PROG_DISCARD : PROG_DRAIN;
          end else if (!writing_q && !dry_pass && comp_prog_word_valid &&
              (token_addr_q >= ARRAY_END - WORD_ADDR_W'(1))) begin
            cause_q <= CAUSE_FULL;
            abort_length_q <= ARRAY_END - start_q;
            state_q <= PROG_DRAIN;
          end else if (dry_pass && comp_prog_word_valid) begin
            token_addr_q <= token_addr_q + 1'b1;
          end else if (word_failed) begin
            cause_q <= word_high_bit ? CAUSE_HIGH_BIT : CAUSE_RETRIES;
            abort_length_q <= token_addr_q + WORD_ADDR_W'(1) - start_q;
            state_q <= PROG_DRAIN;
          end else if (word_done) begin
            token_addr_q <= token_addr_q + 1'b1;
          end else if (comp_prog_end_valid && prog_comp_end_ready) begin
            length_q <= token_addr_q + WORD_ADDR_W'(1) - start_q;
            mask_index_q <= '0;
            crc_q <= '1;
            state_q <= dry_pass ? PROG_CRC_MASK : PROG_MASK;
          end
        end

        PROG_MASK: begin
          if (word_failed) begin
            cause_q <= word_high_bit ? CAUSE_HIGH_BIT : CAUSE_RETRIES;
            abort_length_q <= length_q;
            state_q <= PROG_ABORT_LENGTH;
          end else if (word_done) begin
            if (mask_index_q == MASK_INDEX_W'(FUSE_MASK_WORDS - 1)) begin
              mask_index_q <= '0;
              state_q <= PROG_CRC_MASK;
            end else begin
              mask_index_q <= mask_index_q + 1'b1;
            end
          end
        end

        PROG_CRC_MASK: begin
          crc_q <= fuse_crc_word(crc_q, mask_word);
          session_tiles_q <= session_tiles_q + (TILE_INDEX_W + 1)'($countones(mask_word));
          if (mask_index_q == MASK_INDEX_W'(FUSE_MASK_WORDS - 1)) begin
            read_addr_q   <= FUSE_ADDR_W'(start_q + MASK_WORDS + WORD_ADDR_W'(1));
            read_left_q   <= token_addr_q - start_q - MASK_WORDS - WORD_ADDR_W'(1);
            arrive_left_q <= token_addr_q - start_q - MASK_WORDS - WORD_ADDR_W'(1);
            if (check_q) begin
              check_q <= 1'b0;
              session_tiles_q <= '0;
              token_addr_q <= start_q + MASK_WORDS + WORD_ADDR_W'(1);
              ended_q <= 1'b0;
              state_q <= PROG_WAIT_FIRST;
            end else if (dry_run_q) begin
              session_words_q <= length_q;
              status_done_q <= 1'b1;
              state_q <= PROG_IDLE;
            end else begin
              state_q <= PROG_CRC_READ;
            end
          end else begin
            mask_index_q <= mask_index_q + 1'b1;
          end
        end

        PROG_CRC_READ: begin
          if (crc_read) begin
            read_addr_q <= read_addr_q + 1'b1;
            read_left_q <= read_left_q - 1'b1;
          end
          if (crc_arrive_q) begin
            crc_q <= fuse_crc_word(crc_q, crc_data_q);
            arrive_left_q <= arrive_left_q - 1'b1;
          end
          if (arrive_left_q == '0) begin
            state_q <= PROG_CRC;
          end
        end

        PROG_CRC: begin
          if (word_failed) begin
            cause_q <= word_high_bit ? CAUSE_HIGH_BIT : CAUSE_RETRIES;
            abort_length_q <= length_q;
            state_q <= PROG_ABORT_LENGTH;
          end else if (word_done) begin
            state_q <= PROG_LENGTH;
          end
        end

        PROG_LENGTH: begin
          if (word_failed) begin
            cause_q <= word_high_bit ? CAUSE_HIGH_BIT : CAUSE_RETRIES;
            status_length_lost_q <= 1'b1;
            blocked_q <= 1'b1;
            status_aborted_q <= 1'b1;
            next_free_q <= start_q + length_q;
            session_words_q <= length_q;
            state_q <= PROG_FINISH;
          end else if (word_done) begin
            state_q <= PROG_COMMIT;
          end
        end

        PROG_COMMIT: begin
          if (word_done) begin
            if (word_failed) begin
              cause_q <= word_high_bit ? CAUSE_HIGH_BIT : CAUSE_RETRIES;
              status_aborted_q <= 1'b1;
            end else begin
              status_committed_q <= 1'b1;
            end
            next_free_q <= start_q + length_q;
            session_words_q <= length_q;
            state_q <= PROG_FINISH;
          end
        end

        PROG_DRAIN: begin
          if (!writing_q && (ended_q || (comp_prog_end_valid && prog_comp_end_ready))) begin
            state_q <= PROG_ABORT_LENGTH;
          end
        end

        PROG_DISCARD: begin
          if (ended_q || (comp_prog_end_valid && prog_comp_end_ready)) begin
            status_aborted_q <= 1'b1;
            session_words_q <= '0;
            state_q <= PROG_FINISH;
          end
        end

        PROG_ABORT_LENGTH: begin
          if (word_done) begin
            if (word_failed) begin
              status_length_lost_q <= 1'b1;
              blocked_q <= 1'b1;
            end
            status_aborted_q <= 1'b1;
            next_free_q <= start_q + abort_length_q;
            session_words_q <= abort_length_q;
            state_q <= PROG_FINISH;
          end
        end

        default: begin
          status_done_q <= 1'b1;
          state_q <= PROG_IDLE;
        end
      endcase
    end
  end

  // Cover the words programmed so far, and at least the mask and one word
  assign timeout_length = (token_addr_q - start_q < MIN_LENGTH) ? MIN_LENGTH : token_addr_q - start_q;

  // Count each timeout once, whatever the session state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_seen_q <= 1'b0;
    end else begin
      timeout_seen_q <= comp_prog_timeout;
    end
  end

  assign prog_regs_timeout = comp_prog_timeout && !timeout_seen_q;

  // Start the programming pass once the check pass has read every tile
  assign prog_comp_start = (start_request && start_allowed) || check_done;
  assign prog_busy = (state_q != PROG_IDLE);

endmodule
