// LZ repair decoder

module fz_lz_decoder
  import fz_pkg::*;
#(
    parameter int unsigned WINDOW = 256,
    parameter int unsigned BYTE_COUNT_W = 15
) (
    input logic clk,
    input logic rst_n,

    // Session start: empties the token buffer and sets the byte count
    input logic                    start,
    input logic [BYTE_COUNT_W-1:0] start_bytes,

    // Token words, bit 0 first
    input  logic        word_valid,
    output logic        word_ready,
    input  logic [31:0] word_data,

    // Decoded bytes, out_count of them from bit 0 up
    output logic        out_valid,
    input  logic        out_ready,
    output logic [ 2:0] out_count,
    output logic [31:0] out_data,

    output logic busy
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned ENTRIES = WINDOW / BANKS;
  localparam int unsigned INDEX_W = $clog2(WINDOW);
  localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned BUFFER_W = 64;
  localparam int unsigned BUFFER_COUNT_W = 7;
  localparam int unsigned LENGTH_W = 6;
  localparam int unsigned DISTANCE_W = 9;
  localparam logic [BUFFER_COUNT_W-1:0] WORD_ROOM = BUFFER_COUNT_W'(BUFFER_W - 32);
  localparam logic [BUFFER_COUNT_W-1:0] LITERAL_SIZE = BUFFER_COUNT_W'(LZ_LITERAL_BITS);
  localparam logic [BUFFER_COUNT_W-1:0] MATCH_SIZE = BUFFER_COUNT_W'(LZ_MATCH_BITS);

  typedef struct packed {
    logic                  is_match;
    logic [7:0]            literal;
    logic [LENGTH_W-1:0]   length;
    logic [DISTANCE_W-1:0] distance;
  } lz_token_t;

  logic [BUFFER_W-1:0] buffer_q;
  logic [BUFFER_COUNT_W-1:0] buffer_bits_q;
  lz_token_t token_q;
  logic token_valid_q;
  logic copy_active_q;
  logic [LENGTH_W-1:0] copy_left_q;
  logic [DISTANCE_W-1:0] copy_distance_q;
  logic [BYTE_COUNT_W-1:0] position_q;
  logic [BYTE_COUNT_W-1:0] remain_q;
  logic remain_some_q;
  logic out_valid_q;
  logic [2:0] out_count_q;
  logic [31:0] out_data_q;
  logic [7:0] history_q[BANKS][ENTRIES];

  lz_token_t buffer_token;
  logic [BUFFER_COUNT_W-1:0] token_size;
  logic token_present;
  logic token_take;
  logic [BUFFER_COUNT_W-1:0] bits_after;
  logic word_take;
  logic [BUFFER_W-1:0] buffer_shifted;
  logic [BUFFER_W-1:0] word_placed;

  logic stall;
  logic emit;
  logic execute_take;
  logic [DISTANCE_W-1:0] emit_distance;
  logic [LENGTH_W-1:0] emit_length;
  logic [LENGTH_W-1:0] match_length;
  logic [2:0] emit_count;
  logic [INDEX_W-1:0] source_base;
  logic [7:0] bank_byte[BANKS];
  logic [7:0] source_byte[BANKS];
  logic [BANKS-1:0] source_before_start;
  logic [7:0] emit_byte[BANKS];

  // Token at the bottom of the buffer
  assign buffer_token.is_match = buffer_q[0];
  assign buffer_token.literal = buffer_q[8:1];
  assign buffer_token.length = LENGTH_W'(buffer_q[5:1]) + LENGTH_W'(LZ_MATCH_MIN);
  assign buffer_token.distance = DISTANCE_W'(buffer_q[13:6]) + 1'b1;
  assign token_size = buffer_q[0] ? MATCH_SIZE : LITERAL_SIZE;
  assign token_present = (buffer_bits_q >= token_size);

  // Take the next token when the execute stage frees its register
  assign token_take = !start && token_present && (!token_valid_q || execute_take);
  assign bits_after = buffer_bits_q - (token_take ? token_size : '0);
  assign word_ready = !start && (bits_after <= WORD_ROOM);
  assign word_take = word_valid && word_ready;

  always_comb begin
    case ({
      token_take, buffer_q[0]
    })
      2'b10:   buffer_shifted = buffer_q >> LZ_LITERAL_BITS;
      2'b11:   buffer_shifted = buffer_q >> LZ_MATCH_BITS;
      default: buffer_shifted = buffer_q;
    endcase
    word_placed = word_take ? (BUFFER_W'(word_data) << bits_after) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= '0;
      buffer_bits_q <= '0;
    end else if (start) begin
      buffer_q <= '0;
      buffer_bits_q <= '0;
    end else if (token_take || word_take) begin
      buffer_q <= buffer_shifted | word_placed;
      buffer_bits_q <= bits_after + (word_take ? BUFFER_COUNT_W'(32) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      token_q <= '0;
    end else if (start) begin
      token_valid_q <= 1'b0;
    end else if (token_take) begin
      token_valid_q <= 1'b1;
      token_q <= buffer_token;
    end else if (execute_take) begin
      token_valid_q <= 1'b0;
    end
  end

  // Execute a literal in one cycle and a match at up to four bytes a cycle. Whether bytes
  // remain is kept in a flop of its own, because the token take and the buffer shift wait on
  // it.
  assign stall = out_valid_q && !out_ready;
  assign execute_take = !stall && !copy_active_q && token_valid_q && remain_some_q;
  assign emit = !stall && (copy_active_q || execute_take);
  assign match_length = (BYTE_COUNT_W'(token_q.length) > remain_q) ? LENGTH_W'(remain_q)
                                                                  : token_q.length;
  assign emit_distance = copy_active_q ? copy_distance_q : token_q.distance;
  assign emit_length = copy_active_q ? copy_left_q : match_length;

  always_comb begin
    if (!copy_active_q && !token_q.is_match) begin
      emit_count = 3'd1;
    end else if (emit_length >= LENGTH_W'(BANKS)) begin
      emit_count = 3'd4;
    end else begin
      emit_count = 3'(emit_length);
    end
  end

  // Read the four source bytes, one from each bank
  assign source_base = position_q[INDEX_W-1:0] - INDEX_W'(emit_distance);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [1:0] offset;
      logic [INDEX_W-1:0] address;
      offset = 2'(bank) - source_base[1:0];
      address = source_base + INDEX_W'(offset);
      bank_byte[bank] = history_q[bank][ENTRY_W'(address>>2)];
    end
    for (int j = 0; j < BANKS; j++) begin
      source_byte[j] = bank_byte[2'(source_base[1:0]+2'(j))];
      source_before_start[j] = ({1'b0, position_q} + (BYTE_COUNT_W + 1)'(j))
          < (BYTE_COUNT_W + 1)'(emit_distance);
    end
  end

  // Distances under four repeat their pattern inside the word
  always_comb begin
    for (int i = 0; i < BANKS; i++) begin
      logic [1:0] j;
      case (emit_distance)
        DISTANCE_W'(1): j = 2'd0;
        DISTANCE_W'(2): j = 2'(i % 2);
        DISTANCE_W'(3): j = 2'(i % 3);
        default: j = 2'(i);
      endcase
      emit_byte[i] = source_before_start[j] ? 8'h00 : source_byte[j];
    end
    if (!copy_active_q && !token_q.is_match) begin
      emit_byte[0] = token_q.literal;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q <= 1'b0;
      copy_left_q <= '0;
      copy_distance_q <= '0;
      position_q <= '0;
      remain_q <= '0;
      remain_some_q <= 1'b0;
    end else if (start) begin
      copy_active_q <= 1'b0;
      position_q <= '0;
      remain_q <= start_bytes;
      remain_some_q <= (start_bytes != '0);
    end else if (emit) begin
      copy_active_q <= (emit_length > LENGTH_W'(emit_count)) && (copy_active_q || token_q.is_match);
      copy_left_q <= emit_length - LENGTH_W'(emit_count);
      copy_distance_q <= emit_distance;
      position_q <= position_q + BYTE_COUNT_W'(emit_count);
      remain_q <= remain_q - BYTE_COUNT_W'(emit_count);
      remain_some_q <= (remain_q != BYTE_COUNT_W'(emit_count));
    end
  end

  // Write the emitted bytes into the history
  always_ff @(posedge clk) begin
    if (emit) begin
      for (int i = 0; i < BANKS; i++) begin
        logic [INDEX_W-1:0] address;
        address = position_q[INDEX_W-1:0] + INDEX_W'(i);
        if (3'(i) < emit_count) begin
          history_q[address[1:0]][ENTRY_W'(address>>2)] <= emit_byte[i];
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_count_q <= '0;
      out_data_q  <= '0;
    end else if (emit) begin
      out_valid_q <= 1'b1;
      out_count_q <= emit_count;
      for (int i = 0; i < BANKS; i++) begin
        out_data_q[8*i+:8] <= (3'(i) < emit_count) ? emit_byte[i] : 8'h00;
      end
    end else if (out_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign out_valid = out_valid_q;
  assign out_count = out_count_q;
  assign out_data = out_data_q;
  assign busy = remain_some_q || out_valid_q;

endmodule
