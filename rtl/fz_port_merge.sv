// Port bridge ingress merge and dispatch

module fz_port_merge
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Checked packets from the test port
    input  logic              axi_merge_valid,
    output logic              merge_axi_ready,
    input  logic [FLIT_W-1:0] axi_merge_data,
    input  logic              axi_merge_head,
    input  logic              axi_merge_tail,
    input  logic              axi_merge_stream,

    // Checked packets from the TAP
    input  logic              tap_merge_valid,
    output logic              merge_tap_ready,
    input  logic [FLIT_W-1:0] tap_merge_data,
    input  logic              tap_merge_head,
    input  logic              tap_merge_tail,
    input  logic              tap_merge_stream,

    // Egress room for read responses
    input  logic [$clog2(EGRESS_WORDS+1)-1:0] egress_merge_room,
    output logic                              merge_egress_reserve,
    output logic [                       3:0] merge_egress_reserve_words,

    // Stream commands and scan data
    output logic              bridge_stream_valid,
    input  logic              stream_bridge_ready,
    output logic [FLIT_W-1:0] bridge_stream_data,
    output logic              bridge_stream_head,
    output logic              bridge_stream_tail,

    // Register accesses to the injector
    output logic              bridge_inject_valid,
    input  logic              inject_bridge_ready,
    output logic [FLIT_W-1:0] bridge_inject_data,
    output logic              bridge_inject_head,
    output logic              bridge_inject_tail
);

  localparam int unsigned SOURCE_AXI = 0;
  localparam int unsigned SOURCE_TAP = 1;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned ROOM_W = $clog2(EGRESS_WORDS + 1);
  localparam int unsigned REG_QUEUE_WORDS = 16;
  localparam int unsigned QUEUE_ENTRY_W = FLIT_W + 2;

  logic           [SOURCES-1:0] request;
  logic           [SOURCES-1:0] grant;
  logic                         busy_q;
  logic                         owner_q;
  logic                         to_stream_q;
  logic                         select;

  logic                         select_valid;
  logic           [ FLIT_W-1:0] select_data;
  logic                         select_head;
  logic                         select_tail;
  logic                         select_stream;
  // Only the class and read count of a header are used here
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                   queue_header;
  fz_ucast_addr_t               queue_address;
  fz_reg_field_t                queue_field;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         to_stream;
  logic                         read_head;
  logic                         room_ok;
  logic                         stream_load_ok;
  logic                         inject_load_ok;
  logic                         transfer;

  typedef struct packed {
    logic [FLIT_W-1:0] data;
    logic              head;
    logic              tail;
  } queue_entry_t;

  queue_entry_t                     queue_in;
  logic                             queue_in_ready;
  logic                             queue_load_ok;
  logic                             queue_valid_q;
  queue_entry_t                     queue_entry_q;
  logic                             queue_out_valid;
  logic                             queue_advance;
  logic                             queue_pop;
  logic         [QUEUE_ENTRY_W-1:0] queue_out_bits;
  logic                             queue_head_valid_q;
  queue_entry_t                     queue_head_q;

  logic                             stream_valid_q;
  logic         [       FLIT_W-1:0] stream_data_q;
  logic                             stream_head_q;
  logic                             stream_tail_q;
  logic                             inject_valid_q;
  logic         [       FLIT_W-1:0] inject_data_q;
  logic                             inject_head_q;
  logic                             inject_tail_q;

  // Arbitrate whole packets between the two sources
  assign request[SOURCE_AXI] = !busy_q && axi_merge_valid && axi_merge_head;
  assign request[SOURCE_TAP] = !busy_q && tap_merge_valid && tap_merge_head;

  fz_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(transfer && !busy_q),
      .grant  (grant)
  );

  assign select = busy_q ? owner_q : grant[SOURCE_TAP];

  always_comb begin
    if (select) begin
      select_valid  = busy_q ? tap_merge_valid : request[SOURCE_TAP];
      select_data   = tap_merge_data;
      select_head   = tap_merge_head;
      select_tail   = tap_merge_tail;
      select_stream = tap_merge_stream;
    end else begin
      select_valid  = busy_q ? axi_merge_valid : request[SOURCE_AXI];
      select_data   = axi_merge_data;
      select_head   = axi_merge_head;
      select_tail   = axi_merge_tail;
      select_stream = axi_merge_stream;
    end
  end

  // Route by class. Register packets queue in order behind the merge, so a
  // read that waits there for egress room never holds stream data.
  assign to_stream = select_head ? select_stream : to_stream_q;

  assign stream_load_ok = !stream_valid_q || stream_bridge_ready;
  assign transfer = select_valid && (to_stream ? stream_load_ok : queue_load_ok);

  assign merge_axi_ready = transfer && !select;
  assign merge_tap_ready = transfer && select;

  // Hold the owner until the tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      owner_q <= 1'b0;
      to_stream_q <= 1'b0;
    end else if (transfer) begin
      busy_q <= !select_tail;
      owner_q <= select;
      to_stream_q <= to_stream;
    end
  end

  // Stream output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= 1'b0;
    end else if (stream_load_ok) begin
      stream_valid_q <= transfer && to_stream;
    end
  end

  // Load the word whenever the register is free, as its valid bit tells whether it holds one
  always_ff @(posedge clk) begin
    if (stream_load_ok) begin
      stream_data_q <= select_data;
      stream_head_q <= select_head;
      stream_tail_q <= select_tail;
    end
  end

  // Register packet queue, behind a register of its own so that the choice of
  // source does not reach the queue's write enables
  assign queue_in.data = select_data;
  assign queue_in.head = select_head;
  assign queue_in.tail = select_tail;
  assign queue_load_ok = !queue_valid_q || queue_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= 1'b0;
    end else if (queue_load_ok) begin
      queue_valid_q <= transfer && !to_stream;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_load_ok) begin
      queue_entry_q <= queue_in;
    end
  end

  fz_fifo #(
      .WIDTH(QUEUE_ENTRY_W),
      .DEPTH(REG_QUEUE_WORDS)
  ) u_reg_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_valid_q),
      .in_ready (queue_in_ready),
      .in_data  (queue_entry_q),
      .out_valid(queue_out_valid),
      .out_ready(queue_advance),
      .out_data (queue_out_bits),
      .count    ()
  );

  // Hold the oldest word in a register of its own, so that the reservation
  // below starts from a flop and not from the queue's read multiplexer
  assign queue_advance = queue_out_valid && (!queue_head_valid_q || queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_valid_q <= 1'b0;
    end else if (!queue_head_valid_q || queue_pop) begin
      queue_head_valid_q <= queue_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!queue_head_valid_q || queue_pop) begin
      queue_head_q <= queue_entry_t'(queue_out_bits);
    end
  end

  // A read leaves the queue once room for its response, the header and
  // count + 1 words, is reserved
  assign queue_header = fz_header_t'(queue_head_q.data);
  assign queue_address = fz_ucast_addr_t'(queue_header.addressing);
  assign queue_field = fz_reg_field_t'(queue_address.field);
  assign read_head = queue_head_q.head && (queue_header.pkt_class == CLASS_UC_READ);
  assign merge_egress_reserve_words = {1'b0, queue_field.count} + 4'd2;
  assign room_ok = !read_head || (egress_merge_room >= ROOM_W'(merge_egress_reserve_words));

  assign inject_load_ok = !inject_valid_q || inject_bridge_ready;
  assign queue_pop = queue_head_valid_q && room_ok && inject_load_ok;
  assign merge_egress_reserve = queue_pop && read_head;

  // Injector output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_valid_q <= 1'b0;
    end else if (inject_load_ok) begin
      inject_valid_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      inject_data_q <= queue_head_q.data;
      inject_head_q <= queue_head_q.head;
      inject_tail_q <= queue_head_q.tail;
    end
  end

  assign bridge_stream_valid = stream_valid_q;
  assign bridge_stream_data  = stream_data_q;
  assign bridge_stream_head  = stream_head_q;
  assign bridge_stream_tail  = stream_tail_q;
  assign bridge_inject_valid = inject_valid_q;
  assign bridge_inject_data  = inject_data_q;
  assign bridge_inject_head  = inject_head_q;
  assign bridge_inject_tail  = inject_tail_q;

endmodule
