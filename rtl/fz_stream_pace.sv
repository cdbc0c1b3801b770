// Per-stream injection pacing

module fz_stream_pace
  import fz_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,

  // Stream parameters
  input  fz_stream_word0_t [STREAMS-1:0] table_word0,
  input  fz_stream_word1_t [STREAMS-1:0] table_word1,

  // Stream opened
  input  logic                           ingress_open_valid,
  input  logic [STREAM_W-1:0]            ingress_open_stream,

  // Setup marker picked, consumption starts
  input  logic                           sched_pace_start_valid,
  input  logic [STREAM_W-1:0]            sched_pace_start_stream,

  // Data packet picked
  input  logic                           sched_pace_add_valid,
  input  logic [STREAM_W-1:0]            sched_pace_add_stream,
  input  logic [2:0]                     sched_pace_add_words,

  // Stream may send its next packet
  output logic [STREAMS-1:0]             pace_sched_ok
);

  localparam int unsigned DEBT_W = 11;
  localparam int unsigned WORD_BITS_SHIFT = 5;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic              running_q;
    logic [DEBT_W-1:0] debt_q;
    logic [DEBT_W-1:0] last_bits_q;
    logic [4:0]        divide_q;
    logic              capture_q;
    logic [15:0]       count_q;
    logic              start;
    logic              stop;
    logic              add;
    logic              slot;
    logic              consume;
    logic [DEBT_W-1:0] record_bits;
    logic [DEBT_W-1:0] debt_less;
    logic [DEBT_W-1:0] added_bits;
    logic              pattern_end;
    logic              window_end;

    assign start = sched_pace_start_valid && (sched_pace_start_stream == STREAM_W'(stream));
    assign stop = ingress_open_valid && (ingress_open_stream == STREAM_W'(stream));
    assign add = sched_pace_add_valid && (sched_pace_add_stream == STREAM_W'(stream));

    // One record per slot, a slot every divisor cycles outside the capture window
    assign record_bits = (table_word0[stream].format == FORMAT_LOAD_ONLY) ?
                         DEBT_W'(LOAD_RECORD_BITS) : DEBT_W'(RECORD_BITS);
    assign slot = running_q && !capture_q && (divide_q == table_word0[stream].divisor - 5'd1);
    assign consume = slot && (debt_q != '0);
    assign debt_less = (debt_q > record_bits) ? debt_q - record_bits : '0;
    assign added_bits = add ? DEBT_W'({sched_pace_add_words, WORD_BITS_SHIFT'(0)}) : '0;
    assign pattern_end = consume && (table_word1[stream].shift_count != '0)
                      && (count_q == table_word1[stream].shift_count - 16'd1);
    assign window_end = capture_q && (count_q >= table_word1[stream].capture_window - 16'd1);

    // Consumption model
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        running_q <= 1'b0;
        debt_q <= '0;
        last_bits_q <= '0;
        divide_q <= '0;
        capture_q <= 1'b0;
        count_q <= '0;
      end else if (stop || start) begin
        running_q <= start;
        debt_q <= '0;
        last_bits_q <= '0;
        divide_q <= '0;
        capture_q <= 1'b0;
        count_q <= '0;
      end else if (running_q) begin
        debt_q <= (consume ? debt_less : debt_q) + added_bits;
        if (add) begin
          last_bits_q <= added_bits;
        end
        if (capture_q) begin
          divide_q <= '0;
          capture_q <= !window_end;
          count_q <= window_end ? '0 : count_q + 16'd1;
        end else begin
          divide_q <= slot ? '0 : divide_q + 5'd1;
          if (pattern_end) begin
            count_q <= '0;
            capture_q <= (table_word1[stream].capture_window != '0);
          end else if (consume) begin
            count_q <= count_q + 16'd1;
          end
        end
      end
    end

    // Allow packet k once packet k-2 is consumed, which is when its node slot frees, so a
    // packet never waits in the shared hub input for a slot. The test is outstanding bits at
    // or under the bits of the last packet sent.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pace_sched_ok[stream] <= 1'b0;
      end else begin
        pace_sched_ok[stream] <= running_q && !add && (debt_q <= last_bits_q);
      end
    end
  end

endmodule
