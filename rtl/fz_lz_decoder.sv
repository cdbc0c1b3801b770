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
  logic [ENTRY_W-1:0] read_entry_q[BANKS];
  logic [1:0] lane_bank_q[BANKS];
  logic [ENTRIES-1:0] written_q[BANKS];
  logic [ENTRY_W-1:0] write_entry_q[BANKS];
  logic [1:0] write_lane_q[BANKS];

  lz_token_t buffer_token;
  logic token_present_q;
  logic token_present_d;
  logic token_take;
  logic word_take;
  logic [BUFFER_W-1:0] buffer_filled;
  logic [BUFFER_W-1:0] buffer_shifted;
  logic [BUFFER_COUNT_W-1:0] bits_next;

  logic stall;
  logic emit;
  logic execute_take;
  logic [DISTANCE_W-1:0] emit_distance;
  logic [LENGTH_W-1:0] emit_length;
  logic [LENGTH_W-1:0] match_length;
  logic [2:0] emit_count;
  logic length_four;
  logic remain_four;
  logic copy_more;
  logic emit_literal;
  logic [7:0] bank_byte[BANKS];
  logic [7:0] emit_byte[BANKS];
  logic [7:0] write_byte[BANKS];
  logic [BANKS-1:0] write_bank;

  logic copy_active_d;
  logic [LENGTH_W-1:0] copy_left_d;
  logic [DISTANCE_W-1:0] copy_distance_d;
  logic [BYTE_COUNT_W-1:0] position_d;
  logic [INDEX_W-1:0] position_step[8];
  logic [INDEX_W-1:0] source_copy[8];
  logic [INDEX_W-1:0] source_token[8];
  logic [INDEX_W-1:0] source_buffer[8];
  logic [1:0] plan_lane_bank[3][BANKS];
  logic [ENTRY_W-1:0] plan_read_entry[3][BANKS];
  logic [1:0] plan_write_lane[3][BANKS];
  logic [ENTRY_W-1:0] plan_write_entry[3][BANKS];
  logic [1:0] plan_pick;

  // Token at the bottom of the buffer
  assign buffer_token.is_match = buffer_q[0];
  assign buffer_token.literal = buffer_q[8:1];
  assign buffer_token.length = LENGTH_W'(buffer_q[5:1]) + LENGTH_W'(LZ_MATCH_MIN);
  assign buffer_token.distance = DISTANCE_W'(buffer_q[13:6]) + 1'b1;

  // Take the next token when the execute stage frees its register. A word is taken only
  // while it fits beside every bit held now, so its place comes from the count register
  // and not from the token take.
  assign token_take = !start && token_present_q && (!token_valid_q || execute_take);
  assign word_ready = !start && (buffer_bits_q <= WORD_ROOM);
  assign word_take = word_valid && word_ready;

  always_comb begin
    buffer_filled = buffer_q | (word_take ? (BUFFER_W'(word_data) << buffer_bits_q) : '0);
    case ({
      token_take, buffer_q[0]
    })
      2'b10:   buffer_shifted = buffer_filled >> LZ_LITERAL_BITS;
      2'b11:   buffer_shifted = buffer_filled >> LZ_MATCH_BITS;
      default: buffer_shifted = buffer_filled;
    endcase
  end

  // New bit count, and whether a whole token is held then, for every word take, token take
  // and token kind, summed and compared ahead of the takes. The token take starts from that
  // flop.
  always_comb begin
    logic [BUFFER_COUNT_W-1:0] sum[8];
    logic [7:0] literal_whole;
    logic [7:0] match_whole;
    logic [2:0] choice;

    sum[0] = buffer_bits_q;
    sum[1] = buffer_bits_q;
    sum[2] = buffer_bits_q - LITERAL_SIZE;
    sum[3] = buffer_bits_q - MATCH_SIZE;
    sum[4] = buffer_bits_q + BUFFER_COUNT_W'(32);
    sum[5] = buffer_bits_q + BUFFER_COUNT_W'(32);
    sum[6] = buffer_bits_q + (BUFFER_COUNT_W'(32) - LITERAL_SIZE);
    sum[7] = buffer_bits_q + (BUFFER_COUNT_W'(32) - MATCH_SIZE);
    for (int i = 0; i < 8; i++) begin
      literal_whole[i] = (sum[i] >= LITERAL_SIZE);
      match_whole[i] = (sum[i] >= MATCH_SIZE);
    end
    choice = {word_take, token_take, buffer_q[0]};
    bits_next = sum[choice];
    token_present_d = buffer_shifted[0] ? match_whole[choice] : literal_whole[choice];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= '0;
      buffer_bits_q <= '0;
      token_present_q <= 1'b0;
    end else if (start) begin
      buffer_q <= '0;
      buffer_bits_q <= '0;
      token_present_q <= 1'b0;
    end else if (token_take || word_take) begin
      buffer_q <= buffer_shifted;
      buffer_bits_q <= bits_next;
      token_present_q <= token_present_d;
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
  assign emit_literal = !copy_active_q && !token_q.is_match;
  assign match_length = (BYTE_COUNT_W'(token_q.length) > remain_q) ? LENGTH_W'(remain_q)
                                                                  : token_q.length;
  assign emit_distance = copy_active_q ? copy_distance_q : token_q.distance;
  assign emit_length = copy_active_q ? copy_left_q : match_length;

  // Bytes of this emit, up to four. A new match is cut at the bytes that remain, from
  // compares against four, so the count does not wait on the full length compare.
  assign length_four = (token_q.length >= LENGTH_W'(BANKS));
  assign remain_four = (remain_q >= BYTE_COUNT_W'(BANKS));

  always_comb begin
    if (emit_literal) begin
      emit_count = 3'd1;
    end else if (copy_active_q) begin
      emit_count = (copy_left_q >= LENGTH_W'(BANKS)) ? 3'd4 : 3'(copy_left_q);
    end else if (length_four && remain_four) begin
      emit_count = 3'd4;
    end else if (!remain_four && (length_four || (3'(remain_q) < 3'(token_q.length)))) begin
      emit_count = 3'(remain_q);
    end else begin
      emit_count = 3'(token_q.length);
    end
  end

  // A copy goes on while more than four of its bytes are left
  always_comb begin
    if (copy_active_q) begin
      copy_more = (copy_left_q > LENGTH_W'(BANKS));
    end else begin
      copy_more = token_q.is_match && (token_q.length > LENGTH_W'(BANKS))
                && (remain_q > BYTE_COUNT_W'(BANKS));
    end
  end

  // Next copy state
  always_comb begin
    copy_active_d = copy_active_q;
    copy_left_d = copy_left_q;
    copy_distance_d = copy_distance_q;
    position_d = position_q;
    if (start) begin
      copy_active_d = 1'b0;
      position_d = '0;
    end else if (emit) begin
      copy_active_d = copy_more;
      copy_left_d = emit_length - LENGTH_W'(emit_count);
      copy_distance_d = emit_distance;
      position_d = position_q + BYTE_COUNT_W'(emit_count);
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
    end else begin
      copy_active_q <= copy_active_d;
      copy_left_q <= copy_left_d;
      copy_distance_q <= copy_distance_d;
      position_q <= position_d;
      if (start) begin
        remain_q <= start_bytes;
        remain_some_q <= (start_bytes != '0);
      end else if (emit) begin
        remain_q <= remain_q - BYTE_COUNT_W'(emit_count);
        remain_some_q <= (remain_q != BYTE_COUNT_W'(emit_count));
      end
    end
  end

  // Plan the next cycle's history access, so that the history read starts from flops. The
  // next source and write address are summed for every value of the count ahead of it. A
  // plan is made without the output stall, with it and for a session start, because the stall
  // comes late from the merge and the start from the walk, and they only pick one at the
  // flops.
  always_comb begin
    for (int count = 0; count < 8; count++) begin
      position_step[count] = position_q[INDEX_W-1:0] + INDEX_W'(count);
      source_copy[count] = position_step[count] - INDEX_W'(emit_distance);
      source_token[count] = position_step[count] - INDEX_W'(token_q.distance);
      source_buffer[count] = position_step[count] - INDEX_W'(buffer_token.distance);
    end

    for (int plan = 0; plan < 3; plan++) begin
      logic plan_execute;
      logic plan_emit;
      logic plan_take;
      logic plan_copy;
      logic [2:0] plan_count;
      logic [DISTANCE_W-1:0] plan_distance;
      logic [INDEX_W-1:0] plan_source;
      logic [INDEX_W-1:0] plan_write_base;

      // Take and emit as the stall would leave them
      plan_execute = (plan == 0) && !copy_active_q && token_valid_q && remain_some_q;
      plan_emit = (plan == 0) && (copy_active_q || plan_execute);
      plan_take = (plan != 2) && token_present_q && (!token_valid_q || plan_execute);
      plan_copy = (plan != 2) && (plan_emit ? copy_more : copy_active_q);
      plan_count = (plan != 2 && plan_emit) ? emit_count : 3'd0;

      // Next source, write base and distance
      if (plan == 2) begin
        plan_write_base = '0;
        plan_source = '0 - INDEX_W'(token_q.distance);
      end else begin
        plan_write_base = position_step[plan_count];
        if (plan_copy) begin
          plan_source = source_copy[plan_count];
        end else if (plan_take) begin
          plan_source = source_buffer[plan_count];
        end else begin
          plan_source = source_token[plan_count];
        end
      end
      if (plan_copy) begin
        plan_distance = emit_distance;
      end else if (plan_take) begin
        plan_distance = buffer_token.distance;
      end else begin
        plan_distance = token_q.distance;
      end

      for (int i = 0; i < BANKS; i++) begin
        logic [1:0] j;
        logic [1:0] offset;
        logic [INDEX_W-1:0] address;

        // Source byte of each emitted byte; distances under four repeat their pattern
        case (plan_distance)
          DISTANCE_W'(1): j = 2'd0;
          DISTANCE_W'(2): j = 2'(i % 2);
          DISTANCE_W'(3): j = 2'(i % 3);
          default: j = 2'(i);
        endcase
        plan_lane_bank[plan][i] = plan_source[1:0] + j;

        // Entry each bank reads
        offset = 2'(i) - plan_source[1:0];
        address = plan_source + INDEX_W'(offset);
        plan_read_entry[plan][i] = ENTRY_W'(address >> 2);

        // Emitted byte and entry each bank writes
        offset = 2'(i) - plan_write_base[1:0];
        address = plan_write_base + INDEX_W'(offset);
        plan_write_lane[plan][i] = offset;
        plan_write_entry[plan][i] = ENTRY_W'(address >> 2);
      end
    end
  end

  assign plan_pick = start ? 2'd2 : 2'(stall);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < BANKS; i++) begin
        read_entry_q[i] <= '0;
        lane_bank_q[i] <= 2'(i);
        write_entry_q[i] <= '0;
        write_lane_q[i] <= 2'(i);
      end
    end else begin
      for (int i = 0; i < BANKS; i++) begin
        read_entry_q[i] <= plan_read_entry[plan_pick][i];
        lane_bank_q[i] <= plan_lane_bank[plan_pick][i];
        write_entry_q[i] <= plan_write_entry[plan_pick][i];
        write_lane_q[i] <= plan_write_lane[plan_pick][i];
      end
    end
  end

  // Read the four source bytes, one from each bank. A byte not yet written in this session
  // lies before its start and reads as zero.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_byte[bank] = written_q[bank][read_entry_q[bank]] ? history_q[bank][read_entry_q[bank]]
                                                            : 8'h00;
    end
    for (int i = 0; i < BANKS; i++) begin
      emit_byte[i] = bank_byte[lane_bank_q[i]];
    end
    if (emit_literal) begin
      emit_byte[0] = token_q.literal;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      write_byte[bank] = emit_byte[write_lane_q[bank]];
    end
  end

  // Write the emitted bytes into the history
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      write_bank[bank] = emit && (3'(write_lane_q[bank]) < emit_count);
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (write_bank[bank]) begin
        history_q[bank][write_entry_q[bank]] <= write_byte[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        written_q[bank] <= '0;
      end
    end else if (start) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        written_q[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (write_bank[bank]) begin
          written_q[bank][write_entry_q[bank]] <= 1'b1;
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
