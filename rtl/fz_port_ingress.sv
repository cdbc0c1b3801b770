// Port bridge ingress check and packet store

module fz_port_ingress
  import fz_pkg::*;
#(
    parameter int unsigned WORDS = 2 * MAX_PKT_FLITS
) (
    input logic clk,
    input logic rst_n,

    // Source words
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [FLIT_W-1:0] in_data,
    input  logic              in_last,
    input  logic              in_abandon,

    // Checked whole packets
    output logic              out_valid,
    input  logic              out_ready,
    output logic [FLIT_W-1:0] out_data,
    output logic              out_head,
    output logic              out_tail,
    output logic              out_stream,

    // Drop causes, one pulse per dropped packet
    output fz_ingress_errors_t ingress_errors
);

  localparam int unsigned PTR_W = $clog2(WORDS);
  localparam logic [2:0] READ_COUNT_MAX = 3'(MAX_PAYLOAD_FLITS - 1);

  typedef enum logic [1:0] {
    WRITE_HEAD = 2'd0,
    WRITE_BODY = 2'd1,
    WRITE_DROP = 2'd2
  } write_state_e;

  // Pointers carry one wrap bit
  write_state_e                    write_state_q;
  logic               [   PTR_W:0] write_ptr_q;
  logic               [   PTR_W:0] commit_ptr_q;
  logic               [   PTR_W:0] read_ptr_q;
  logic               [       2:0] write_word_q;
  logic               [       2:0] write_length_q;
  logic                            read_at_head_q;
  fz_ingress_errors_t              errors_q;

  logic               [FLIT_W-1:0] store_data_q     [WORDS];
  logic                            store_last_q     [WORDS];
  logic                            store_stream_q   [WORDS];

  logic                            space;
  logic                            accept;
  logic                            commit;
  logic                            rewind;
  fz_header_t                      header;
  fz_ingress_errors_t              header_errors;
  logic                            header_bad;
  logic                            store_enable;
  write_state_e                    write_state_next;
  fz_ingress_errors_t              errors_next;

  // Classify a header by the first failing check. The length, tile type and
  // register address play no part in it.
  /* verilator lint_off UNUSEDSIGNAL */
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
        tag_ok   = !(field.ack && head.stream[STREAM_W-1]);
      end
      CLASS_UC_READ: begin
        coord_ok = coord_in_build(ucast.tx) && coord_in_build(ucast.ty);
        tag_ok   = !head.stream[STREAM_W-1];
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
  /* verilator lint_on UNUSEDSIGNAL */

  // Take a word while it has room or the packet is being dropped
  assign space = ((write_ptr_q - read_ptr_q) != (PTR_W + 1)'(WORDS));
  assign in_ready = rst_n && !in_abandon && ((write_state_q == WRITE_DROP) || space);
  assign accept = in_valid && in_ready;

  assign header = fz_header_t'(in_data);
  assign header_errors = check_header(header);
  assign header_bad = (header_errors != '0);

  // Step the write side and find length errors
  always_comb begin
    write_state_next = write_state_q;
    errors_next = '0;
    commit = 1'b0;
    rewind = 1'b0;
    store_enable = 1'b0;

    if (in_abandon) begin
      write_state_next = WRITE_HEAD;
      errors_next.tap_abandon = 1'b1;
      rewind = 1'b1;
    end else if (accept) begin
      case (write_state_q)
        WRITE_HEAD: begin
          if (header_bad) begin
            errors_next = header_errors;
            write_state_next = in_last ? WRITE_HEAD : WRITE_DROP;
          end else if (in_last) begin
            store_enable = 1'b1;
            commit = (header.length == '0);
            rewind = (header.length != '0);
            errors_next.bad_length = (header.length != '0);
          end else if (header.length == '0) begin
            errors_next.bad_length = 1'b1;
            write_state_next = WRITE_DROP;
          end else begin
            store_enable = 1'b1;
            write_state_next = WRITE_BODY;
          end
        end
        WRITE_BODY: begin
          store_enable = 1'b1;
          if (in_last) begin
            commit = (write_word_q == write_length_q);
            rewind = (write_word_q != write_length_q);
            errors_next.bad_length = (write_word_q != write_length_q);
            write_state_next = WRITE_HEAD;
          end else if (write_word_q == write_length_q) begin
            errors_next.bad_length = 1'b1;
            rewind = 1'b1;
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

  // Write side state. A dropped packet rewinds to the last commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q <= WRITE_HEAD;
      write_ptr_q <= '0;
      commit_ptr_q <= '0;
      write_word_q <= '0;
      write_length_q <= '0;
      errors_q <= '0;
    end else begin
      write_state_q <= write_state_next;
      errors_q <= errors_next;
      if (rewind) begin
        write_ptr_q <= commit_ptr_q;
      end else if (store_enable) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (commit) begin
        commit_ptr_q <= write_ptr_q + 1'b1;
      end
      if (write_state_next != WRITE_BODY) begin
        write_word_q <= '0;
      end else if (store_enable) begin
        write_word_q <= write_word_q + 1'b1;
      end
      if (accept && (write_state_q == WRITE_HEAD)) begin
        write_length_q <= header.length;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_enable) begin
      store_data_q[write_ptr_q[PTR_W-1:0]]   <= in_data;
      store_last_q[write_ptr_q[PTR_W-1:0]]   <= in_last;
      store_stream_q[write_ptr_q[PTR_W-1:0]] <= header.pkt_class inside {CLASS_STREAM, CLASS_SCAN};
    end
  end

  // Read committed words in order
  assign out_valid  = (read_ptr_q != commit_ptr_q);
  assign out_data   = store_data_q[read_ptr_q[PTR_W-1:0]];
  assign out_tail   = store_last_q[read_ptr_q[PTR_W-1:0]];
  assign out_head   = read_at_head_q;

  // Class of a head word, stored with it so that the merge need not decode it
  assign out_stream = store_stream_q[read_ptr_q[PTR_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
      read_at_head_q <= 1'b1;
    end else if (out_valid && out_ready) begin
      read_ptr_q <= read_ptr_q + 1'b1;
      read_at_head_q <= out_tail;
    end
  end

  assign ingress_errors = errors_q;

endmodule
