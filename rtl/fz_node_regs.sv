// Test node registers

module fz_node_regs
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control slot
    input  logic                                 control_slot_full,
    input  logic [MAX_PKT_FLITS-1:0][FLIT_W-1:0] control_slot_words,
    output logic                                 regs_slot_release,

    // Response request
    output logic                regs_resp_request,
    output logic                regs_resp_read,
    output logic [STREAM_W-1:0] regs_resp_tag,
    output logic [         7:0] regs_resp_addr,
    output logic [         2:0] regs_resp_length,
    input  logic                resp_regs_taken,
    input  logic [         7:0] resp_regs_read_addr,
    output logic [        31:0] regs_resp_read_data,

    // Settings
    output logic [15:0] regs_capture_offset,
    output logic [ 3:0] regs_capture_period,
    output logic [15:0] regs_capture_timeout,
    output logic [15:0] regs_capture_timeout_last,
    output logic [15:0] regs_fail_limit,
    output logic        regs_harvested,

    // Read-only sources
    input logic [ 3:0] tile_type,
    input logic        compare_fail_sticky,
    input logic        shifter_stream_active,
    input logic        shifter_stream_paused,
    input logic        shifter_capture_error_sticky,
    input logic        repair_loaded,
    input logic [31:0] shifter_shift_slots,
    input logic [31:0] shifter_lost_strobes,
    input logic [31:0] compare_fails,
    input logic [31:0] compare_overflows,
    input logic [31:0] shifter_capture_errors,
    input logic [31:0] shifter_patterns,

    // MBIST program, geometry and signature registers
    output logic        regs_mbist_write,
    output logic [ 7:0] regs_mbist_addr,
    output logic [31:0] regs_mbist_wdata,
    input  logic [31:0] mbist_regs_read_data,

    output logic regs_busy
);

  localparam int unsigned INDEX_W = $clog2(MAX_PKT_FLITS);
  localparam logic [15:0] FAIL_LIMIT_RESET = 16'hffff;
  localparam logic [3:0] CAPTURE_PERIOD_RESET = 4'd1;

  logic                          writing_q;
  logic           [ INDEX_W-1:0] write_index_q;
  logic           [         7:0] write_addr_q;
  logic                          resp_request_q;
  logic                          resp_read_q;
  logic           [STREAM_W-1:0] resp_tag_q;
  logic           [         7:0] resp_addr_q;
  logic           [         2:0] resp_length_q;

  logic                          harvested_q;
  logic           [        15:0] capture_offset_q;
  logic           [         3:0] capture_period_q;
  logic           [        15:0] capture_timeout_q;
  logic           [        15:0] capture_timeout_last_q;
  logic           [        15:0] fail_limit_q;
  logic           [        31:0] scratch_q;

  fz_header_t                    header;
  /* verilator lint_off UNUSEDSIGNAL */
  fz_ucast_addr_t                unicast;
  /* verilator lint_on UNUSEDSIGNAL */
  fz_reg_field_t                 field;
  logic                          is_write;
  logic                          is_multicast;
  logic                          is_read;
  logic                          packet_ready;
  logic                          packet_start;
  logic                          write_last;
  logic                          write_enable;
  logic           [  FLIT_W-1:0] write_data;
  logic           [         7:0] first_addr;
  logic           [ INDEX_W-1:0] first_index;

  // Decode the control slot
  assign header = fz_header_t'(control_slot_words[0]);
  assign unicast = fz_ucast_addr_t'(header.addressing);
  assign field = fz_reg_field_t'(unicast.field);
  assign is_write = (header.pkt_class == CLASS_UC_WRITE);
  assign is_multicast = (header.pkt_class == CLASS_MC_WRITE);
  assign is_read = (header.pkt_class == CLASS_UC_READ);

  // Start a packet once the previous response has left
  assign packet_ready = control_slot_full && (is_write || is_multicast || is_read) && !resp_request_q;
  assign packet_start = packet_ready && !writing_q;
  assign first_addr = is_multicast ? control_slot_words[1][7:0] : field.addr;
  assign first_index = is_multicast ? INDEX_W'(2) : INDEX_W'(1);

  // Write one payload word per cycle
  assign write_last = (write_index_q >= INDEX_W'(header.length));
  assign write_enable = writing_q && (write_index_q <= INDEX_W'(header.length));
  assign write_data = control_slot_words[write_index_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q <= 1'b0;
      write_index_q <= '0;
      write_addr_q <= '0;
    end else if (packet_start && !is_read) begin
      writing_q <= 1'b1;
      write_index_q <= first_index;
      write_addr_q <= first_addr;
    end else if (writing_q) begin
      writing_q <= !write_last;
      write_index_q <= write_index_q + 1'b1;
      write_addr_q <= write_addr_q + 8'd1;
    end
  end

  assign regs_slot_release = (packet_start && is_read) || (writing_q && write_last);

  // Read data or acknowledge request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_request_q <= 1'b0;
      resp_read_q <= 1'b0;
      resp_tag_q <= '0;
      resp_addr_q <= '0;
      resp_length_q <= '0;
    end else if (resp_regs_taken) begin
      resp_request_q <= 1'b0;
    end else if (packet_start && is_read) begin
      resp_request_q <= 1'b1;
      resp_read_q <= 1'b1;
      resp_tag_q <= header.stream;
      resp_addr_q <= field.addr;
      resp_length_q <= field.count + 3'd1;
    end else if (packet_start && is_write) begin
      resp_read_q <= 1'b0;
      resp_tag_q <= header.stream;
      resp_addr_q <= field.addr;
      resp_length_q <= '0;
    end else if (writing_q && write_last && is_write && field.ack) begin
      resp_request_q <= 1'b1;
    end
  end

  // Writable registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harvested_q <= 1'b0;
      capture_offset_q <= '0;
      capture_period_q <= CAPTURE_PERIOD_RESET;
      capture_timeout_q <= '0;
      capture_timeout_last_q <= '1;
      fail_limit_q <= FAIL_LIMIT_RESET;
      scratch_q <= '0;
    end else if (write_enable) begin
      case (write_addr_q)
        NODE_REG_CONTROL: harvested_q <= write_data[0];
        NODE_REG_CAPTURE_OFFSET: capture_offset_q <= write_data[15:0];
        NODE_REG_CAPTURE_PERIOD: capture_period_q <= write_data[3:0];
        NODE_REG_CAPTURE_TIMEOUT: begin
          capture_timeout_q <= write_data[15:0];
          capture_timeout_last_q <= write_data[15:0] - 16'd1;
        end
        NODE_REG_FAIL_LIMIT: fail_limit_q <= write_data[15:0];
        NODE_REG_SCRATCH: scratch_q <= write_data;
        default: begin
        end
      endcase
    end
  end

  // Read mux, zero for unmapped addresses
  always_comb begin
    case (resp_regs_read_addr)
      NODE_REG_ID: regs_resp_read_data = {28'd0, tile_type};
      NODE_REG_CONTROL: regs_resp_read_data = {31'd0, harvested_q};
      NODE_REG_CAPTURE_OFFSET: regs_resp_read_data = {16'd0, capture_offset_q};
      NODE_REG_CAPTURE_TIMEOUT: regs_resp_read_data = {16'd0, capture_timeout_q};
      NODE_REG_FAIL_LIMIT: regs_resp_read_data = {16'd0, fail_limit_q};
      NODE_REG_STATUS:
      regs_resp_read_data = {
        27'd0,
        shifter_stream_paused,
        repair_loaded,
        shifter_capture_error_sticky,
        shifter_stream_active,
        compare_fail_sticky
      };
      NODE_REG_SCRATCH: regs_resp_read_data = scratch_q;
      NODE_REG_CAPTURE_PERIOD: regs_resp_read_data = {28'd0, capture_period_q};
      NODE_REG_SHIFT_SLOTS: regs_resp_read_data = shifter_shift_slots;
      NODE_REG_LOST_STROBES: regs_resp_read_data = shifter_lost_strobes;
      NODE_REG_FAILS: regs_resp_read_data = compare_fails;
      NODE_REG_OVERFLOWS: regs_resp_read_data = compare_overflows;
      NODE_REG_CAPTURE_ERRORS: regs_resp_read_data = shifter_capture_errors;
      NODE_REG_PATTERNS: regs_resp_read_data = shifter_patterns;
      default: begin
        if ((resp_regs_read_addr >= NODE_REG_MARCH_BASE) &&
            (resp_regs_read_addr <= NODE_REG_MBIST_LAST)) begin
          regs_resp_read_data = mbist_regs_read_data;
        end else begin
          regs_resp_read_data = '0;
        end
      end
    endcase
  end

  // Forward writes of the MBIST range
  assign regs_mbist_write = write_enable && (write_addr_q >= NODE_REG_MARCH_BASE) &&
                            (write_addr_q < NODE_REG_SIGNATURE_BASE);
  assign regs_mbist_addr = write_addr_q;
  assign regs_mbist_wdata = write_data;

  assign regs_resp_request = resp_request_q;
  assign regs_resp_read = resp_read_q;
  assign regs_resp_tag = resp_tag_q;
  assign regs_resp_addr = resp_addr_q;
  assign regs_resp_length = resp_length_q;
  assign regs_capture_offset = capture_offset_q;
  assign regs_capture_period = capture_period_q;
  assign regs_capture_timeout = capture_timeout_q;
  assign regs_capture_timeout_last = capture_timeout_last_q;
  assign regs_fail_limit = fail_limit_q;
  assign regs_harvested = harvested_q;
  assign regs_busy = writing_q || resp_request_q;

endmodule
