// Port bridge egress buffer and packer

module fz_port_egress
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Test port egress
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [FLIT_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,

    // Response packets from the sink
    input  logic                              sink_egress_valid,
    input  logic [                FLIT_W-1:0] sink_egress_data,
    input  logic                              sink_egress_last,
    input  logic                              sink_egress_reserved,
    output logic [$clog2(EGRESS_WORDS+1)-1:0] egress_sink_free,

    // Controller messages
    input  logic           msg_egress_valid,
    output logic           egress_msg_ready,
    input  fz_egress_msg_t msg_egress_msg,
    output logic           egress_msg_held,

    // Room reserved for read responses
    input  logic                              merge_egress_reserve,
    input  logic [                       3:0] merge_egress_reserve_words,
    output logic [$clog2(EGRESS_WORDS+1)-1:0] egress_merge_room,

    // Late read data dropped, one pulse a packet
    output logic egress_regs_drop
);

  localparam int unsigned PTR_W = $clog2(EGRESS_WORDS);
  localparam int unsigned COUNT_W = $clog2(EGRESS_WORDS + 1);
  localparam int unsigned SOURCE_BUFFER = 0;
  localparam int unsigned SOURCE_MSG = 1;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned TIMER_W = $clog2(READ_TIMEOUT_CYCLES + 1);

  typedef enum logic [1:0] {
    OUT_BOUNDARY = 2'd0,
    OUT_BUFFER   = 2'd1,
    OUT_PAYLOAD  = 2'd2
  } out_state_e;

  logic           [ FLIT_W-1:0] buffer_data_q    [EGRESS_WORDS];
  logic                         buffer_last_q    [EGRESS_WORDS];
  logic           [  PTR_W-1:0] write_ptr_q;
  logic           [  PTR_W-1:0] read_ptr_q;
  logic           [COUNT_W-1:0] stored_q;
  logic           [COUNT_W-1:0] allocated_q;
  logic           [COUNT_W-1:0] free_q;
  logic           [COUNT_W-1:0] reserved_q;
  logic           [COUNT_W-1:0] packets_q;
  logic                         sink_at_head_q;
  logic                         sink_drop_q;
  logic                         late_drop_q;
  logic           [COUNT_W-1:0] outstanding_q;
  logic           [TIMER_W-1:0] read_timer_q;
  logic                         read_expired;
  logic                         sink_short;
  logic                         sink_head_drop;
  logic                         sink_keep;

  out_state_e                   out_state_q;
  logic                         out_valid_q;
  logic           [ FLIT_W-1:0] out_data_q;
  logic                         out_last_q;
  logic                         out_msg_q;

  logic                         sink_write;
  logic                         sink_head;
  // Only the length of a sink header is used here
  /* verilator lint_off UNUSEDSIGNAL */
  fz_header_t                   sink_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [COUNT_W-1:0] sink_words;
  logic           [COUNT_W-1:0] sink_claim;
  logic           [COUNT_W-1:0] sink_release;
  logic           [COUNT_W-1:0] free_words;
  logic                         buffer_read;
  logic                         buffer_read_last;

  logic           [SOURCES-1:0] request;
  logic           [SOURCES-1:0] grant;
  logic                         out_load;
  logic                         out_start;
  out_state_e                   out_state_next;
  logic                         load_enable;
  logic           [ FLIT_W-1:0] load_data;
  logic                         load_last;
  fz_header_t                   msg_header;
  fz_ucast_addr_t               msg_address;

  // Sink side, a whole packet is claimed at its head. Read data that comes
  // after its reservation was given back takes free room, or is dropped
  // whole when there is none.
  assign sink_head = sink_egress_valid && sink_at_head_q;
  assign sink_header = fz_header_t'(sink_egress_data);
  assign sink_words = COUNT_W'(sink_header.length) + 1'b1;
  assign sink_short = sink_egress_reserved && (reserved_q < sink_words);
  assign sink_head_drop = sink_head && sink_short && (free_words < (sink_words - reserved_q));
  assign sink_keep = sink_at_head_q ? !sink_head_drop : !sink_drop_q;
  assign sink_write = sink_egress_valid && sink_keep && (stored_q != COUNT_W'(EGRESS_WORDS));
  assign sink_claim = (sink_head && !sink_egress_reserved) ? sink_words : '0;
  assign sink_release = !(sink_head && sink_egress_reserved && !sink_head_drop) ? '0 :
                        sink_short ? reserved_q : sink_words;

  assign free_words = free_q;
  assign egress_sink_free = free_words;

  // A reservation must also leave room for a packet the sink starts now
  assign egress_merge_room = (free_words >= sink_claim) ? free_words - sink_claim : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_at_head_q <= 1'b1;
      sink_drop_q <= 1'b0;
    end else if (sink_egress_valid) begin
      sink_at_head_q <= sink_egress_last;
      if (sink_at_head_q) begin
        sink_drop_q <= sink_head_drop;
      end
    end
  end

  // Pulse a cycle after the dropped head, as the sink's own drop pulse does.
  // The two then never fall in one cycle and can share one counter input.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_drop_q <= 1'b0;
    end else begin
      late_drop_q <= sink_head_drop;
    end
  end

  assign egress_regs_drop = late_drop_q;

  // Give back every reservation when no reserved read data has arrived for
  // READ_TIMEOUT_CYCLES while reads are outstanding
  assign read_expired = (outstanding_q != '0) && (read_timer_q == TIMER_W'(READ_TIMEOUT_CYCLES)) &&
                        !(sink_head && sink_egress_reserved);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      read_timer_q  <= '0;
    end else begin
      if (read_expired) begin
        outstanding_q <= COUNT_W'(merge_egress_reserve);
      end else begin
        outstanding_q <= outstanding_q + COUNT_W'(merge_egress_reserve) -
            COUNT_W'(sink_head && sink_egress_reserved && (outstanding_q != '0));
      end
      if ((outstanding_q == '0) || (sink_head && sink_egress_reserved) || read_expired) begin
        read_timer_q <= '0;
      end else begin
        read_timer_q <= read_timer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (sink_write) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  // Write the sink's word into the next free slot whenever there is one. Only the pointer
  // waits for the decision to keep the word, so that decision drives few loads.
  always_ff @(posedge clk) begin
    if (stored_q != COUNT_W'(EGRESS_WORDS)) begin
      buffer_data_q[write_ptr_q] <= sink_egress_data;
      buffer_last_q[write_ptr_q] <= sink_egress_last;
    end
  end

  // Keep the word counts. The free count has a register of its own, which
  // moves by the same amounts the other way, so that the sink reads it without
  // a subtraction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
      allocated_q <= '0;
      free_q <= COUNT_W'(EGRESS_WORDS);
      reserved_q <= '0;
      packets_q <= '0;
    end else begin
      stored_q <= stored_q + COUNT_W'(sink_write) - COUNT_W'(buffer_read);
      allocated_q <= allocated_q
                     + ((sink_head && !sink_head_drop) ? sink_words : '0)
                     - sink_release
                     + (merge_egress_reserve ? COUNT_W'(merge_egress_reserve_words) : '0)
                     - (read_expired ? reserved_q : '0)
                     - COUNT_W'(buffer_read);
      free_q <= free_q
                - ((sink_head && !sink_head_drop) ? sink_words : '0)
                + sink_release
                - (merge_egress_reserve ? COUNT_W'(merge_egress_reserve_words) : '0)
                + (read_expired ? reserved_q : '0)
                + COUNT_W'(buffer_read);
      reserved_q <= (read_expired ? '0 : reserved_q - sink_release)
                    + (merge_egress_reserve ? COUNT_W'(merge_egress_reserve_words) : '0);
      packets_q <= packets_q
                   + COUNT_W'(sink_write && sink_egress_last)
                   - COUNT_W'(buffer_read_last);
    end
  end

  // Choose the next packet at a boundary
  assign out_load = !out_valid_q || m_axis_tready;
  assign request[SOURCE_BUFFER] = (out_state_q == OUT_BOUNDARY) && (packets_q != '0);
  assign request[SOURCE_MSG] = (out_state_q == OUT_BOUNDARY) && msg_egress_valid;
  assign out_start = out_load && (request != '0);

  fz_rr_arb #(
      .N(SOURCES)
  ) u_out_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(out_start),
      .grant  (grant)
  );

  // Pack a controller message as a response
  assign msg_address.tx = '0;
  assign msg_address.ty = '0;
  assign msg_address.field = {msg_egress_msg.subtype, msg_egress_msg.aux};
  assign msg_header.pkt_class = CLASS_RESPONSE;
  assign msg_header.length = {2'b00, msg_egress_msg.has_payload};
  assign msg_header.addressing = msg_address;
  assign msg_header.stream = msg_egress_msg.stream;

  // Step the output side
  always_comb begin
    out_state_next = out_state_q;
    load_enable = 1'b0;
    load_data = buffer_data_q[read_ptr_q];
    load_last = buffer_last_q[read_ptr_q];
    buffer_read = 1'b0;
    egress_msg_ready = 1'b0;

    if (out_load) begin
      case (out_state_q)
        OUT_BOUNDARY: begin
          if (grant[SOURCE_BUFFER]) begin
            load_enable = 1'b1;
            buffer_read = 1'b1;
            out_state_next = load_last ? OUT_BOUNDARY : OUT_BUFFER;
          end else if (grant[SOURCE_MSG]) begin
            load_enable = 1'b1;
            load_data = msg_header;
            load_last = !msg_egress_msg.has_payload;
            egress_msg_ready = !msg_egress_msg.has_payload;
            out_state_next = msg_egress_msg.has_payload ? OUT_PAYLOAD : OUT_BOUNDARY;
          end
        end
        OUT_BUFFER: begin
          load_enable = 1'b1;
          buffer_read = 1'b1;
          out_state_next = load_last ? OUT_BOUNDARY : OUT_BUFFER;
        end
        OUT_PAYLOAD: begin
          load_enable = 1'b1;
          load_data = msg_egress_msg.payload;
          load_last = 1'b1;
          egress_msg_ready = 1'b1;
          out_state_next = OUT_BOUNDARY;
        end
        default: out_state_next = OUT_BOUNDARY;
      endcase
    end
  end

  assign buffer_read_last = buffer_read && load_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q <= OUT_BOUNDARY;
      read_ptr_q  <= '0;
      out_valid_q <= 1'b0;
      out_msg_q   <= 1'b0;
    end else begin
      out_state_q <= out_state_next;
      if (buffer_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (out_load) begin
        out_valid_q <= load_enable;
        out_msg_q   <= egress_msg_ready;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_enable) begin
      out_data_q <= load_data;
      out_last_q <= load_last;
    end
  end

  // Drive the port, flagging the last beat of a controller message until it is taken
  assign m_axis_tvalid   = out_valid_q;
  assign m_axis_tdata    = out_data_q;
  assign m_axis_tlast    = out_last_q;
  assign egress_msg_held = out_msg_q;

endmodule
