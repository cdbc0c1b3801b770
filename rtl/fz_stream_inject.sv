// Stream packet assembly for injection

module fz_stream_inject
  import fz_pkg::*;
#(
  localparam int unsigned DESC_W = 1 + 4 + STREAM_W + 2 + 3,
  localparam int unsigned ROW_W = 10,
  localparam int unsigned QUEUE_COUNT_W = 4
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Stream opened
  input  logic                           ingress_open_valid,
  input  logic [STREAM_W-1:0]            ingress_open_stream,

  // Packet descriptors
  input  logic                           sched_inject_valid,
  output logic                           inject_sched_ready,
  input  logic [DESC_W-1:0]              sched_inject_desc,

  // Stream table
  input  fz_mcast_addr_t [STREAMS-1:0]   table_addr,
  input  fz_stream_word0_t [STREAMS-1:0] table_word0,
  input  fz_stream_word1_t [STREAMS-1:0] table_word1,

  // Buffer reads
  input  logic                           buffer_read_phase,
  output logic                           inject_buffer_read,
  output logic [ROW_W-1:0]               inject_buffer_row,
  input  logic [2*FLIT_W-1:0]            buffer_inject_data,

  // Slot read out, its credit goes back to the tester
  output logic                           inject_slots_free_valid,
  output logic [STREAM_W-1:0]            inject_slots_free_stream,

  // Setup and resume markers gone onto the link, end marker started
  output logic                           inject_setup_valid,
  output logic [STREAM_W-1:0]            inject_setup_stream,
  output logic                           inject_resume_valid,
  output logic [STREAM_W-1:0]            inject_resume_stream,
  output logic                           inject_end_valid,
  output logic [STREAM_W-1:0]            inject_end_stream,

  // Assembled flits to the link
  output logic                           inject_link_valid,
  input  logic                           link_inject_ready,
  output logic                           inject_link_head,
  output logic                           inject_link_tail,
  output logic [FLIT_W-1:0]              inject_link_data,
  output logic [QUEUE_COUNT_W-1:0]       inject_queue_count,

  // Injection counters
  input  logic [STREAM_W-1:0]            stats_stream,
  output logic [31:0]                    inject_stats_packets,
  output logic [31:0]                    inject_stats_flits
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = 3;
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);

  typedef struct packed {
    logic                is_data;
    fz_marker_e          marker;
    logic [STREAM_W-1:0] stream;
    logic [1:0]          slot;
    logic [2:0]          words;
  } desc_t;

  typedef struct packed {
    logic                setup_tail;
    logic                resume_tail;
    logic [STREAM_W-1:0] stream;
    logic                head;
    logic                tail;
    logic [FLIT_W-1:0]   data;
  } queue_flit_t;

  desc_t                     desc;
  fz_header_t                start_header;
  fz_stream_word0_t          start_word0;
  logic                      start;

  logic                      busy_q;
  logic                      setup_tail_q;
  logic [STREAM_W-1:0]       stream_q;
  logic [1:0]                slot_q;
  logic [2:0]                words_q;
  logic [1:0]                pair_q;
  logic                      return_q;
  logic [1:0]                return_count_q;
  logic                      return_last_q;
  logic [2:0]                words_left;
  logic                      read_last;
  logic [STREAM_W-1:0]       read_stream;
  logic [1:0]                read_slot;
  logic [1:0]                read_pair;
  logic                      read_wanted;
  logic                      read_room;
  logic [QUEUE_COUNT_W-1:0]  return_count;

  queue_flit_t               queue_q [QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0]    queue_write_q;
  logic [QUEUE_PTR_W-1:0]    queue_read_q;
  logic [QUEUE_COUNT_W-1:0]  queue_count_q;
  logic [1:0]                push_count;
  queue_flit_t               push_flit [2];
  logic                      pop;

  logic [31:0]               packets_q [STREAMS];
  logic [31:0]               flits_q [STREAMS];

  assign desc = desc_t'(sched_inject_desc);
  assign return_count = return_q ? QUEUE_COUNT_W'(return_count_q) : '0;

  // Start a packet once the previous one has fully returned from the banks
  assign start = sched_inject_valid && !busy_q && !return_q
              && (queue_count_q <= QUEUE_FULL - QUEUE_COUNT_W'(2));
  assign inject_sched_ready = start;

  // Header and first word of the new packet
  always_comb begin
    start_header.pkt_class = desc.is_data ? CLASS_SCAN : CLASS_STREAM;
    start_header.length = desc.is_data ? desc.words
                        : (desc.marker == MARKER_SETUP) ? 3'(SETUP_PAYLOAD) : 3'd1;
    start_header.addressing = table_addr[desc.stream];
    start_header.stream = desc.stream;
    start_word0 = table_word0[desc.stream];
    start_word0.kind = desc.marker;
  end

  // Pair reads in the read cycles, with room kept for what is already on its way. The
  // first read of a packet goes out with its header so back-to-back packets leave no gap.
  assign read_stream = start ? desc.stream : stream_q;
  assign read_slot = start ? desc.slot : slot_q;
  assign read_pair = start ? 2'd0 : pair_q;
  assign words_left = (start ? desc.words : words_q) - {read_pair, 1'b0};
  assign read_last = (words_left <= 3'd2);
  assign read_wanted = start ? (desc.is_data && (desc.words != 3'd0)) : (busy_q && !setup_tail_q);
  assign read_room = (queue_count_q + return_count + QUEUE_COUNT_W'(start)
                      <= QUEUE_FULL - QUEUE_COUNT_W'(2));
  assign inject_buffer_read = read_wanted && buffer_read_phase && read_room;
  assign inject_buffer_row = {read_stream, read_slot, read_pair};

  // Flits pushed this cycle
  always_comb begin
    push_count = 2'd0;
    push_flit[0] = '0;
    push_flit[1] = '0;
    if (return_q) begin
      push_count = return_count_q;
      push_flit[0].data = buffer_inject_data[FLIT_W-1:0];
      push_flit[0].tail = return_last_q && (return_count_q == 2'd1);
      push_flit[1].data = buffer_inject_data[2*FLIT_W-1:FLIT_W];
      push_flit[1].tail = return_last_q;
    end else if (start) begin
      push_flit[0].head = 1'b1;
      push_flit[0].data = start_header;
      if (desc.is_data) begin
        push_count = 2'd1;
        push_flit[0].tail = (desc.words == 3'd0);
      end else begin
        push_count = 2'd2;
        push_flit[1].data = start_word0;
        push_flit[1].tail = (desc.marker != MARKER_SETUP);
        push_flit[1].resume_tail = (desc.marker == MARKER_RESUME);
        push_flit[1].stream = desc.stream;
      end
    end else if (setup_tail_q && (queue_count_q != QUEUE_FULL)) begin
      push_count = 2'd1;
      push_flit[0].data = table_word1[stream_q];
      push_flit[0].tail = 1'b1;
      push_flit[0].setup_tail = 1'b1;
      push_flit[0].stream = stream_q;
    end
  end

  // Packet in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      setup_tail_q <= 1'b0;
      stream_q <= '0;
      slot_q <= '0;
      words_q <= '0;
      pair_q <= '0;
      return_q <= 1'b0;
      return_count_q <= '0;
      return_last_q <= 1'b0;
    end else begin
      return_q <= inject_buffer_read;
      return_count_q <= read_last ? 2'(words_left) : 2'd2;
      return_last_q <= read_last;
      if (start) begin
        stream_q <= desc.stream;
        slot_q <= desc.slot;
        words_q <= desc.words;
        pair_q <= inject_buffer_read ? 2'd1 : 2'd0;
        busy_q <= desc.is_data ? ((desc.words != 3'd0) && !(inject_buffer_read && read_last))
                               : (desc.marker == MARKER_SETUP);
        setup_tail_q <= !desc.is_data && (desc.marker == MARKER_SETUP);
      end else if (setup_tail_q && (push_count != 2'd0) && !return_q) begin
        busy_q <= 1'b0;
        setup_tail_q <= 1'b0;
      end else if (inject_buffer_read) begin
        pair_q <= pair_q + 1'b1;
        busy_q <= !read_last;
      end
    end
  end

  // Slot release and marker events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_slots_free_valid <= 1'b0;
      inject_slots_free_stream <= '0;
      inject_setup_valid <= 1'b0;
      inject_setup_stream <= '0;
      inject_resume_valid <= 1'b0;
      inject_resume_stream <= '0;
      inject_end_valid <= 1'b0;
      inject_end_stream <= '0;
    end else begin
      inject_slots_free_valid <= (start && desc.is_data && (desc.words == 3'd0))
                              || (inject_buffer_read && read_last);
      inject_slots_free_stream <= start ? desc.stream : stream_q;
      inject_setup_valid <= pop && queue_q[queue_read_q].setup_tail;
      inject_setup_stream <= queue_q[queue_read_q].stream;
      inject_resume_valid <= pop && queue_q[queue_read_q].resume_tail;
      inject_resume_stream <= queue_q[queue_read_q].stream;
      inject_end_valid <= start && !desc.is_data && (desc.marker == MARKER_END);
      inject_end_stream <= desc.stream;
    end
  end

  // Output queue, two pushes and one pop per cycle
  assign pop = inject_link_valid && link_inject_ready;

  always_ff @(posedge clk) begin
    if (push_count != 2'd0) begin
      queue_q[queue_write_q] <= push_flit[0];
    end
    if (push_count == 2'd2) begin
      queue_q[queue_write_q + 1'b1] <= push_flit[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q <= '0;
      queue_count_q <= '0;
    end else begin
      queue_write_q <= queue_write_q + QUEUE_PTR_W'(push_count);
      queue_read_q <= queue_read_q + QUEUE_PTR_W'(pop);
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(push_count) - QUEUE_COUNT_W'(pop);
    end
  end

  assign inject_link_valid = (queue_count_q != '0);
  assign inject_link_head = queue_q[queue_read_q].head;
  assign inject_link_tail = queue_q[queue_read_q].tail;
  assign inject_link_data = queue_q[queue_read_q].data;
  assign inject_queue_count = queue_count_q;

  // Injection counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        packets_q[stream] <= '0;
        flits_q[stream] <= '0;
      end
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (ingress_open_valid && (ingress_open_stream == STREAM_W'(stream))) begin
          packets_q[stream] <= '0;
          flits_q[stream] <= '0;
        end else if (start && desc.is_data && (desc.stream == STREAM_W'(stream))) begin
          packets_q[stream] <= packets_q[stream] + 32'd1;
          flits_q[stream] <= flits_q[stream] + 32'(desc.words) + 32'd1;
        end
      end
    end
  end

  assign inject_stats_packets = packets_q[stats_stream];
  assign inject_stats_flits = flits_q[stats_stream];

endmodule
