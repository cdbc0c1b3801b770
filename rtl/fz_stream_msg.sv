// Tester credits and stream events for egress

module fz_stream_msg
  import fz_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  // Message causes, one pulse each
  input  logic                  inject_setup_valid,
  input  logic [STREAM_W-1:0]   inject_setup_stream,
  input  logic                  inject_resume_valid,
  input  logic [STREAM_W-1:0]   inject_resume_stream,
  input  logic                  gov_paused_valid,
  input  logic [STREAM_W-1:0]   gov_paused_stream,
  input  logic                  inject_slots_free_valid,
  input  logic [STREAM_W-1:0]   inject_slots_free_stream,
  input  logic                  ingress_reject_valid,
  input  logic [STREAM_W-1:0]   ingress_reject_stream,
  input  logic                  gov_done_valid,
  input  logic [STREAM_W-1:0]   gov_done_stream,
  input  logic                  gov_error_valid,
  input  logic [STREAM_W-1:0]   gov_error_stream,

  // Controller-made packets, waiting for egress
  output logic                  msg_egress_valid,
  input  logic                  egress_msg_ready,
  output fz_egress_msg_t        msg_egress_msg,
  input  logic                  egress_msg_held,

  // Messages of a stream's last use still waiting
  output logic [STREAMS-1:0]    msg_ingress_busy,

  // Paused event not yet taken at the port, which holds the stream's resume
  output logic [STREAMS-1:0]    msg_gov_paused_busy
);

  localparam int unsigned CREDIT_COUNT_W = 3;
  localparam int unsigned REJECT_COUNT_W = 4;

  logic [STREAMS-1:0]      admitted_q;
  logic [STREAMS-1:0]      done_q;
  logic [STREAMS-1:0]      error_q;
  logic [REJECT_COUNT_W-1:0] rejected_q [STREAMS];
  logic [STREAMS-1:0]      reject_pending;
  logic [STREAMS-1:0]      paused_q;
  logic [STREAMS-1:0]      resumed_q;
  logic [CREDIT_COUNT_W-1:0] credits_q [STREAMS];
  logic [STREAMS-1:0]      credit_pending;
  logic [STREAMS-1:0]      kind_admitted;
  logic [STREAMS-1:0]      kind_credit;
  logic [STREAMS-1:0]      kind_resumed;
  logic [STREAMS-1:0]      kind_paused;
  logic [STREAMS-1:0]      kind_rejected;
  logic [STREAMS-1:0]      kind_error;
  logic [STREAMS-1:0]      kind_done;
  logic [STREAMS-1:0]      request;
  logic [STREAMS-1:0]      pointer_q;
  logic [2*STREAMS-1:0]    search;
  logic [2*STREAMS-1:0]    search_below;
  logic [2*STREAMS-1:0]    search_grant;
  logic [STREAMS-1:0]      grant;
  logic                    load;
  fz_egress_msg_t          next_msg;
  logic                    out_valid_q;
  fz_egress_msg_t          out_msg_q;
  logic [STREAM_W-1:0]     port_stream_q;
  logic                    port_in_use_q;
  logic                    port_paused_q;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_pending
    assign credit_pending[stream] = (credits_q[stream] != '0);
    assign reject_pending[stream] = (rejected_q[stream] != '0);
  end

  assign request = admitted_q | done_q | error_q | reject_pending | credit_pending | paused_q
                 | resumed_q;

  // Flag every bit that has a set bit below it, with a tree of log2 depth
  function automatic logic [2*STREAMS-1:0] set_below(input logic [2*STREAMS-1:0] bits);
    logic [2*STREAMS-1:0] span;
    span = bits << 1;
    for (int width = 1; width < 2 * STREAMS; width = 2 * width) begin
      span = span | (span << width);
    end
    return span;
  endfunction

  // Round robin: the lowest request at or above the pointer wins, else the lowest
  // request, and the pointer then moves just past the winner. It is written out with
  // prefix trees because the 64-way pick is on the critical path. Both passes run as one
  // search over the masked requests followed by all requests, so that no single signal
  // chooses between them, and the pointer takes the bits above the lowest request found.
  assign search = {request, request & pointer_q};
  assign search_below = set_below(search);
  assign search_grant = search & ~search_below;
  assign grant = search_grant[STREAMS-1:0] | search_grant[2*STREAMS-1:STREAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '1;
    end else if (load) begin
      pointer_q <= (search[STREAMS-1:0] != '0) ? search_below[STREAMS-1:0]
                                                : search_below[2*STREAMS-1:STREAMS];
    end
  end

  // Load the output register when it is empty or being taken
  assign load = (request != '0) && (!out_valid_q || egress_msg_ready);

  // Within a stream: admitted, credits, resumed, paused, rejected, then done or error. A
  // resume waits for the paused event to leave, so a waiting resumed event is always the
  // older of the two.
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_kind
    logic ahead_of_rejected;
    assign ahead_of_rejected = admitted_q[stream] || credit_pending[stream] || resumed_q[stream]
                            || paused_q[stream];
    assign kind_admitted[stream] = admitted_q[stream];
    assign kind_credit[stream] = !admitted_q[stream] && credit_pending[stream];
    assign kind_resumed[stream] = !admitted_q[stream] && !credit_pending[stream]
                               && resumed_q[stream];
    assign kind_paused[stream] = !admitted_q[stream] && !credit_pending[stream]
                              && !resumed_q[stream] && paused_q[stream];
    assign kind_rejected[stream] = !ahead_of_rejected && reject_pending[stream];
    assign kind_error[stream] = !ahead_of_rejected && !reject_pending[stream] && error_q[stream];
    assign kind_done[stream] = !ahead_of_rejected && !reject_pending[stream] && !error_q[stream];
  end

  // Build the message of the granted stream straight from the one-hot grant
  always_comb begin
    logic [CREDIT_COUNT_W-1:0] credits;
    credits = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (grant[stream]) begin
        credits |= credits_q[stream];
      end
    end

    next_msg.subtype = RESP_EVENT;
    next_msg.stream = onehot_stream(grant);
    next_msg.has_payload = 1'b0;
    next_msg.payload = '0;
    next_msg.aux = EVENT_DONE;
    if ((grant & kind_admitted) != '0) begin
      next_msg.aux = EVENT_ADMITTED;
    end else if ((grant & kind_credit) != '0) begin
      next_msg.subtype = RESP_CREDIT;
      next_msg.aux = '0;
      next_msg.has_payload = 1'b1;
      next_msg.payload = 32'(credits);
    end else if ((grant & kind_resumed) != '0) begin
      next_msg.aux = EVENT_RESUMED;
    end else if ((grant & kind_paused) != '0) begin
      next_msg.aux = EVENT_PAUSED;
    end else if ((grant & kind_rejected) != '0) begin
      next_msg.aux = EVENT_REJECTED;
    end else if ((grant & kind_error) != '0) begin
      next_msg.aux = EVENT_ERROR;
    end
  end

  // Pending causes per stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= '0;
      done_q <= '0;
      error_q <= '0;
      paused_q <= '0;
      resumed_q <= '0;
      for (int stream = 0; stream < STREAMS; stream++) begin
        credits_q[stream] <= '0;
        rejected_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        logic granted;
        logic credit_in;
        granted = load && grant[stream];
        credit_in = inject_slots_free_valid && (inject_slots_free_stream == STREAM_W'(stream));

        if (inject_setup_valid && (inject_setup_stream == STREAM_W'(stream))) begin
          admitted_q[stream] <= 1'b1;
        end else if (granted && kind_admitted[stream]) begin
          admitted_q[stream] <= 1'b0;
        end

        if (gov_done_valid && (gov_done_stream == STREAM_W'(stream))) begin
          done_q[stream] <= 1'b1;
        end else if (granted && kind_done[stream]) begin
          done_q[stream] <= 1'b0;
        end

        if (gov_error_valid && (gov_error_stream == STREAM_W'(stream))) begin
          error_q[stream] <= 1'b1;
        end else if (granted && kind_error[stream]) begin
          error_q[stream] <= 1'b0;
        end

        if (gov_paused_valid && (gov_paused_stream == STREAM_W'(stream))) begin
          paused_q[stream] <= 1'b1;
        end else if (granted && kind_paused[stream]) begin
          paused_q[stream] <= 1'b0;
        end

        if (inject_resume_valid && (inject_resume_stream == STREAM_W'(stream))) begin
          resumed_q[stream] <= 1'b1;
        end else if (granted && kind_resumed[stream]) begin
          resumed_q[stream] <= 1'b0;
        end

        // Count rejected OPENs, one event each. Past the count's limit an OPEN gets no event.
        rejected_q[stream] <= rejected_q[stream]
                            + REJECT_COUNT_W'(ingress_reject_valid
                                              && (ingress_reject_stream == STREAM_W'(stream))
                                              && (rejected_q[stream] != '1))
                            - REJECT_COUNT_W'(granted && kind_rejected[stream]);

        // Coalesce credits returned while the stream waits for egress
        credits_q[stream] <= ((granted && kind_credit[stream]) ? '0 : credits_q[stream])
                           + CREDIT_COUNT_W'(credit_in);
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_msg_q <= '0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      out_msg_q <= next_msg;
    end else if (egress_msg_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign msg_egress_valid = out_valid_q;
  assign msg_egress_msg = out_msg_q;

  // Follow the message whose last beat waits at the test port. The flags drop a cycle after
  // egress_msg_held, because the flag comes from the bridge and the busy outputs feed long
  // paths in ingress and the governor.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_stream_q <= '0;
      port_in_use_q <= 1'b0;
      port_paused_q <= 1'b0;
    end else if (egress_msg_ready) begin
      port_stream_q <= out_msg_q.stream;
      port_in_use_q <= (out_msg_q.aux != EVENT_REJECTED);
      port_paused_q <= (out_msg_q.subtype == RESP_EVENT) && (out_msg_q.aux == EVENT_PAUSED);
    end else if (!egress_msg_held) begin
      port_in_use_q <= 1'b0;
      port_paused_q <= 1'b0;
    end
  end

  // A stream number stays in use until its last messages have been taken at the port
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_busy
    assign msg_ingress_busy[stream] = admitted_q[stream] || done_q[stream] || error_q[stream]
                                   || credit_pending[stream] || paused_q[stream] || resumed_q[stream]
                                   || (out_valid_q && (out_msg_q.stream == STREAM_W'(stream))
                                       && (out_msg_q.aux != EVENT_REJECTED))
                                   || (port_in_use_q && (port_stream_q == STREAM_W'(stream)));
    assign msg_gov_paused_busy[stream] = paused_q[stream]
                                      || (out_valid_q && (out_msg_q.stream == STREAM_W'(stream))
                                          && (out_msg_q.subtype == RESP_EVENT)
                                          && (out_msg_q.aux == EVENT_PAUSED))
                                      || (port_paused_q && (port_stream_q == STREAM_W'(stream)));
  end

endmodule
