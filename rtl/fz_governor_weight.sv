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

  // Result, valid for one cycle
  output logic                           weight_valid,
  output logic [STREAM_W-1:0]            weight_stream,
  output logic [TILE_COUNT_W-1:0]        weight_tiles,
  output logic [BUDGET_W-1:0]            weight_value,
  // Queue depth and readiness for the checker
  output logic [STREAM_W:0]              weight_queue_count,
  output logic                           weight_queue_ready
);

  localparam int unsigned ROW_COUNT_W = $clog2(TILE_GRID_DIM + 1);
  localparam int unsigned TALLY_INPUTS = 4;
  localparam int unsigned ROW_GROUPS = (TILE_GRID_DIM + TALLY_INPUTS - 1) / TALLY_INPUTS;
  localparam int unsigned PRODUCT_W = (WEIGHT_W + TILE_COUNT_W > BUDGET_W) ?
                                      WEIGHT_W + TILE_COUNT_W : BUDGET_W + 1;

  // Pipeline stages, one stream per stage
  localparam int unsigned STAGE_SELECT = 0;
  localparam int unsigned STAGE_ROWS = 1;
  localparam int unsigned STAGE_SUM = 2;
  localparam int unsigned STAGE_RESULT = 3;
  localparam int unsigned STAGES = 4;

  logic [STAGES-1:0]            stage_valid_q;
  logic [STREAM_W-1:0]          stage_stream_q [STAGES];

  fz_mcast_addr_t               select_addr_q;
  logic [WEIGHT_W-1:0]          select_tile_weight_q;
  logic [ROW_COUNT_W-1:0]       rows_tiles_q [TILE_GRID_DIM];
  logic [ROW_COUNT_W-1:0]       rows_live_q [TILE_GRID_DIM];
  logic [WEIGHT_W-1:0]          rows_tile_weight_q;
  logic [TILE_COUNT_W-1:0]      sum_tiles_q;
  logic [TILE_COUNT_W-1:0]      sum_live_q;
  logic [WEIGHT_W-1:0]          sum_tile_weight_q;
  logic [TILE_COUNT_W-1:0]      result_tiles_q;
  logic [BUDGET_W-1:0]          result_weight_q;

  logic                         queue_valid;
  logic [STREAM_W-1:0]          queue_stream;
  logic                         queue_pop;
  logic [ROW_COUNT_W-1:0]       row_tiles [TILE_GRID_DIM];
  logic [ROW_COUNT_W-1:0]       row_live [TILE_GRID_DIM];
  logic [ROW_GROUPS-1:0][TILE_COUNT_W-1:0] group_tiles;
  logic [ROW_GROUPS-1:0][TILE_COUNT_W-1:0] group_live;
  logic [TILE_COUNT_W-1:0]      tiles_sum;
  logic [TILE_COUNT_W-1:0]      live_sum;
  logic [PRODUCT_W-1:0]         product;

  // Opened streams in age order
  fz_governor_queue u_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (stream_gov_open_valid),
    .in_ready  (weight_queue_ready),
    .in_stream (stream_gov_open_stream),
    .out_valid (queue_valid),
    .out_ready (queue_pop),
    .out_stream(queue_stream),
    .count     (weight_queue_count)
  );

  // One stream enters per cycle, and the pipeline never stalls because the admission list
  // takes a result in every cycle
  assign queue_pop = queue_valid && !gov_weight_hold;

  // Count the tiles of each grid row inside the rectangle with a matching type
  always_comb begin
    for (int row = 0; row < TILE_GRID_DIM; row++) begin
      logic row_inside;
      row_inside = (COORD_W'(row) >= select_addr_q.ty0) && (COORD_W'(row) <= select_addr_q.ty1);
      row_tiles[row] = '0;
      row_live[row] = '0;
      for (int column = 0; column < TILE_GRID_DIM; column++) begin
        logic [TILE_INDEX_W-1:0] tile;
        logic                    member;
        tile = TILE_INDEX_W'(row * TILE_GRID_DIM + column);
        member = row_inside
              && (COORD_W'(column) >= select_addr_q.tx0) && (COORD_W'(column) <= select_addr_q.tx1)
              && tiles_type_valid[tile]
              && ((select_addr_q.tile_type == TILE_TYPE_ANY)
                  || (tiles_type[tile] == select_addr_q.tile_type));
        row_tiles[row] += ROW_COUNT_W'(member);
        row_live[row] += ROW_COUNT_W'(member && !tiles_harvested[tile]);
      end
    end
  end

  // Add the rows four at a time. Each sum is a unit of its own, so that synthesis
  // keeps it apart and its equivalence proof stays small.
  for (genvar group = 0; group < ROW_GROUPS; group++) begin : g_group
    logic [TALLY_INPUTS-1:0][TILE_COUNT_W-1:0] group_rows_tiles;
    logic [TALLY_INPUTS-1:0][TILE_COUNT_W-1:0] group_rows_live;

    for (genvar index = 0; index < TALLY_INPUTS; index++) begin : g_row
      if (group * TALLY_INPUTS + index < TILE_GRID_DIM) begin : g_inside
        assign group_rows_tiles[index] = TILE_COUNT_W'(rows_tiles_q[group*TALLY_INPUTS+index]);
        assign group_rows_live[index] = TILE_COUNT_W'(rows_live_q[group*TALLY_INPUTS+index]);
      end else begin : g_outside
        assign group_rows_tiles[index] = '0;
        assign group_rows_live[index] = '0;
      end
    end

    fz_governor_tally u_tiles (
      .weight_tally_counts(group_rows_tiles),
      .tally_weight_sum   (group_tiles[group])
    );

    fz_governor_tally u_live (
      .weight_tally_counts(group_rows_live),
      .tally_weight_sum   (group_live[group])
    );
  end

  // Add the groups
  if (ROW_GROUPS == 1) begin : g_one_group
    assign tiles_sum = group_tiles[0];
    assign live_sum = group_live[0];
  end else if (ROW_GROUPS <= TALLY_INPUTS) begin : g_groups
    logic [TALLY_INPUTS-1:0][TILE_COUNT_W-1:0] groups_tiles;
    logic [TALLY_INPUTS-1:0][TILE_COUNT_W-1:0] groups_live;

    for (genvar group = 0; group < TALLY_INPUTS; group++) begin : g_group
      if (group < ROW_GROUPS) begin : g_inside
        assign groups_tiles[group] = group_tiles[group];
        assign groups_live[group] = group_live[group];
      end else begin : g_outside
        assign groups_tiles[group] = '0;
        assign groups_live[group] = '0;
      end
    end

    fz_governor_tally u_tiles (
      .weight_tally_counts(groups_tiles),
      .tally_weight_sum   (tiles_sum)
    );

    fz_governor_tally u_live (
      .weight_tally_counts(groups_live),
      .tally_weight_sum   (live_sum)
    );
  end else begin : g_wide_grid
    $error("fz_governor_weight: the tile grid is wider than 16 tiles");
  end

  assign product = PRODUCT_W'(sum_tile_weight_q) * PRODUCT_W'(sum_live_q);

  // Stage valid flags and stream numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_stream_q[stage] <= '0;
      end
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], queue_pop};
      if (queue_pop) begin
        stage_stream_q[STAGE_SELECT] <= queue_stream;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        if (stage_valid_q[stage-1]) begin
          stage_stream_q[stage] <= stage_stream_q[stage-1];
        end
      end
    end
  end

  // Stage data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_addr_q <= '0;
      select_tile_weight_q <= '0;
      rows_tile_weight_q <= '0;
      sum_tiles_q <= '0;
      sum_live_q <= '0;
      sum_tile_weight_q <= '0;
      result_tiles_q <= '0;
      result_weight_q <= '0;
      for (int row = 0; row < TILE_GRID_DIM; row++) begin
        rows_tiles_q[row] <= '0;
        rows_live_q[row] <= '0;
      end
    end else begin
      // Read the stream parameters
      if (queue_pop) begin
        select_addr_q <= gov_addr[queue_stream];
        select_tile_weight_q <= gov_tile_weight[queue_stream];
      end

      // Row counts
      if (stage_valid_q[STAGE_SELECT]) begin
        rows_tile_weight_q <= select_tile_weight_q;
        for (int row = 0; row < TILE_GRID_DIM; row++) begin
          rows_tiles_q[row] <= row_tiles[row];
          rows_live_q[row] <= row_live[row];
        end
      end

      // Set size
      if (stage_valid_q[STAGE_ROWS]) begin
        sum_tiles_q <= tiles_sum;
        sum_live_q <= live_sum;
        sum_tile_weight_q <= rows_tile_weight_q;
      end

      // Weight, saturated
      if (stage_valid_q[STAGE_SUM]) begin
        result_tiles_q <= sum_tiles_q;
        result_weight_q <= (product[PRODUCT_W-1:BUDGET_W] != '0) ? {BUDGET_W{1'b1}}
                                                                 : product[BUDGET_W-1:0];
      end
    end
  end

  assign weight_valid = stage_valid_q[STAGE_RESULT];
  assign weight_stream = stage_stream_q[STAGE_RESULT];
  assign weight_tiles = result_tiles_q;
  assign weight_value = result_weight_q;

endmodule
