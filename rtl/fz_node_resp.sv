// Test node response packetizer

module fz_node_resp
  import fz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Source address of every response
    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    // Hub side
    output fz_flit_t node_hub_flit,
    input  logic     hub_node_ready,

    // Fail entries
    input  logic                     compare_resp_valid,
    output logic                     resp_compare_pop,
    input  logic [             31:0] compare_resp_pattern,
    input  logic [             15:0] compare_resp_cycle,
    input  logic [SCAN_CHANNELS-1:0] compare_resp_bits,

    // Done and paused responses
    input  logic                                shifter_done_request,
    output logic                                resp_shifter_done_taken,
    input  logic [DONE_PAYLOAD-1:0][FLIT_W-1:0] shifter_done_words,
    input  logic                                shifter_paused_request,
    output logic                                resp_shifter_paused_taken,
    input  logic [    STREAM_W-1:0]             shifter_stream_number,

    // Register read data and write acknowledge
    input  logic                regs_resp_request,
    input  logic                regs_resp_read,
    input  logic [STREAM_W-1:0] regs_resp_tag,
    input  logic [         7:0] regs_resp_addr,
    input  logic [         2:0] regs_resp_length,
    output logic                resp_regs_taken,
    output logic [         7:0] resp_regs_read_addr,
    input  logic [        31:0] regs_resp_read_data,

    // Repair loaded
    input  logic       repair_resp_request,
    output logic       resp_repair_taken,
    input  logic [3:0] tile_type,

    output logic resp_busy
);

  localparam int unsigned SOURCES = 5;
  localparam int unsigned SOURCE_FAIL = 0;
  localparam int unsigned SOURCE_DONE = 1;
  localparam int unsigned SOURCE_REGS = 2;
  localparam int unsigned SOURCE_REPAIR = 3;
  localparam int unsigned SOURCE_PAUSED = 4;

  logic                         sending_q;
  logic           [SOURCES-1:0] source_q;
  logic           [        2:0] flit_index_q;
  logic                         first_q;
  logic           [        7:0] read_addr_q;
  logic           [        2:0] length_q;
  logic           [ FLIT_W-1:0] header_q;

  logic           [SOURCES-1:0] request;
  logic           [SOURCES-1:0] grant;
  logic                         start;
  logic                         flit_take;
  logic                         last_flit;
  fz_header_t                   header_d;
  fz_ucast_addr_t               address_d;
  fz_resp_field_t               field_d;
  logic           [        2:0] length_d;
  logic           [ FLIT_W-1:0] payload_word;
  fz_header_t                   header_out;
  fz_ucast_addr_t               address_out;

  // Pick the next response, one packet at a time
  assign request[SOURCE_FAIL] = compare_resp_valid;
  assign request[SOURCE_DONE] = shifter_done_request;
  assign request[SOURCE_REGS] = regs_resp_request;
  assign request[SOURCE_REPAIR] = repair_resp_request;
  assign request[SOURCE_PAUSED] = shifter_paused_request;
  assign start = !sending_q && (request != '0);

  fz_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(start),
      .grant  (grant)
  );

  // Build the header of the granted response
  always_comb begin
    field_d = '{subtype: RESP_FAIL, aux: '0};
    length_d = 3'(FAIL_PAYLOAD);
    header_d.stream = shifter_stream_number;
    if (grant[SOURCE_DONE]) begin
      field_d.subtype = RESP_DONE;
      length_d = 3'(DONE_PAYLOAD);
    end else if (grant[SOURCE_REGS]) begin
      field_d.subtype = regs_resp_read ? RESP_READ_DATA : RESP_WRITE_ACK;
      field_d.aux = regs_resp_addr;
      length_d = regs_resp_read ? regs_resp_length : 3'd0;
      header_d.stream = regs_resp_tag;
    end else if (grant[SOURCE_REPAIR]) begin
      field_d.subtype = RESP_REPAIR_LOADED;
      field_d.aux = {4'd0, tile_type};
      length_d = 3'd0;
      header_d.stream = '0;
    end else if (grant[SOURCE_PAUSED]) begin
      field_d.subtype = RESP_PAUSED;
      length_d = 3'd0;
    end
    address_d.tx = '0;
    address_d.ty = '0;
    address_d.field = field_d;
    header_d.pkt_class = CLASS_RESPONSE;
    header_d.length = length_d;
    header_d.addressing = address_d;
  end

  // Send the packet's flits back to back
  assign flit_take = sending_q && hub_node_ready;
  assign last_flit = (flit_index_q == length_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_q <= 1'b0;
      source_q <= '0;
      flit_index_q <= '0;
      first_q <= 1'b1;
      length_q <= '0;
      header_q <= '0;
    end else if (start) begin
      sending_q <= 1'b1;
      source_q <= grant;
      flit_index_q <= '0;
      first_q <= 1'b1;
      length_q <= length_d;
      header_q <= header_d;
    end else if (flit_take) begin
      sending_q <= !last_flit;
      flit_index_q <= flit_index_q + 3'd1;
      first_q <= (flit_index_q == 3'd7);
    end
  end

  // Step the register read address with the payload flits
  // The address is held in a register, which keeps the adder off the register read
  // and the merge arbiter behind it. The register unit holds its address until the
  // tail is taken, and the read is only used while its payload is sent.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (start) begin
      read_addr_q <= regs_resp_addr;
    end else if (flit_take && !first_q) begin
      read_addr_q <= read_addr_q + 8'd1;
    end
  end

  assign resp_regs_read_addr = read_addr_q;

  // Payload words

  always_comb begin
    payload_word = '0;
    if (source_q[SOURCE_FAIL]) begin
      payload_word = (flit_index_q == 3'd1) ? compare_resp_pattern :
                                              {compare_resp_cycle, 8'd0, compare_resp_bits};
    end else if (source_q[SOURCE_DONE]) begin
      for (int word = 0; word < DONE_PAYLOAD; word++) begin
        if (flit_index_q == 3'(word + 1)) begin
          payload_word = shifter_done_words[word];
        end
      end
    end else if (source_q[SOURCE_REGS]) begin
      payload_word = regs_resp_read_data;
    end
  end

  // Fill the source address from the tied coordinates after the register. A
  // registered copy would be kept as flops in every node, because synthesis
  // builds the nodes of a cluster tile as one module.
  always_comb begin
    header_out = fz_header_t'(header_q);
    address_out = fz_ucast_addr_t'(header_out.addressing);
    address_out.tx = tile_x;
    address_out.ty = tile_y;
    header_out.addressing = address_out;
  end

  // Flag the header flit from a register of its own, because the header select
  // fans out to every data bit on the way into the hub's merge arbiter
  always_comb begin
    node_hub_flit = '0;
    node_hub_flit.valid = sending_q;
    node_hub_flit.vc = VC_RESP;
    node_hub_flit.head = first_q;
    node_hub_flit.tail = last_flit;
    node_hub_flit.data = first_q ? header_out : payload_word;
  end

  // Release the source with the tail
  assign resp_compare_pop = flit_take && last_flit && source_q[SOURCE_FAIL];
  assign resp_shifter_done_taken = flit_take && last_flit && source_q[SOURCE_DONE];
  assign resp_regs_taken = flit_take && last_flit && source_q[SOURCE_REGS];
  assign resp_repair_taken = flit_take && last_flit && source_q[SOURCE_REPAIR];
  assign resp_shifter_paused_taken = flit_take && last_flit && source_q[SOURCE_PAUSED];

  assign resp_busy = sending_q || (request != '0);

endmodule
