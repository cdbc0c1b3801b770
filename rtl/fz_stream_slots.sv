// Stream buffer slot bookkeeping

module fz_stream_slots
  import fz_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,

  // Stream opened
  input  logic                        ingress_open_valid,
  input  logic [STREAM_W-1:0]         ingress_open_stream,

  // Slot taken by an arriving data packet
  input  logic                        ingress_slots_alloc_valid,
  input  logic [STREAM_W-1:0]         ingress_slots_alloc_stream,
  input  logic [2:0]                  ingress_slots_alloc_length,

  // Packet completely written
  input  logic                        buffer_slots_complete_valid,
  input  logic [STREAM_W-1:0]         buffer_slots_complete_stream,

  // Packet picked by the scheduler
  input  logic [STREAMS-1:0]          sched_slots_grant,

  // Slot read out by the injector
  input  logic                        inject_slots_free_valid,
  input  logic [STREAM_W-1:0]         inject_slots_free_stream,

  // Per-stream view
  output logic [STREAMS-1:0]          slots_room,
  output logic [STREAMS-1:0][1:0]     slots_write_slot,
  output logic [STREAMS-1:0]          slots_ready,
  output logic [STREAMS-1:0]          slots_empty,
  output logic [STREAMS-1:0][1:0]     slots_head_slot,
  output logic [STREAMS-1:0][2:0]     slots_head_length,
  output logic [STREAMS-1:0][2:0]     slots_used
);

  localparam int unsigned COUNT_W = 3;
  localparam logic [COUNT_W-1:0] SLOTS = COUNT_W'(STREAM_START_CREDITS);

  logic [1:0]         write_slot_q [STREAMS];
  logic [1:0]         read_slot_q [STREAMS];
  logic [COUNT_W-1:0] used_q [STREAMS];
  logic [COUNT_W-1:0] ready_q [STREAMS];
  logic [2:0]         length_q [STREAMS][STREAM_START_CREDITS];

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic open;
    logic alloc;
    logic complete;
    logic grant;
    logic free;
    logic [COUNT_W-1:0] ready_kept;
    logic [COUNT_W-1:0] ready_granted;

    assign open = ingress_open_valid && (ingress_open_stream == STREAM_W'(stream));
    assign alloc = ingress_slots_alloc_valid && (ingress_slots_alloc_stream == STREAM_W'(stream));
    assign complete = buffer_slots_complete_valid
                   && (buffer_slots_complete_stream == STREAM_W'(stream));
    assign grant = sched_slots_grant[stream];
    assign free = inject_slots_free_valid && (inject_slots_free_stream == STREAM_W'(stream));

    // Ready count with and without a grant. The grant comes late from the
    // scheduler, so it only selects between the two.
    assign ready_kept = complete ? ready_q[stream] + 1'b1 : ready_q[stream];
    assign ready_granted = complete ? ready_q[stream] : ready_q[stream] - 1'b1;

    // Pointers and counts
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_slot_q[stream] <= '0;
        read_slot_q[stream] <= '0;
        used_q[stream] <= '0;
        ready_q[stream] <= '0;
      end else if (open) begin
        write_slot_q[stream] <= '0;
        read_slot_q[stream] <= '0;
        used_q[stream] <= '0;
        ready_q[stream] <= '0;
      end else begin
        if (alloc) begin
          write_slot_q[stream] <= write_slot_q[stream] + 1'b1;
        end
        if (grant) begin
          read_slot_q[stream] <= read_slot_q[stream] + 1'b1;
        end
        if (alloc != free) begin
          used_q[stream] <= alloc ? used_q[stream] + 1'b1 : used_q[stream] - 1'b1;
        end
        ready_q[stream] <= grant ? ready_granted : ready_kept;
      end
    end

    // Packet lengths
    always_ff @(posedge clk) begin
      if (alloc) begin
        length_q[stream][write_slot_q[stream]] <= ingress_slots_alloc_length;
      end
    end

    assign slots_room[stream] = (used_q[stream] != SLOTS);
    assign slots_write_slot[stream] = write_slot_q[stream];
    assign slots_ready[stream] = (ready_q[stream] != '0);
    assign slots_empty[stream] = (used_q[stream] == '0);
    assign slots_head_slot[stream] = read_slot_q[stream];
    assign slots_head_length[stream] = length_q[stream][read_slot_q[stream]];
    assign slots_used[stream] = used_q[stream];
  end

endmodule
