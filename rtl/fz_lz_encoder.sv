// LZ repair encoder

module fz_lz_encoder
  import fz_pkg::*;
#(
    parameter  int unsigned WINDOW  = LZ_WINDOW,
    localparam int unsigned DIST_W  = (WINDOW > 1) ? $clog2(WINDOW) : 1,
    localparam int unsigned GROUP   = (WINDOW > 16) ? 16 : WINDOW,
    localparam int unsigned GROUPS  = WINDOW / GROUP,
    localparam int unsigned INDEX_W = (GROUP > 1) ? $clog2(GROUP) : 1
) (
    // Bytes of one session go in with in_valid and in_ready, in_last marking the
    // final byte. Tokens come out in stream order with token_valid and token_ready:
    // token_match 0 is a literal of token_literal, 1 a match with token_length
    // (length minus 3) and token_distance (distance minus 1). token_last marks the
    // final token of the session. in_ready stays low from the final byte until that
    // token is queued. WINDOW is a power of two from 2 to 256.
    input logic clk,
    input logic rst_n,

    input  logic       in_valid,
    output logic       in_ready,
    input  logic [7:0] in_byte,
    input  logic       in_last,

    output logic       token_valid,
    input  logic       token_ready,
    output logic       token_match,
    output logic [7:0] token_literal,
    output logic [4:0] token_length,
    output logic [7:0] token_distance,
    output logic       token_last
);

  localparam int unsigned LEN_W = 6;
  localparam int unsigned PENDING_W = 7;
  localparam logic [LEN_W-1:0] LEN_MIN = LEN_W'(LZ_MATCH_MIN);
  localparam logic [LEN_W-1:0] LEN_MAX = LEN_W'(LZ_MATCH_MAX);
  localparam int unsigned TOKEN_W = 23;

  typedef enum logic [1:0] {
    INPUT_RUN   = 2'd0,
    INPUT_FLUSH = 2'd1
  } input_state_e;

  typedef enum logic [1:0] {
    PARSE_SEARCH = 2'd0,
    PARSE_CHECK  = 2'd1,
    PARSE_LATER  = 2'd2,
    PARSE_DONE   = 2'd3
  } parse_state_e;

  // Token event on its way to the distance encoders
  typedef struct packed {
    logic             valid;
    logic             match;
    logic [7:0]       literal;
    logic [LEN_W-1:0] length;
    logic             from_later;
    logic             from_previous;
    logic             last;
  } token_event_t;

  typedef struct packed {
    logic       match;
    logic [7:0] literal;
    logic [4:0] length;
    logic [7:0] distance;
    logic       last;
  } token_word_t;

  input_state_e                 input_state_q;
  logic         [          7:0] window_q                 [WINDOW];
  logic         [   WINDOW-1:0] window_valid_q;
  logic         [   WINDOW-1:0] compare_equal;
  logic                         step;
  logic                         take_byte;
  logic                         session_over;
  logic                         fifo_in_ready;

  logic         [   WINDOW-1:0] parse_equal_q;
  logic                         parse_valid_q;
  logic                         parse_real_q;
  logic                         parse_last_q;

  parse_state_e                 parse_state_q;
  parse_state_e                 parse_state_d;
  logic         [          1:0] offset_q;
  logic         [          1:0] offset_d;
  logic         [   WINDOW-1:0] here_q;
  logic         [   WINDOW-1:0] here_d;
  logic         [    LEN_W-1:0] here_length_q;
  logic         [    LEN_W-1:0] here_length_d;
  logic         [   WINDOW-1:0] later_q;
  logic         [   WINDOW-1:0] later_d;
  logic         [    LEN_W-1:0] later_length_q;
  logic         [    LEN_W-1:0] later_length_d;
  logic         [    LEN_W-1:0] held_length_q;
  logic         [    LEN_W-1:0] held_length_d;
  logic         [          7:0] token_byte_q;
  logic         [PENDING_W-1:0] pending_q;
  logic         [PENDING_W-1:0] pending_d;
  logic         [PENDING_W-1:0] consumed;

  logic         [   WINDOW-1:0] here_next;
  logic         [   WINDOW-1:0] later_next;
  logic                         equal_any;
  logic                         here_any;
  logic                         later_any;
  logic         [    LEN_W-1:0] later_length_next;
  logic                         ending;
  logic         [          7:0] offset_byte;
  token_event_t                 event_d;
  token_event_t                 event_first_q;
  token_event_t                 event_second_q;

  logic         [   GROUPS-1:0] here_group_any_q;
  logic         [  INDEX_W-1:0] here_group_index_q       [GROUPS];
  logic         [   GROUPS-1:0] later_group_any_q;
  logic         [  INDEX_W-1:0] later_group_index_q      [GROUPS];
  logic         [   DIST_W-1:0] here_distance_q;
  logic         [   DIST_W-1:0] here_distance_previous_q;
  logic         [   DIST_W-1:0] later_distance_q;
  logic         [   DIST_W-1:0] here_distance_d;
  logic         [   DIST_W-1:0] later_distance_d;

  token_word_t                  fifo_in;
  token_word_t                  fifo_out;
  logic         [   DIST_W-1:0] event_distance;

  // Step the whole pipeline with room for a token at its end. The session clear wins over it.
  assign take_byte = (input_state_q == INPUT_RUN) && in_valid && fifo_in_ready;
  assign session_over = (input_state_q == INPUT_FLUSH) && (parse_state_q == PARSE_DONE) &&
                        !event_first_q.valid && !event_second_q.valid;
  assign step = take_byte || ((input_state_q == INPUT_FLUSH) && fifo_in_ready);
  assign in_ready = (input_state_q == INPUT_RUN) && fifo_in_ready;

  // Compare the incoming byte with every byte of the window
  always_comb begin
    for (int distance = 0; distance < WINDOW; distance++) begin
      compare_equal[distance] = take_byte && window_valid_q[distance] &&
                                (window_q[distance] == in_byte);
    end
  end

  // Shift the window, with zeros while the session is flushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int distance = 0; distance < WINDOW; distance++) begin
        window_q[distance] <= '0;
      end
      window_valid_q <= '0;
    end else if (step) begin
      window_q[0] <= take_byte ? in_byte : 8'd0;
      for (int distance = 1; distance < WINDOW; distance++) begin
        window_q[distance] <= window_q[distance-1];
      end
      if (take_byte && !in_last) begin
        window_valid_q <= {window_valid_q[WINDOW-2:0], 1'b1};
      end else begin
        window_valid_q <= '0;
      end
    end
  end

  // Session input state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_state_q <= INPUT_RUN;
    end else if (take_byte && in_last) begin
      input_state_q <= INPUT_FLUSH;
    end else if (session_over) begin
      input_state_q <= INPUT_RUN;
    end
  end

  // Compare results for the parse stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_equal_q <= '0;
      parse_valid_q <= 1'b0;
      parse_real_q  <= 1'b0;
      parse_last_q  <= 1'b0;
    end else if (session_over) begin
      parse_equal_q <= '0;
      parse_valid_q <= 1'b0;
      parse_real_q  <= 1'b0;
      parse_last_q  <= 1'b0;
    end else if (step) begin
      parse_equal_q <= compare_equal;
      parse_valid_q <= 1'b1;
      parse_real_q  <= take_byte;
      parse_last_q  <= take_byte && in_last;
    end
  end

  // Match-alive flags of the token start and of the byte after it
  assign here_next = here_q & parse_equal_q;
  assign later_next = later_q & parse_equal_q;
  assign equal_any = |parse_equal_q;
  assign here_any = |here_next;
  assign later_any = |later_next;
  assign later_length_next = later_length_q + LEN_W'(later_any);
  assign ending = parse_last_q || !parse_real_q;

  always_comb begin
    case (offset_q)
      2'd0: offset_byte = window_q[0];
      2'd1: offset_byte = window_q[1];
      default: offset_byte = window_q[2];
    endcase
  end

  // Parse one byte: literal, match, or the lazy choice of the match one byte later
  always_comb begin
    parse_state_d = parse_state_q;
    offset_d = offset_q;
    here_d = here_q;
    here_length_d = here_length_q;
    later_d = later_q;
    later_length_d = later_length_q;
    held_length_d = held_length_q;
    consumed = '0;
    event_d = '0;
    event_d.literal = offset_byte;

    case (parse_state_q)
      PARSE_SEARCH: begin
        case (offset_q)
          2'd0: begin
            here_d = parse_equal_q;
            here_length_d = LEN_W'(equal_any);
            if (!equal_any) begin
              event_d.valid = 1'b1;
              consumed = PENDING_W'(1);
            end else begin
              offset_d = 2'd1;
            end
          end
          2'd1: begin
            later_d = parse_equal_q;
            later_length_d = LEN_W'(equal_any);
            if (!here_any) begin
              event_d.valid = 1'b1;
              consumed = PENDING_W'(1);
              here_d = parse_equal_q;
              here_length_d = LEN_W'(equal_any);
            end else begin
              here_d = here_next;
              here_length_d = here_length_q + 1'b1;
              offset_d = 2'd2;
            end
          end
          2'd2: begin
            if (!here_any) begin
              event_d.valid = 1'b1;
              consumed = PENDING_W'(1);
              here_d = later_next;
              here_length_d = later_length_next;
              later_d = parse_equal_q;
              later_length_d = LEN_W'(equal_any);
            end else begin
              here_d = here_next;
              here_length_d = here_length_q + 1'b1;
              later_d = later_next;
              later_length_d = later_length_next;
              offset_d = 2'd3;
            end
          end
          default: begin
            if ((here_length_q != LEN_MAX) && here_any) begin
              here_d = here_next;
              here_length_d = here_length_q + 1'b1;
              later_d = later_next;
              later_length_d = later_length_next;
            end else if ((here_length_q != LEN_MAX) && (later_length_next == here_length_q)) begin
              // Wait one byte to see whether the later match grows longer
              parse_state_d = PARSE_CHECK;
              held_length_d = here_length_q;
              later_d = later_next;
              later_length_d = later_length_next;
              here_d = parse_equal_q;
              here_length_d = LEN_W'(equal_any);
              offset_d = 2'd1;
            end else begin
              event_d.valid = 1'b1;
              event_d.match = 1'b1;
              event_d.length = here_length_q;
              consumed = PENDING_W'(here_length_q);
              here_d = parse_equal_q;
              here_length_d = LEN_W'(equal_any);
              offset_d = 2'd1;
            end
          end
        endcase
      end

      PARSE_CHECK: begin
        if (later_any) begin
          event_d.valid = 1'b1;
          event_d.literal = token_byte_q;
          consumed = PENDING_W'(1);
          later_d = later_next;
          later_length_d = later_length_next;
          parse_state_d = PARSE_LATER;
        end else begin
          // Send the held match and go on with the token begun behind it
          event_d.valid = 1'b1;
          event_d.match = 1'b1;
          event_d.length = held_length_q;
          event_d.from_previous = 1'b1;
          consumed = PENDING_W'(held_length_q);
          here_d = here_next;
          here_length_d = here_length_q + LEN_W'(here_any);
          later_d = parse_equal_q;
          later_length_d = LEN_W'(equal_any);
          offset_d = 2'd2;
          parse_state_d = PARSE_SEARCH;
        end
      end

      PARSE_LATER: begin
        if ((later_length_q != LEN_MAX) && later_any) begin
          later_d = later_next;
          later_length_d = later_length_next;
        end else begin
          event_d.valid = 1'b1;
          event_d.match = 1'b1;
          event_d.length = later_length_q;
          event_d.from_later = 1'b1;
          consumed = PENDING_W'(later_length_q);
          here_d = parse_equal_q;
          here_length_d = LEN_W'(equal_any);
          offset_d = 2'd1;
          parse_state_d = PARSE_SEARCH;
        end
      end

      default: begin
      end
    endcase

    pending_d = pending_q + PENDING_W'(parse_real_q) - consumed;
    if ((parse_state_q != PARSE_DONE) && ending && (pending_d == '0) &&
        (parse_state_d == PARSE_SEARCH)) begin
      event_d.last  = 1'b1;
      parse_state_d = PARSE_DONE;
    end
  end

  // Parse state, advanced with every byte the compare stage hands on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_state_q <= PARSE_SEARCH;
      offset_q <= '0;
      here_q <= '0;
      here_length_q <= '0;
      later_q <= '0;
      later_length_q <= '0;
      held_length_q <= '0;
      pending_q <= '0;
      token_byte_q <= '0;
    end else if (session_over) begin
      parse_state_q <= PARSE_SEARCH;
      offset_q <= '0;
      here_q <= '0;
      here_length_q <= '0;
      later_q <= '0;
      later_length_q <= '0;
      held_length_q <= '0;
      pending_q <= '0;
    end else if (step && parse_valid_q && (parse_state_q != PARSE_DONE)) begin
      parse_state_q <= parse_state_d;
      offset_q <= offset_d;
      here_q <= here_d;
      here_length_q <= here_length_d;
      later_q <= later_d;
      later_length_q <= later_length_d;
      held_length_q <= held_length_d;
      pending_q <= pending_d;
      if ((parse_state_q == PARSE_SEARCH) && (offset_q != 2'd3)) begin
        token_byte_q <= offset_byte;
      end
    end
  end

  // Lowest alive distance of each group, then of the window, one stage each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      here_group_any_q  <= '0;
      later_group_any_q <= '0;
      for (int group = 0; group < GROUPS; group++) begin
        here_group_index_q[group]  <= '0;
        later_group_index_q[group] <= '0;
      end
    end else if (step) begin
      for (int group = 0; group < GROUPS; group++) begin
        here_group_any_q[group] <= |here_q[group*GROUP+:GROUP];
        later_group_any_q[group] <= |later_q[group*GROUP+:GROUP];
        here_group_index_q[group] <= '0;
        later_group_index_q[group] <= '0;
        for (int index = GROUP - 1; index >= 0; index--) begin
          if (here_q[group*GROUP+index]) here_group_index_q[group] <= INDEX_W'(index);
          if (later_q[group*GROUP+index]) later_group_index_q[group] <= INDEX_W'(index);
        end
      end
    end
  end

  always_comb begin
    here_distance_d  = '0;
    later_distance_d = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (here_group_any_q[group]) begin
        here_distance_d = DIST_W'(group * GROUP) | DIST_W'(here_group_index_q[group]);
      end
      if (later_group_any_q[group]) begin
        later_distance_d = DIST_W'(group * GROUP) | DIST_W'(later_group_index_q[group]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      here_distance_q <= '0;
      here_distance_previous_q <= '0;
      later_distance_q <= '0;
    end else if (step) begin
      here_distance_q <= here_distance_d;
      here_distance_previous_q <= here_distance_q;
      later_distance_q <= later_distance_d;
    end
  end

  // Delay token events to meet the distance of their match
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_first_q  <= '0;
      event_second_q <= '0;
    end else if (step) begin
      event_first_q  <= (parse_valid_q && (parse_state_q != PARSE_DONE)) ? event_d : '0;
      event_second_q <= event_first_q;
    end
  end

  always_comb begin
    if (event_second_q.from_later) begin
      event_distance = later_distance_q;
    end else if (event_second_q.from_previous) begin
      event_distance = here_distance_previous_q;
    end else begin
      event_distance = here_distance_q;
    end
  end

  // Queue finished tokens
  assign fifo_in.match = event_second_q.match;
  assign fifo_in.literal = event_second_q.literal;
  assign fifo_in.length = 5'(event_second_q.length - LEN_MIN);
  assign fifo_in.distance = 8'(event_distance);
  assign fifo_in.last = event_second_q.last;

  // Keep the queue's room in a flop of its own, because every register of the pipeline
  // steps on it. It follows the queue's count and its own closed first cycle.
  localparam int unsigned TOKEN_DEPTH = 4;
  localparam int unsigned TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);

  logic token_push;
  logic token_pop;
  logic [TOKEN_COUNT_W-1:0] token_count;
  logic [TOKEN_COUNT_W-1:0] token_count_next;

  assign token_push = step && event_second_q.valid;
  assign token_pop = token_valid && token_ready;
  assign token_count_next = token_count + TOKEN_COUNT_W'(token_push) - TOKEN_COUNT_W'(token_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_in_ready <= 1'b0;
    end else begin
      fifo_in_ready <= (token_count_next != TOKEN_COUNT_W'(TOKEN_DEPTH));
    end
  end

  fz_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (token_push),
      .in_ready (),
      .in_data  (fifo_in),
      .out_valid(token_valid),
      .out_ready(token_ready),
      .out_data (fifo_out),
      .count    (token_count)
  );

  assign token_match = fifo_out.match;
  assign token_literal = fifo_out.literal;
  assign token_length = fifo_out.length;
  assign token_distance = fifo_out.distance;
  assign token_last = fifo_out.last;

endmodule
