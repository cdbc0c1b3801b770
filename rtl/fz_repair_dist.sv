// Repair distributor

module fz_repair_dist
  import fz_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,

  // Repair fields from the fuse reader, tiles in increasing order, 20 words each.
  // Tiles that are not sent are loaded with zeros once the reader reports the end.
  input  logic                        reader_dist_valid,
  output logic                        dist_reader_ready,
  input  logic [TILE_INDEX_W-1:0]     reader_dist_tile,
  input  logic [FLIT_W-1:0]           reader_dist_data,
  input  logic                        reader_dist_end,

  // Repair packets to the injector
  output logic                        dist_inject_valid,
  input  logic                        inject_dist_ready,
  output logic [FLIT_W-1:0]           dist_inject_data,
  output logic                        dist_inject_head,
  output logic                        dist_inject_tail,

  // Repair-loaded responses
  input  logic                        sink_loaded_valid,

  // Every tile has answered
  output logic                        dist_repair_done
);

  localparam int unsigned PACKET_W = FLIT_W + 2;
  localparam int unsigned PACKET_DEPTH = 2 * MAX_PKT_FLITS;
  localparam int unsigned TILE_COUNT_W = $clog2(NUM_TILES + 1);
  localparam int unsigned WORD_W = $clog2(REPAIR_FIELD_WORDS);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(REPAIR_FIELD_WORDS - 1);
  localparam logic [2:0] FULL_LENGTH = 3'(MAX_PAYLOAD_FLITS);
  localparam logic [2:0] LAST_LENGTH = 3'(REPAIR_FIELD_WORDS - 2 * MAX_PAYLOAD_FLITS);

  typedef enum logic [1:0] {
    BUILD_HEADER  = 2'd0,
    BUILD_PAYLOAD = 2'd1,
    BUILD_DONE    = 2'd2
  } build_state_e;

  build_state_e              state_q;
  logic [TILE_INDEX_W-1:0]   tile_q;
  logic [WORD_W-1:0]         word_q;
  logic [2:0]                packet_word_q;
  logic [2:0]                packet_length;
  logic [1:0]                whole_packets_q;
  logic [TILE_COUNT_W-1:0]   loaded_q;

  logic                      fifo_ready;
  logic                      fifo_push;
  logic [PACKET_W-1:0]       fifo_in;
  logic                      fifo_valid;
  logic [PACKET_W-1:0]       fifo_out;
  logic                      fifo_pop;
  logic                      push_head;
  logic                      push_tail;
  logic [FLIT_W-1:0]         push_data;
  logic                      reader_match;
  logic                      word_zero;
  logic                      word_ready;
  fz_header_t                header;
  fz_ucast_addr_t            target;

  // Current tile comes from the reader, or is all zeros when the reader has moved past it
  assign reader_match = reader_dist_valid && (reader_dist_tile == tile_q);
  assign word_zero = reader_dist_end || (reader_dist_valid && (reader_dist_tile != tile_q));
  assign word_ready = reader_match || word_zero;
  assign packet_length = (word_q >= WORD_W'(2 * MAX_PAYLOAD_FLITS)) ? LAST_LENGTH : FULL_LENGTH;

  // Header of the next packet
  always_comb begin
    target.tx = COORD_W'(tile_q[GRID_COORD_W-1:0]);
    target.ty = COORD_W'(tile_q[TILE_INDEX_W-1:GRID_COORD_W]);
    target.field = 12'(word_q);
    header.pkt_class = CLASS_REPAIR;
    header.length = packet_length;
    header.addressing = target;
    header.stream = '0;
  end

  always_comb begin
    fifo_push = 1'b0;
    push_head = 1'b0;
    push_tail = 1'b0;
    push_data = '0;
    case (state_q)
      BUILD_HEADER: begin
        fifo_push = fifo_ready;
        push_head = 1'b1;
        push_data = header;
      end
      BUILD_PAYLOAD: begin
        fifo_push = fifo_ready && word_ready;
        push_tail = (packet_word_q == packet_length - 3'd1);
        push_data = reader_match ? reader_dist_data : '0;
      end
      default: begin
        fifo_push = 1'b0;
      end
    endcase
  end

  assign dist_reader_ready = (state_q == BUILD_PAYLOAD) && fifo_ready && reader_match;
  assign fifo_in = {push_head, push_tail, push_data};

  // Tile, word and packet position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUILD_HEADER;
      tile_q <= '0;
      word_q <= '0;
      packet_word_q <= '0;
    end else if (fifo_push) begin
      if (state_q == BUILD_HEADER) begin
        state_q <= BUILD_PAYLOAD;
        packet_word_q <= '0;
      end else begin
        packet_word_q <= packet_word_q + 1'b1;
        word_q <= (word_q == LAST_WORD) ? '0 : word_q + 1'b1;
        if (push_tail) begin
          state_q <= BUILD_HEADER;
          if (word_q == LAST_WORD) begin
            tile_q <= tile_q + 1'b1;
            if (tile_q == TILE_INDEX_W'(NUM_TILES - 1)) begin
              state_q <= BUILD_DONE;
            end
          end
        end
      end
    end
  end

  // Whole packets wait here so the link is never held by a half-built packet
  fz_fifo #(
    .WIDTH(PACKET_W),
    .DEPTH(PACKET_DEPTH)
  ) u_packet_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fifo_push),
    .in_ready (fifo_ready),
    .in_data  (fifo_in),
    .out_valid(fifo_valid),
    .out_ready(fifo_pop),
    .out_data (fifo_out),
    .count    ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_packets_q <= '0;
    end else begin
      whole_packets_q <= whole_packets_q + 2'(fifo_push && push_tail)
                       - 2'(fifo_pop && fifo_out[FLIT_W]);
    end
  end

  assign dist_inject_valid = fifo_valid && (whole_packets_q != '0);
  assign dist_inject_head = fifo_out[FLIT_W+1];
  assign dist_inject_tail = fifo_out[FLIT_W];
  assign dist_inject_data = fifo_out[FLIT_W-1:0];
  assign fifo_pop = dist_inject_valid && inject_dist_ready;

  // Repair-done once every tile has answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else if (sink_loaded_valid && (loaded_q != TILE_COUNT_W'(NUM_TILES))) begin
      loaded_q <= loaded_q + 1'b1;
    end
  end

  assign dist_repair_done = (loaded_q == TILE_COUNT_W'(NUM_TILES));

endmodule
