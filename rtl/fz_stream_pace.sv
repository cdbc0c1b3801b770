// Per-stream injection pacing

module fz_stream_pace
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stream parameters
    input fz_stream_word0_t [STREAMS-1:0] table_word0,
    input fz_stream_word1_t [STREAMS-1:0] table_word1,

    // Stream opened
    input logic                ingress_open_valid,
    input logic [STREAM_W-1:0] ingress_open_stream,

    // Setup marker picked, consumption starts
    input logic [STREAMS-1:0] sched_pace_start,

    // Data packet picked
    input logic [STREAMS-1:0] sched_pace_add,
    input logic [        2:0] sched_pace_add_words,

    // Stream may send its next packet
    output logic [STREAMS-1:0] pace_sched_ok
);

  localparam int unsigned DEBT_W = 11;
  localparam int unsigned WORD_BITS_SHIFT = 5;

  logic [2:0] add_words_q;

  // Register the picked packet length. It is read only after a registered add.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_words_q <= '0;
    end else begin
      add_words_q <= sched_pace_add_words;
    end
  end

  // The picks reach the counters one cycle late. Each stream registers its own start and add
  // enables, because decoding the pick into 64 counters in the cycle of the pick misses the
  // clock. The registers below hold the model state before the registered pick, and the
  // *_now signals add it back, so the model and pace_sched_ok keep the timing of an
  // immediate update.
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic              start_q;
    logic              add_q;
    logic              ok_q;
    logic              running_q;
    logic [DEBT_W-1:0] debt_q;
    logic [DEBT_W-1:0] last_bits_q;
    logic [       4:0] divide_q;
    logic              capture_q;
    logic [      15:0] count_q;
    logic              start;
    logic              stop;
    logic              add;
    logic              add_now;
    logic              running_now;
    logic [DEBT_W-1:0] debt_now;
    logic [DEBT_W-1:0] last_bits_now;
    logic [       4:0] divide_now;
    logic              capture_now;
    logic [      15:0] count_now;
    logic              slot;
    logic              consume;
    logic [DEBT_W-1:0] record_bits;
    logic [DEBT_W-1:0] debt_less;
    logic [DEBT_W-1:0] added_bits;
    logic              pattern_end;
    logic              window_end;

    assign start = sched_pace_start[stream];
    assign stop  = ingress_open_valid && (ingress_open_stream == STREAM_W'(stream));
    assign add   = sched_pace_add[stream];

    // Register the pick enables
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_q <= 1'b0;
        add_q   <= 1'b0;
      end else begin
        start_q <= start;
        add_q   <= add;
      end
    end

    // Apply the registered pick
    // A start clears the model as the open does. An add counts only on a running stream
    // that was not started or stopped in the cycle of the pick.
    assign add_now = add_q && running_q && !start_q;
    assign added_bits = add_now ? DEBT_W'({add_words_q, WORD_BITS_SHIFT'(0)}) : '0;
    assign running_now = start_q || running_q;
    assign debt_now = start_q ? '0 : debt_q + added_bits;
    assign last_bits_now = start_q ? '0 : add_now ? added_bits : last_bits_q;
    assign divide_now = start_q ? '0 : divide_q;
    assign capture_now = start_q ? 1'b0 : capture_q;
    assign count_now = start_q ? '0 : count_q;

    // One record per slot, a slot every divisor cycles outside the capture window
    assign record_bits = (table_word0[stream].format == FORMAT_LOAD_ONLY) ?
                         DEBT_W'(LOAD_RECORD_BITS) : DEBT_W'(RECORD_BITS);
    assign slot = running_now && !capture_now && (divide_now == table_word0[stream].divisor - 5'd1);
    assign consume = slot && (debt_now != '0);
    assign debt_less = (debt_now > record_bits) ? debt_now - record_bits : '0;
    assign pattern_end = consume && (table_word1[stream].shift_count != '0)
                      && (count_now == table_word1[stream].shift_count - 16'd1);
    assign window_end = capture_now && (count_now >= table_word1[stream].capture_window - 16'd1);

    // Consumption model
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        running_q <= 1'b0;
        debt_q <= '0;
        last_bits_q <= '0;
        divide_q <= '0;
        capture_q <= 1'b0;
        count_q <= '0;
      end else if (stop) begin
        running_q <= 1'b0;
        debt_q <= '0;
        last_bits_q <= '0;
        divide_q <= '0;
        capture_q <= 1'b0;
        count_q <= '0;
      end else if (running_now) begin
        running_q <= 1'b1;
        debt_q <= consume ? debt_less : debt_now;
        last_bits_q <= last_bits_now;
        if (capture_now) begin
          divide_q  <= '0;
          capture_q <= !window_end;
          count_q   <= window_end ? '0 : count_now + 16'd1;
        end else begin
          divide_q  <= slot ? '0 : divide_now + 5'd1;
          capture_q <= 1'b0;
          if (pattern_end) begin
            count_q   <= '0;
            capture_q <= (table_word1[stream].capture_window != '0);
          end else if (consume) begin
            count_q <= count_now + 16'd1;
          end else begin
            count_q <= count_now;
          end
        end
      end
    end

    // Allow packet k once packet k-2 is consumed, which is when its node slot frees, so a
    // packet never waits in the shared hub input for a slot. The test is outstanding bits at
    // or under the bits of the last packet sent. A stream picked in the previous cycle is held
    // off until its registered add has reached the model.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ok_q <= 1'b0;
      end else begin
        ok_q <= running_now && (debt_now <= last_bits_now);
      end
    end

    assign pace_sched_ok[stream] = ok_q && !add_q;
  end

endmodule
