// Governor completion timeout

module fz_governor_timeout
  import fz_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  // Timeout in cycles, 0 for none
  input  logic [31:0]                      regs_gov_timeout,

  // Stream classes, stamps and weights
  input  logic [STREAMS-1:0]               gov_admitted,
  input  logic [STREAMS-1:0]               gov_pausing,
  input  logic [STREAMS-1:0]               gov_end_injected,
  input  logic [31:0]                      gov_now,
  input  logic [31:0]                      gov_end_stamp [STREAMS],
  input  logic [STREAMS-1:0][BUDGET_W-1:0] gov_weight,

  // Streams that an event of this cycle may move
  input  logic [STREAMS-1:0]               gov_touched,

  // Release of the next cycle
  input  logic                             gov_release_next_valid,
  input  logic [STREAMS-1:0]               gov_release_next_onehot,

  // Timed-out stream
  output logic                             timeout_valid,
  output logic [STREAM_W-1:0]              timeout_stream,
  output logic                             timeout_pausing,
  output logic [STREAMS-1:0]               scan_onehot_q,
  output logic [BUDGET_W-1:0]              scan_weight_q
);

  localparam int unsigned SCAN_STAGES = 5;

  logic [STREAM_W-1:0]    scan_index_q;
  logic [SCAN_STAGES-1:0] scan_valid_q;
  logic [STREAM_W-1:0]    scan_stream_q [SCAN_STAGES];
  logic [31:0]            scan_stamp_q;
  logic [16:0]            scan_low_q;
  logic [15:0]            scan_high_q;
  logic [31:0]            scan_age_q;
  logic                   scan_high_greater_q;
  logic                   scan_high_equal_q;
  logic                   scan_low_greater_q;
  logic                   scan_eligible_q;
  logic                   scan_pausing_q;
  logic                   scan_touched;
  logic                   scan_released;

  // Scan one stream per cycle. The age subtract and the compare are split into 16-bit
  // halves over two stages each to keep the carry chains short.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index_q <= '0;
      scan_valid_q <= '0;
      scan_stamp_q <= '0;
      scan_low_q <= '0;
      scan_high_q <= '0;
      scan_age_q <= '0;
      scan_high_greater_q <= 1'b0;
      scan_high_equal_q <= 1'b0;
      scan_low_greater_q <= 1'b0;
      scan_weight_q <= '0;
      scan_onehot_q <= '0;
      scan_eligible_q <= 1'b0;
      scan_pausing_q <= 1'b0;
      for (int stage = 0; stage < SCAN_STAGES; stage++) begin
        scan_stream_q[stage] <= '0;
      end
    end else begin
      scan_index_q <= scan_index_q + 1'b1;

      // Read the stamp
      scan_valid_q[0] <= (gov_admitted[scan_index_q] && gov_end_injected[scan_index_q])
                      || gov_pausing[scan_index_q];
      scan_stream_q[0] <= scan_index_q;
      scan_stamp_q <= gov_end_stamp[scan_index_q];

      // Subtract the halves
      scan_valid_q[1] <= scan_valid_q[0];
      scan_stream_q[1] <= scan_stream_q[0];
      scan_low_q <= {1'b0, gov_now[15:0]} - {1'b0, scan_stamp_q[15:0]};
      scan_high_q <= gov_now[31:16] - scan_stamp_q[31:16];

      // Take the borrow
      scan_valid_q[2] <= scan_valid_q[1];
      scan_stream_q[2] <= scan_stream_q[1];
      scan_age_q <= {scan_high_q - 16'(scan_low_q[16]), scan_low_q[15:0]};

      // Compare the halves
      scan_valid_q[3] <= scan_valid_q[2] && (regs_gov_timeout != '0);
      scan_stream_q[3] <= scan_stream_q[2];
      scan_high_greater_q <= (scan_age_q[31:16] > regs_gov_timeout[31:16]);
      scan_high_equal_q <= (scan_age_q[31:16] == regs_gov_timeout[31:16]);
      scan_low_greater_q <= (scan_age_q[15:0] > regs_gov_timeout[15:0]);

      // Join, and take the stream's state for the next cycle
      scan_valid_q[4] <= scan_valid_q[3]
                      && (scan_high_greater_q || (scan_high_equal_q && scan_low_greater_q));
      scan_stream_q[4] <= scan_stream_q[3];
      scan_onehot_q <= STREAMS'(1) << scan_stream_q[3];
      scan_weight_q <= gov_weight[scan_stream_q[3]];
      scan_eligible_q <= ((gov_admitted[scan_stream_q[3]] && gov_end_injected[scan_stream_q[3]])
                          || gov_pausing[scan_stream_q[3]])
                      && !scan_touched && !scan_released;
      scan_pausing_q <= gov_pausing[scan_stream_q[3]];
    end
  end

  // The state taken in the join stage holds in the next cycle unless an event of that cycle
  // may move the stream. Such a stream is left to the next scan, when its stamp has been
  // renewed or its state check sees the move. Every pick counts, applied or not, because
  // the apply decisions come late in the cycle.
  assign scan_touched = gov_touched[scan_stream_q[3]];

  // Leave out a stream that is released in the cycle of its timeout. The release is picked a
  // cycle ahead, so it is checked at the join and the timeout comes from registers alone.
  assign scan_released = gov_release_next_valid && gov_release_next_onehot[scan_stream_q[3]];

  assign timeout_stream = scan_stream_q[4];
  assign timeout_pausing = scan_pausing_q;
  assign timeout_valid = scan_valid_q[4] && scan_eligible_q;

endmodule
