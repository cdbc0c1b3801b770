// Governor release picks

module fz_governor_release
  import fz_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  // Stream classes and flags
  input  logic [STREAMS-1:0]               gov_admitted,
  input  logic [STREAMS-1:0]               gov_pausing,
  input  logic [STREAMS-1:0]               gov_paused,
  input  logic [STREAMS-1:0]               gov_error,
  input  logic [STREAMS-1:0]               gov_held,
  input  logic [STREAMS-1:0]               gov_end_injected,
  input  logic [STREAMS-1:0]               gov_done_none,
  input  logic [STREAMS-1:0][BUDGET_W-1:0] gov_weight,

  // Write of 0 to a stream's state word
  input  logic                             stats_gov_clear_valid,
  input  logic [STREAM_W-1:0]              stats_gov_clear_stream,

  // Released stream
  output logic                             release_valid,
  output logic [STREAM_W-1:0]              release_stream,
  output logic [STREAMS-1:0]               release_onehot,
  output logic [BUDGET_W-1:0]              release_weight,
  output logic                             release_charged,
  output logic                             release_pausing,
  output logic                             release_error,

  // Release of the next cycle, for the completion timeout
  output logic                             release_next_valid,
  output logic [STREAMS-1:0]               release_next_onehot
);

  logic                 release_valid_q;
  logic [STREAM_W-1:0]  release_stream_q;
  logic [STREAMS-1:0]   release_onehot_q;
  logic [BUDGET_W-1:0]  release_weight_q;
  logic                 release_by_clear_q;
  logic [STREAMS-1:0]   release_hit;
  logic [STREAMS-1:0]   complete_ready;
  logic [STREAMS-1:0]   complete_first;
  logic                 complete_found;
  logic                 clear_pending_q;
  logic [STREAM_W-1:0]  clear_stream_q;
  logic                 clear_ready;

  assign release_hit = release_onehot_q & {STREAMS{release_valid_q}};

  // Find the streams with every done response in, lowest stream number first
  assign complete_ready = gov_done_none
                        & (((gov_admitted | gov_pausing | gov_paused) & gov_end_injected)
                           | (gov_error & gov_held))
                        & ~release_hit;
  assign complete_found = (complete_ready != '0);

  always_comb begin
    complete_first = '0;
    for (int stream = STREAMS - 1; stream >= 0; stream--) begin
      if (complete_ready[stream]) begin
        complete_first = '0;
        complete_first[stream] = 1'b1;
      end
    end
  end

  // Release by a write of 0 to the state word when no finished stream is found. Nothing can
  // release or reopen the stream before the release applies, because it stays in error and
  // held.
  assign clear_ready = clear_pending_q && !stats_gov_clear_valid
                    && gov_error[clear_stream_q] && gov_held[clear_stream_q]
                    && !release_hit[clear_stream_q] && !complete_found;

  // Pick the release a cycle ahead with its weight, so that it reaches the totals and the
  // state table from registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_by_clear_q <= 1'b0;
      release_stream_q <= '0;
      release_onehot_q <= '0;
      release_weight_q <= '0;
    end else begin
      release_valid_q <= release_next_valid;
      release_by_clear_q <= clear_ready;
      release_onehot_q <= release_next_onehot;
      if (clear_ready) begin
        release_stream_q <= clear_stream_q;
        release_weight_q <= gov_weight[clear_stream_q];
      end else begin
        release_stream_q <= onehot_stream(complete_first);
        release_weight_q <= onehot_weight(complete_first, gov_weight);
      end
    end
  end

  assign release_next_valid = complete_found || clear_ready;
  assign release_next_onehot = clear_ready ? STREAMS'(1) << clear_stream_q : complete_first;

  assign release_valid = release_valid_q;
  assign release_stream = release_stream_q;
  assign release_onehot = release_onehot_q;
  assign release_weight = release_weight_q;

  // Keep the clear request until its release or until the stream leaves its hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
      clear_stream_q <= '0;
    end else if (stats_gov_clear_valid) begin
      clear_pending_q <= 1'b1;
      clear_stream_q <= stats_gov_clear_stream;
    end else if ((release_by_clear_q && (release_stream_q == clear_stream_q))
                 || !gov_held[clear_stream_q]) begin
      clear_pending_q <= 1'b0;
    end
  end

  // Class of the released stream, from its registered one-hot rather than a read of the
  // state table by number
  assign release_charged = ((release_onehot & (gov_admitted | gov_error)) != '0);
  assign release_pausing = ((release_onehot & gov_pausing) != '0);
  assign release_error = ((release_onehot & gov_error) != '0);

endmodule
