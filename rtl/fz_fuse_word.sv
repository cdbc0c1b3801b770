// Fuse word programming with verify and retry

module fz_fuse_word
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timing settings
    input logic [15:0] cfg_pulse_width,
    input logic [ 3:0] cfg_read_latency,
    input logic [ 3:0] cfg_retry_limit,

    // One word: bits to pulse and the whole word expected afterwards
    input  logic                   prog_word_start,
    input  logic [FUSE_ADDR_W-1:0] prog_word_addr,
    input  logic [           31:0] prog_word_bits,
    input  logic [           31:0] prog_word_expected,
    output logic                   word_prog_done,
    output logic                   word_prog_high_bit,
    output logic                   word_prog_exhausted,
    output logic                   word_prog_repulse,

    // Fuse macro
    output logic                       word_fuse_read_en,
    output logic [    FUSE_ADDR_W-1:0] word_fuse_read_addr,
    input  logic [               31:0] fuse_read_data,
    output logic                       fuse_prog_pulse,
    output logic [FUSE_BIT_ADDR_W-1:0] fuse_prog_addr
);

  typedef enum logic [2:0] {
    WORD_IDLE   = 3'd0,
    WORD_SELECT = 3'd1,
    WORD_PULSE  = 3'd2,
    WORD_GAP    = 3'd3,
    WORD_READ   = 3'd4,
    WORD_WAIT   = 3'd5,
    WORD_CHECK  = 3'd6
  } word_state_e;

  word_state_e                   state_q;
  logic        [FUSE_ADDR_W-1:0] addr_q;
  logic        [           31:0] bits_q;
  logic        [           31:0] expected_q;
  logic        [            4:0] bit_q;
  logic        [           15:0] pulse_left_q;
  logic        [            3:0] wait_left_q;
  logic        [            3:0] retries_q;
  logic                          retrying_q;
  logic        [           31:0] read_q;

  logic        [            4:0] lowest_bit;
  logic        [           31:0] high_bits;
  logic        [           31:0] missing_bits;
  logic        [           15:0] pulse_width;
  logic        [            3:0] read_latency;

  // A zero setting is taken as one cycle
  assign pulse_width  = (cfg_pulse_width == '0) ? 16'd1 : cfg_pulse_width;
  assign read_latency = (cfg_read_latency == '0) ? 4'd1 : cfg_read_latency;

  // Lowest bit still to pulse
  always_comb begin
    lowest_bit = '0;
    for (int index = 31; index >= 0; index--) begin
      if (bits_q[index]) lowest_bit = 5'(index);
    end
  end

  assign high_bits = read_q & ~expected_q;
  assign missing_bits = expected_q & ~read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WORD_IDLE;
      addr_q <= '0;
      bits_q <= '0;
      expected_q <= '0;
      bit_q <= '0;
      pulse_left_q <= '0;
      wait_left_q <= '0;
      retries_q <= '0;
      retrying_q <= 1'b0;
      read_q <= '0;
    end else begin
      case (state_q)
        WORD_IDLE: begin
          if (prog_word_start) begin
            state_q <= WORD_SELECT;
            addr_q <= prog_word_addr;
            bits_q <= prog_word_bits;
            expected_q <= prog_word_expected;
            retries_q <= '0;
            retrying_q <= 1'b0;
          end
        end
        WORD_SELECT: begin
          if (bits_q == '0) begin
            state_q <= WORD_READ;
          end else begin
            state_q <= WORD_PULSE;
            bit_q <= lowest_bit;
            bits_q[lowest_bit] <= 1'b0;
            pulse_left_q <= pulse_width;
          end
        end
        WORD_PULSE: begin
          pulse_left_q <= pulse_left_q - 1'b1;
          if (pulse_left_q == 16'd1) begin
            state_q <= WORD_GAP;
          end
        end
        WORD_GAP: begin
          state_q <= WORD_SELECT;
        end
        WORD_READ: begin
          state_q <= WORD_WAIT;
          wait_left_q <= read_latency - 1'b1;
        end
        WORD_WAIT: begin
          if (wait_left_q == '0) begin
            state_q <= WORD_CHECK;
            read_q  <= fuse_read_data;
          end else begin
            wait_left_q <= wait_left_q - 1'b1;
          end
        end
        default: begin
          if ((high_bits != '0) || (missing_bits == '0) || (retries_q == cfg_retry_limit)) begin
            state_q <= WORD_IDLE;
          end else begin
            state_q <= WORD_SELECT;
            bits_q <= missing_bits;
            retries_q <= retries_q + 1'b1;
            retrying_q <= 1'b1;
          end
        end
      endcase
    end
  end

  // Results, one cycle each
  assign word_prog_done = (state_q == WORD_CHECK) &&
                          ((high_bits != '0) || (missing_bits == '0) || (retries_q == cfg_retry_limit));
  assign word_prog_high_bit = word_prog_done && (high_bits != '0);
  assign word_prog_exhausted = word_prog_done && (high_bits == '0) && (missing_bits != '0);
  assign word_prog_repulse = (state_q == WORD_SELECT) && retrying_q && (bits_q != '0);

  // Macro ports
  assign fuse_prog_pulse = (state_q == WORD_PULSE);
  assign fuse_prog_addr = {addr_q, bit_q};
  assign word_fuse_read_en = (state_q == WORD_READ);
  assign word_fuse_read_addr = addr_q;

endmodule
