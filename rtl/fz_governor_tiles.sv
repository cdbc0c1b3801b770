// Governor tile table and busy-tile map

module fz_governor_tiles
  import fz_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  // Tile window of the register file
  input  fz_reg_req_t                      regs_gov_req,
  output fz_reg_rsp_t                      gov_regs_rsp,

  // Tile type from repair-loaded responses
  input  logic                             sink_gov_loaded_valid,
  input  logic [TILE_INDEX_W-1:0]          sink_gov_loaded_tile,
  input  logic [3:0]                       sink_gov_loaded_type,

  // Tiles taken by an admitted stream
  input  logic                             admit_tiles_claim_valid,
  input  logic [STREAM_W-1:0]              admit_tiles_claim_stream,
  input  logic [NUM_TILES-1:0]             admit_tiles_claim_set,

  // Tiles given back by a released stream
  input  logic                             gov_tiles_release_valid,
  input  logic [STREAM_W-1:0]              gov_tiles_release_stream,

  // Tiles of a stream that became paused or was resumed
  input  logic                             gov_tiles_pause_valid,
  input  logic [STREAM_W-1:0]              gov_tiles_pause_stream,
  input  logic                             gov_tiles_resume_valid,
  input  logic [STREAM_W-1:0]              gov_tiles_resume_stream,

  // Table view
  output logic [NUM_TILES-1:0][3:0]        tiles_type,
  output logic [NUM_TILES-1:0]             tiles_type_valid,
  output logic [NUM_TILES-1:0]             tiles_harvested,
  output logic [NUM_TILES-1:0]             tiles_busy,
  output logic [NUM_TILES-1:0]             tiles_paused
);

  localparam int unsigned TILE_FIELD_TYPE = 0;
  localparam int unsigned TILE_FIELD_HARVESTED = 4;
  localparam int unsigned TILE_FIELD_TYPE_VALID = 5;

  logic [3:0]           type_q [NUM_TILES];
  logic [NUM_TILES-1:0] type_valid_q;
  logic [NUM_TILES-1:0] harvested_q;
  logic [NUM_TILES-1:0] busy_q;
  logic [NUM_TILES-1:0] paused_q;
  logic [STREAM_W-1:0]  owner_q [NUM_TILES];

  logic [7:0]           access_index;
  logic                 access_in_build;
  logic                 access_take;
  logic                 answered_q;
  fz_reg_rsp_t          rsp_q;

  // Register access, one word per tile
  assign access_index = regs_gov_req.addr[9:2];
  assign access_in_build = ({1'b0, access_index} < 9'(NUM_TILES));
  assign access_take = regs_gov_req.valid && !answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
      answered_q <= 1'b0;
    end else begin
      answered_q <= access_take;
      rsp_q.ready <= access_take;
      rsp_q.error <= access_take && !access_in_build;
      rsp_q.rdata <= '0;
      if (access_take && access_in_build && !regs_gov_req.write) begin
        rsp_q.rdata[TILE_FIELD_TYPE+:4] <= type_q[TILE_INDEX_W'(access_index)];
        rsp_q.rdata[TILE_FIELD_HARVESTED] <= harvested_q[TILE_INDEX_W'(access_index)];
        rsp_q.rdata[TILE_FIELD_TYPE_VALID] <= type_valid_q[TILE_INDEX_W'(access_index)];
      end
    end
  end

  assign gov_regs_rsp = rsp_q;

  // Table columns and owners
  for (genvar tile = 0; tile < NUM_TILES; tile++) begin : g_tile
    logic loaded;
    logic harvest_write;
    logic claim;
    logic release_tile;
    logic pause_tile;
    logic resume_tile;

    assign loaded = sink_gov_loaded_valid && (sink_gov_loaded_tile == TILE_INDEX_W'(tile));
    assign harvest_write = access_take && regs_gov_req.write && access_in_build
                        && (access_index == 8'(tile));
    assign claim = admit_tiles_claim_valid && admit_tiles_claim_set[tile];
    assign release_tile = gov_tiles_release_valid && busy_q[tile]
                       && (owner_q[tile] == gov_tiles_release_stream);
    assign pause_tile = gov_tiles_pause_valid && busy_q[tile]
                     && (owner_q[tile] == gov_tiles_pause_stream);
    assign resume_tile = gov_tiles_resume_valid && (owner_q[tile] == gov_tiles_resume_stream);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        type_q[tile] <= '0;
        type_valid_q[tile] <= 1'b0;
        harvested_q[tile] <= 1'b0;
        busy_q[tile] <= 1'b0;
        paused_q[tile] <= 1'b0;
        owner_q[tile] <= '0;
      end else begin
        if (loaded) begin
          type_q[tile] <= sink_gov_loaded_type;
          type_valid_q[tile] <= 1'b1;
        end
        if (harvest_write) begin
          harvested_q[tile] <= regs_gov_req.wdata[TILE_FIELD_HARVESTED];
        end
        if (claim) begin
          busy_q[tile] <= 1'b1;
          owner_q[tile] <= admit_tiles_claim_stream;
        end else if (release_tile) begin
          busy_q[tile] <= 1'b0;
        end
        if (claim || release_tile || resume_tile) begin
          paused_q[tile] <= 1'b0;
        end else if (pause_tile) begin
          paused_q[tile] <= 1'b1;
        end
      end
    end

    assign tiles_type[tile] = type_q[tile];
    assign tiles_type_valid[tile] = type_valid_q[tile];
    assign tiles_harvested[tile] = harvested_q[tile];
    assign tiles_busy[tile] = busy_q[tile];
    assign tiles_paused[tile] = paused_q[tile];
  end

endmodule
