// Stream injection scheduler

module fz_stream_sched
  import fz_pkg::*;
#(
  localparam int unsigned DESC_W = 1 + 4 + STREAM_W + 2 + 3
) (
  input  logic                        clk,
  input  logic                        rst_n,

  // Stream life
  input  logic                        ingress_open_valid,
  input  logic [STREAM_W-1:0]         ingress_open_stream,
  input  logic                        gov_stream_admit_valid,
  input  logic [STREAM_W-1:0]         gov_stream_admit_stream,
  input  logic                        gov_stream_abort_valid,
  input  logic [STREAM_W-1:0]         gov_stream_abort_stream,
  input  logic                        gov_stream_release_valid,
  input  logic [STREAM_W-1:0]         gov_stream_release_stream,
  input  logic                        gov_stream_pause_valid,
  input  logic [STREAM_W-1:0]         gov_stream_pause_stream,
  input  logic                        gov_stream_resume_valid,
  input  logic [STREAM_W-1:0]         gov_stream_resume_stream,
  input  logic [STREAMS-1:0]          table_closed,
  input  logic [STREAMS-1:0]          table_mbist,

  // Buffered packets
  input  logic [STREAMS-1:0]          slots_ready,
  input  logic [STREAMS-1:0]          slots_empty,
  input  logic [STREAMS-1:0][1:0]     slots_head_slot,
  input  logic [STREAMS-1:0][2:0]     slots_head_length,
  input  logic [STREAMS-1:0]          pace_sched_ok,

  // Picks
  output logic [STREAMS-1:0]          sched_slots_grant,
  output logic [STREAMS-1:0]          sched_pace_start,
  output logic [STREAMS-1:0]          sched_pace_add,
  output logic [2:0]                  sched_pace_add_words,

  // Packet descriptors to the injector
  output logic                        sched_inject_valid,
  input  logic                        inject_sched_ready,
  output logic [DESC_W-1:0]           sched_inject_desc,

  // End marker sent, for the state word
  output logic [STREAMS-1:0]          sched_end_sent,

  // Abort marker whose header is not built yet, which holds the stream number
  output logic [STREAMS-1:0]          sched_abort_pending
);

  localparam int unsigned DESC_DEPTH = 2;

  typedef struct packed {
    logic                is_data;
    fz_marker_e          marker;
    logic [STREAM_W-1:0] stream;
    logic [1:0]          slot;
    logic [2:0]          words;
  } desc_t;

  logic [STREAMS-1:0]  admitted_q;
  logic [STREAMS-1:0]  setup_sent_q;
  logic [STREAMS-1:0]  end_sent_q;
  logic [STREAMS-1:0]  abort_wanted_q;
  logic [STREAMS-1:0]  abort_queued_q;
  logic [STREAMS-1:0]  pausing_q;
  logic [STREAMS-1:0]  pause_sent_q;
  logic [STREAMS-1:0]  resume_wanted_q;
  logic [STREAMS-1:0]  pause_request;
  logic [STREAMS-1:0]  resume_request;
  logic [STREAMS-1:0]  flowing;
  logic [STREAMS-1:0]  setup_request;
  logic [STREAMS-1:0]  data_request;
  logic [STREAMS-1:0]  end_request;
  logic [STREAMS-1:0]  abort_request;
  logic [STREAMS-1:0]  request;
  logic                abort_first;
  logic [STREAMS-1:0]  arb_request;
  logic [STREAMS-1:0]  pointer_q;
  logic [2*STREAMS-1:0] search;
  logic [2*STREAMS-1:0] search_below;
  logic [2*STREAMS-1:0] search_grant;
  logic [STREAMS-1:0]  grant;
  logic [STREAMS-1:0]  kind_setup;
  logic [STREAMS-1:0]  kind_resume;
  logic [STREAMS-1:0]  kind_pause;
  logic [STREAMS-1:0]  kind_data;
  logic [STREAMS-1:0]  kind_end;
  logic [STREAMS-1:0]  kind_abort;
  logic [STREAMS-1:0]  picked;
  logic [STREAM_W-1:0] grant_stream;
  logic                pick;
  logic                desc_ready;
  desc_t               desc;
  desc_t               queue_desc;
  logic                abort_taken;
  logic                unused_queue_desc;

  // Requests from registered state. A pausing stream sends nothing after its pause marker,
  // and a resumed stream sends its resume marker before anything else.
  assign flowing = admitted_q & setup_sent_q & ~pausing_q & ~resume_wanted_q;
  assign setup_request = admitted_q & ~setup_sent_q;
  assign data_request = flowing & slots_ready & pace_sched_ok;
  assign end_request = flowing & table_closed & slots_empty & ~end_sent_q;
  assign pause_request = pausing_q & setup_sent_q & ~pause_sent_q & ~abort_wanted_q
                       & (table_mbist | ~end_sent_q);
  assign resume_request = resume_wanted_q & setup_sent_q;
  assign abort_request = abort_wanted_q & (setup_sent_q | ~admitted_q);
  assign request = setup_request | data_request | end_request | pause_request | resume_request
                 | abort_request;

  // Offer only the streams with an abort marker to send while there are any. A node does not
  // check the stream of a marker, so the abort of a released stream must reach its tiles
  // ahead of the setup marker of any stream admitted onto them later.
  assign abort_first = (abort_request != '0);
  assign arb_request = abort_first ? abort_request : request;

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
  assign search = {arb_request, arb_request & pointer_q};
  assign search_below = set_below(search);
  assign search_grant = search & ~search_below;
  assign grant = search_grant[STREAMS-1:0] | search_grant[2*STREAMS-1:STREAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '1;
    end else if (pick) begin
      pointer_q <= (search[STREAMS-1:0] != '0) ? search_below[STREAMS-1:0]
                                                : search_below[2*STREAMS-1:STREAMS];
    end
  end

  assign pick = (request != '0) && desc_ready;

  // Packet kind of each stream, in the order setup, resume, pause, data, end, abort
  assign kind_setup = setup_request;
  assign kind_resume = ~setup_request & resume_request;
  assign kind_pause = ~setup_request & ~resume_request & pause_request;
  assign kind_data = ~setup_request & ~resume_request & ~pause_request & data_request;
  assign kind_end = ~setup_request & ~resume_request & ~pause_request & ~data_request
                  & end_request;
  assign kind_abort = ~setup_request & ~resume_request & ~pause_request & ~data_request
                    & ~end_request;
  assign picked = pick ? grant : '0;

  // Pick the packet kind of the winner from the one-hot grant
  always_comb begin
    desc.is_data = 1'b0;
    desc.marker = MARKER_NONE;
    desc.stream = onehot_stream(grant);
    desc.slot = '0;
    desc.words = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (grant[stream]) begin
        desc.slot |= slots_head_slot[stream];
        desc.words |= slots_head_length[stream];
      end
    end
    if ((grant & kind_setup) != '0) begin
      desc.marker = MARKER_SETUP;
    end else if ((grant & kind_resume) != '0) begin
      desc.marker = MARKER_RESUME;
    end else if ((grant & kind_pause) != '0) begin
      desc.marker = MARKER_PAUSE;
    end else if ((grant & kind_data) != '0) begin
      desc.is_data = 1'b1;
    end else if ((grant & kind_end) != '0) begin
      desc.marker = MARKER_END;
    end else begin
      desc.marker = MARKER_ABORT;
    end
  end
  assign grant_stream = desc.stream;

  // Descriptor queue
  fz_fifo #(
    .WIDTH(DESC_W),
    .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (pick),
    .in_ready (desc_ready),
    .in_data  (desc),
    .out_valid(sched_inject_valid),
    .out_ready(inject_sched_ready),
    .out_data (sched_inject_desc),
    .count    ()
  );

  assign sched_slots_grant = picked & kind_data;
  assign sched_pace_start = picked & kind_setup;
  assign sched_pace_add = picked & kind_data;
  assign sched_pace_add_words = desc.words;

  // Abort descriptor taken by the injector, which reads the stream table for its header
  assign queue_desc = desc_t'(sched_inject_desc);
  assign abort_taken = sched_inject_valid && inject_sched_ready && !queue_desc.is_data
                    && (queue_desc.marker == MARKER_ABORT);
  assign unused_queue_desc = ^{queue_desc.slot, queue_desc.words};

  // Marker flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= '0;
      setup_sent_q <= '0;
      end_sent_q <= '0;
      abort_wanted_q <= '0;
      abort_queued_q <= '0;
      pausing_q <= '0;
      pause_sent_q <= '0;
      resume_wanted_q <= '0;
    end else begin
      if (ingress_open_valid) begin
        admitted_q[ingress_open_stream] <= 1'b0;
        setup_sent_q[ingress_open_stream] <= 1'b0;
        end_sent_q[ingress_open_stream] <= 1'b0;
        abort_wanted_q[ingress_open_stream] <= 1'b0;
        pausing_q[ingress_open_stream] <= 1'b0;
        pause_sent_q[ingress_open_stream] <= 1'b0;
        resume_wanted_q[ingress_open_stream] <= 1'b0;
      end
      if (gov_stream_pause_valid) begin
        pausing_q[gov_stream_pause_stream] <= 1'b1;
      end
      if (gov_stream_resume_valid) begin
        pausing_q[gov_stream_resume_stream] <= 1'b0;
        pause_sent_q[gov_stream_resume_stream] <= 1'b0;
        resume_wanted_q[gov_stream_resume_stream] <= 1'b1;
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (picked[stream] && kind_pause[stream]) begin
          pause_sent_q[stream] <= 1'b1;
        end
        if (picked[stream] && kind_resume[stream]) begin
          resume_wanted_q[stream] <= 1'b0;
        end
      end
      // Keep a wanted abort through the release. A write of 0 to the state word can release
      // the stream before its abort marker has left, and the nodes must still be stopped.
      if (gov_stream_release_valid) begin
        admitted_q[gov_stream_release_stream] <= 1'b0;
        pausing_q[gov_stream_release_stream] <= 1'b0;
        resume_wanted_q[gov_stream_release_stream] <= 1'b0;
      end
      if (gov_stream_admit_valid) begin
        admitted_q[gov_stream_admit_stream] <= 1'b1;
      end
      if (gov_stream_abort_valid) begin
        abort_wanted_q[gov_stream_abort_stream] <= 1'b1;
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (picked[stream] && kind_setup[stream]) begin
          setup_sent_q[stream] <= 1'b1;
        end
        if (picked[stream] && kind_end[stream]) begin
          end_sent_q[stream] <= 1'b1;
        end
        if (picked[stream] && kind_abort[stream]) begin
          abort_wanted_q[stream] <= 1'b0;
        end
      end

      // Hold the number until the abort header is built. An OPEN accepted earlier would
      // rewrite the rectangle that the header is built from.
      if (abort_taken) begin
        abort_queued_q[queue_desc.stream] <= 1'b0;
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (picked[stream] && kind_abort[stream]) begin
          abort_queued_q[stream] <= 1'b1;
        end
      end
    end
  end

  assign sched_end_sent = end_sent_q;
  assign sched_abort_pending = abort_wanted_q | abort_queued_q;

endmodule
