// Tile-set size and weight of opened streams

module fz_governor_weight
  import fz_pkg::*;
#(
  localparam int unsigned TILE_COUNT_W = $clog2(NUM_TILES + 1)
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Streams waiting for their weight, in OPEN order
  input  logic                           stream_gov_open_valid,
  input  logic [STREAM_W-1:0]            stream_gov_open_stream,
  input  logic                           gov_weight_hold,

  // Stream parameters
  input  fz_mcast_addr_t [STREAMS-1:0]   gov_addr,
  input  logic [STREAMS-1:0][WEIGHT_W-1:0] gov_tile_weight,

  // Tile table
  input  logic [NUM_TILES-1:0][3:0]      tiles_type,
  input  logic [NUM_TILES-1:0]           tiles_type_valid,
  input  logic [NUM_TILES-1:0]           tiles_harvested,

  // Result, held until taken
  output logic                           weight_valid,
  input  logic                           weight_ready,
  output logic [STREAM_W-1:0]            weight_stream,
  output logic [TILE_COUNT_W-1:0]        weight_tiles,
  output logic [BUDGET_W-1:0]            weight_value,
  // Queue depth and readiness for the checker
  output logic [STREAM_W:0]              weight_queue_count,
  output logic                           weight_queue_ready
);

  localparam int unsigned ROW_W = $clog2(TILE_GRID_DIM);
  localparam int unsigned ROW_COUNT_W = $clog2(TILE_GRID_DIM + 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(TILE_GRID_DIM - 1);
  localparam int unsigned PRODUCT_W = (WEIGHT_W + TILE_COUNT_W > BUDGET_W) ?
                                      WEIGHT_W + TILE_COUNT_W : BUDGET_W + 1;

  typedef enum logic [1:0] {
    WEIGHT_IDLE     = 2'd0,
    WEIGHT_ROWS     = 2'd1,
    WEIGHT_MULTIPLY = 2'd2,
    WEIGHT_DONE     = 2'd3
  } weight_state_e;

  weight_state_e              state_q;
  logic [STREAM_W-1:0]        stream_q;
  logic [ROW_W-1:0]           row_q;
  logic [TILE_COUNT_W-1:0]    tiles_q;
  logic [TILE_COUNT_W-1:0]    live_q;
  logic [BUDGET_W-1:0]        weight_q;

  logic                       queue_valid;
  logic [STREAM_W-1:0]        queue_stream;
  logic                       queue_pop;
  fz_mcast_addr_t             addr;
  logic                       row_inside;
  logic [TILE_GRID_DIM-1:0]   row_set;
  logic [TILE_GRID_DIM-1:0]   row_live;
  logic [ROW_COUNT_W-1:0]     row_tiles;
  logic [ROW_COUNT_W-1:0]     row_live_tiles;
  logic [PRODUCT_W-1:0]       product;

  // Opened streams in age order
  fz_fifo #(
    .WIDTH(STREAM_W),
    .DEPTH(STREAMS)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (stream_gov_open_valid),
    .in_ready (weight_queue_ready),
    .in_data  (stream_gov_open_stream),
    .out_valid(queue_valid),
    .out_ready(queue_pop),
    .out_data (queue_stream),
    .count    (weight_queue_count)
  );

  assign queue_pop = (state_q == WEIGHT_IDLE) && queue_valid && !gov_weight_hold;

  // Tiles of the current row inside the rectangle with a matching type
  assign addr = gov_addr[stream_q];
  assign row_inside = ({1'b0, row_q} >= (ROW_W + 1)'(addr.ty0))
                   && ({1'b0, row_q} <= (ROW_W + 1)'(addr.ty1));

  always_comb begin
    for (int column = 0; column < TILE_GRID_DIM; column++) begin
      logic [TILE_INDEX_W-1:0] tile;
      logic                    column_inside;
      logic                    type_match;
      tile = TILE_INDEX_W'(row_q) * TILE_INDEX_W'(TILE_GRID_DIM) + TILE_INDEX_W'(column);
      column_inside = (COORD_W'(column) >= addr.tx0) && (COORD_W'(column) <= addr.tx1);
      type_match = (addr.tile_type == TILE_TYPE_ANY) || (tiles_type[tile] == addr.tile_type);
      row_set[column] = row_inside && column_inside && tiles_type_valid[tile] && type_match;
      row_live[column] = row_set[column] && !tiles_harvested[tile];
    end
  end

  always_comb begin
    row_tiles = '0;
    row_live_tiles = '0;
    for (int column = 0; column < TILE_GRID_DIM; column++) begin
      row_tiles += ROW_COUNT_W'(row_set[column]);
      row_live_tiles += ROW_COUNT_W'(row_live[column]);
    end
  end

  assign product = PRODUCT_W'(gov_tile_weight[stream_q]) * PRODUCT_W'(live_q);

  // One grid row per cycle, then the multiply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WEIGHT_IDLE;
      stream_q <= '0;
      row_q <= '0;
      tiles_q <= '0;
      live_q <= '0;
      weight_q <= '0;
    end else begin
      case (state_q)
        WEIGHT_IDLE: begin
          if (queue_pop) begin
            state_q <= WEIGHT_ROWS;
            stream_q <= queue_stream;
            row_q <= '0;
            tiles_q <= '0;
            live_q <= '0;
          end
        end
        WEIGHT_ROWS: begin
          tiles_q <= tiles_q + TILE_COUNT_W'(row_tiles);
          live_q <= live_q + TILE_COUNT_W'(row_live_tiles);
          row_q <= row_q + 1'b1;
          if (row_q == LAST_ROW) begin
            state_q <= WEIGHT_MULTIPLY;
          end
        end
        WEIGHT_MULTIPLY: begin
          weight_q <= (product[PRODUCT_W-1:BUDGET_W] != '0) ? {BUDGET_W{1'b1}} : product[BUDGET_W-1:0];
          state_q <= WEIGHT_DONE;
        end
        default: begin
          if (weight_ready) begin
            state_q <= WEIGHT_IDLE;
          end
        end
      endcase
    end
  end

  assign weight_valid = (state_q == WEIGHT_DONE);
  assign weight_stream = stream_q;
  assign weight_tiles = tiles_q;
  assign weight_value = weight_q;

endmodule
