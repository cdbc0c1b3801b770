// Port bridge ingress check and packet store

module fz_port_ingress
  import fz_pkg::*;
#(
  parameter int unsigned PACKETS = 2
) (
  input  logic               clk,
  input  logic               rst_n,

  // Source words
  input  logic               in_valid,
  output logic               in_ready,
  input  logic [FLIT_W-1:0]  in_data,
  input  logic               in_last,
  input  logic               in_abandon,

  // Checked whole packets
  output logic               out_valid,
  input  logic               out_ready,
  output logic [FLIT_W-1:0]  out_data,
  output logic               out_head,
  output logic               out_tail,

  // Drop causes, one pulse per dropped packet
  output fz_ingress_errors_t ingress_errors
);

  localparam int unsigned SLOT_W = (PACKETS > 1) ? $clog2(PACKETS) : 1;
  localparam int unsigned USED_W = $clog2(PACKETS + 1);
  localparam int unsigned WORD_W = $clog2(MAX_PKT_FLITS);
  localparam logic [2:0] READ_COUNT_MAX = 3'(MAX_PAYLOAD_FLITS - 1);

  typedef enum logic [1:0] {
    WRITE_HEAD = 2'd0,
    WRITE_BODY = 2'd1,
    WRITE_DROP = 2'd2
  } write_state_e;

  write_state_e        write_state_q;
  logic [SLOT_W-1:0]   write_slot_q;
  logic [WORD_W-1:0]   write_word_q;
  logic [2:0]          write_length_q;
  logic [SLOT_W-1:0]   read_slot_q;
  logic [WORD_W-1:0]   read_word_q;
  logic [USED_W-1:0]   used_q;
  fz_ingress_errors_t  errors_q;

  logic [FLIT_W-1:0]   store_q [PACKETS][MAX_PKT_FLITS];
  logic [2:0]          length_q [PACKETS];

  logic                accept;
  logic                commit;
  logic                read_tail;
  fz_header_t          header;
  fz_ingress_errors_t  header_errors;
  logic                header_bad;
  logic                store_enable;
  write_state_e        write_state_next;
  fz_ingress_errors_t  errors_next;

  // Classify a header by the first failing check
  function automatic fz_ingress_errors_t check_header(input fz_header_t head);
    fz_ingress_errors_t result;
    fz_mcast_addr_t     mcast;
    fz_ucast_addr_t     ucast;
    fz_reg_field_t      field;
    logic               coord_ok;
    logic               rect_ok;
    logic               tag_ok;
    logic               count_ok;

    result = '0;
    mcast = fz_mcast_addr_t'(head.addressing);
    ucast = fz_ucast_addr_t'(head.addressing);
    field = fz_reg_field_t'(ucast.field);
    coord_ok = 1'b1;
    rect_ok = 1'b1;
    tag_ok = 1'b1;
    count_ok = 1'b1;

    case (head.pkt_class)
      CLASS_STREAM, CLASS_SCAN, CLASS_MC_WRITE: begin
        coord_ok = coord_in_build(mcast.tx0) && coord_in_build(mcast.ty0) &&
                   coord_in_build(mcast.tx1) && coord_in_build(mcast.ty1);
        rect_ok = (mcast.tx0 <= mcast.tx1) && (mcast.ty0 <= mcast.ty1);
      end
      CLASS_UC_WRITE: begin
        coord_ok = coord_in_build(ucast.tx) && coord_in_build(ucast.ty);
        tag_ok = !(field.ack && head.stream[STREAM_W-1]);
      end
      CLASS_UC_READ: begin
        coord_ok = coord_in_build(ucast.tx) && coord_in_build(ucast.ty);
        tag_ok = !head.stream[STREAM_W-1];
        // A read of eight words asks for a response longer than a packet
        count_ok = (field.count <= READ_COUNT_MAX);
      end
      default: ;
    endcase

    // Report only the first failing check
    if (head.pkt_class inside {CLASS_REPAIR, CLASS_RESPONSE, CLASS_SPARE}) begin
      result.bad_class = 1'b1;
    end else if (!coord_ok) begin
      result.bad_coord = 1'b1;
    end else if (!rect_ok) begin
      result.bad_rect = 1'b1;
    end else if (!tag_ok) begin
      result.bad_tag = 1'b1;
    end else if (!count_ok) begin
      result.bad_length = 1'b1;
    end
    return result;
  endfunction

  // Take words while a packet is open or a slot is free
  assign in_ready = rst_n && !in_abandon &&
                    ((write_state_q != WRITE_HEAD) || (used_q < USED_W'(PACKETS)));
  assign accept = in_valid && in_ready;

  assign header = fz_header_t'(in_data);
  assign header_errors = check_header(header);
  assign header_bad = (header_errors != '0);

  // Step the write side and find length errors
  always_comb begin
    write_state_next = write_state_q;
    errors_next = '0;
    commit = 1'b0;
    store_enable = 1'b0;

    if (in_abandon) begin
      write_state_next = WRITE_HEAD;
      errors_next.tap_abandon = 1'b1;
    end else if (accept) begin
      case (write_state_q)
        WRITE_HEAD: begin
          store_enable = 1'b1;
          if (header_bad) begin
            errors_next = header_errors;
            write_state_next = in_last ? WRITE_HEAD : WRITE_DROP;
          end else if (in_last) begin
            commit = (header.length == '0);
            errors_next.bad_length = (header.length != '0);
          end else if (header.length == '0) begin
            errors_next.bad_length = 1'b1;
            write_state_next = WRITE_DROP;
          end else begin
            write_state_next = WRITE_BODY;
          end
        end
        WRITE_BODY: begin
          store_enable = 1'b1;
          if (in_last) begin
            commit = (write_word_q == write_length_q);
            errors_next.bad_length = (write_word_q != write_length_q);
            write_state_next = WRITE_HEAD;
          end else if (write_word_q == write_length_q) begin
            errors_next.bad_length = 1'b1;
            write_state_next = WRITE_DROP;
          end
        end
        default: begin
          if (in_last) begin
            write_state_next = WRITE_HEAD;
          end
        end
      endcase
    end
  end

  // Write side state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q <= WRITE_HEAD;
      write_slot_q <= '0;
      write_word_q <= '0;
      write_length_q <= '0;
      errors_q <= '0;
    end else begin
      write_state_q <= write_state_next;
      errors_q <= errors_next;
      if (in_abandon || commit || (write_state_next != WRITE_BODY)) begin
        write_word_q <= '0;
      end else if (store_enable) begin
        write_word_q <= write_word_q + 1'b1;
      end
      if (accept && (write_state_q == WRITE_HEAD)) begin
        write_length_q <= header.length;
      end
      if (commit) begin
        write_slot_q <= (write_slot_q == SLOT_W'(PACKETS - 1)) ? '0 : write_slot_q + 1'b1;
      end
    end
  end

  // Store words and packet lengths
  always_ff @(posedge clk) begin
    if (store_enable) begin
      store_q[write_slot_q][write_word_q] <= in_data;
    end
    if (accept && (write_state_q == WRITE_HEAD)) begin
      length_q[write_slot_q] <= header.length;
    end
  end

  // Read committed packets in order
  assign out_valid = (used_q != '0);
  assign out_data = store_q[read_slot_q][read_word_q];
  assign out_head = (read_word_q == '0);
  assign out_tail = (read_word_q == length_q[read_slot_q]);
  assign read_tail = out_valid && out_ready && out_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= '0;
      read_word_q <= '0;
    end else if (out_valid && out_ready) begin
      if (out_tail) begin
        read_word_q <= '0;
        read_slot_q <= (read_slot_q == SLOT_W'(PACKETS - 1)) ? '0 : read_slot_q + 1'b1;
      end else begin
        read_word_q <= read_word_q + 1'b1;
      end
    end
  end

  // Count committed packets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (commit != read_tail) begin
      used_q <= commit ? used_q + 1'b1 : used_q - 1'b1;
    end
  end

  assign ingress_errors = errors_q;

endmodule
