// Governor admission in age order

module fz_governor_admit
  import fz_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  // Streams whose weight is known
  input  logic                             weight_valid,
  input  logic [STREAM_W-1:0]              weight_stream,

  // Admission stopped (before repair-done, while the budget comes down, or while a paused
  // stream waits to resume)
  input  logic                             gov_admit_hold,

  // Streams passed over for AGE_LIMIT admissions
  input  logic [STREAMS-1:0]               gov_aged,

  // Admission of the previous cycle ages a stream, whose pass shows next cycle
  input  logic                             gov_aging,

  // Stream parameters
  input  fz_mcast_addr_t [STREAMS-1:0]     gov_addr,
  input  logic [STREAMS-1:0][BUDGET_W-1:0] gov_weight,

  // Checks against the totals and the live budget, of every stream's weight and of the
  // examined stream (admit_weight)
  input  logic [STREAMS-1:0]               gov_weight_fit,
  input  logic                             gov_admit_fits,
  input  logic                             gov_over_budget,

  // Tiles or weight given back this cycle
  input  logic                             gov_release_valid,

  // Oldest of the streams still to examine, from the age matrix
  output logic [STREAMS-1:0]               admit_age_candidate,
  input  logic [STREAMS-1:0]               age_admit_pick,

  // Tile table
  input  logic [NUM_TILES-1:0][3:0]        tiles_type,
  input  logic [NUM_TILES-1:0]             tiles_type_valid,
  input  logic [NUM_TILES-1:0]             tiles_busy,
  input  logic [NUM_TILES-1:0]             tiles_paused,

  // Admission
  output logic                             admit_valid,
  output logic [STREAM_W-1:0]              admit_stream,
  output logic [BUDGET_W-1:0]              admit_weight,
  output logic [NUM_TILES-1:0]             admit_set,

  // Aged stream examined, flagged when it cannot block
  output logic                             admit_flag_valid,
  output logic [STREAM_W-1:0]              admit_flag_stream,
  output logic                             admit_flag_value
);

  logic [STREAMS-1:0]    listed_q;
  logic [STREAMS-1:0]    tried_before_q;
  logic                  release_q;
  logic                  pick_valid_q;
  logic [STREAMS-1:0]    pick_onehot_q;

  logic                  check_valid_q;
  logic [STREAM_W-1:0]   check_stream_q;
  logic [NUM_TILES-1:0]  check_set_q;
  logic [BUDGET_W-1:0]   check_weight_q;
  logic                  check_aged_q;

  logic [STREAMS-1:0]    weight_fit;
  logic                  pick_found;
  logic [STREAM_W-1:0]   pick_stream;
  logic                  pick_listed;
  logic [BUDGET_W-1:0]   pick_weight;
  logic                  pick_aged;
  logic [NUM_TILES-1:0]  pick_set;
  fz_mcast_addr_t        pick_addr;
  logic                  remove_q;
  logic                  block_q;
  logic                  empty_q;
  logic                  restart_q;
  logic                  round_over;
  logic [STREAMS-1:0]    tried_so_far;
  logic [STREAMS-1:0]    tried;
  logic                  remove;
  logic                  conflict;
  logic                  fits;
  logic                  flagged;
  logic                  block;

  // Streams that fit the budget left, by weight alone
  assign weight_fit = gov_weight_fit;

  // Examine the oldest listed stream not yet tried in this round. A stream that does not fit
  // by weight is left out unless it is aged, because an aged stream must be seen to block.
  // A candidate always has an oldest one, because the age matrix orders every opened stream,
  // so the search for any candidate skips the age pick.
  assign admit_age_candidate = listed_q & ~tried & (weight_fit | gov_aged);
  assign pick_found = (admit_age_candidate != '0);

  // Read the picked stream by its one-hot, so the pick reaches a register without an encoder
  always_comb begin
    pick_stream = onehot_stream(pick_onehot_q);
    pick_listed = 1'b0;
    pick_weight = onehot_weight(pick_onehot_q, gov_weight);
    pick_aged = 1'b0;
    pick_addr = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      pick_listed |= pick_onehot_q[stream] && listed_q[stream];
      pick_aged |= pick_onehot_q[stream] && gov_aged[stream];
      pick_addr |= gov_addr[stream] & {$bits(fz_mcast_addr_t){pick_onehot_q[stream]}};
    end
  end

  // Tile set of the picked stream

  always_comb begin
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      logic [COORD_W-1:0] tx;
      logic [COORD_W-1:0] ty;
      tx = COORD_W'(tile % TILE_GRID_DIM);
      ty = COORD_W'(tile / TILE_GRID_DIM);
      pick_set[tile] = (tx >= pick_addr.tx0) && (tx <= pick_addr.tx1)
                    && (ty >= pick_addr.ty0) && (ty <= pick_addr.ty1)
                    && tiles_type_valid[tile]
                    && ((pick_addr.tile_type == TILE_TYPE_ANY)
                        || (tiles_type[tile] == pick_addr.tile_type));
    end
  end

  // Check against the live busy map and totals
  assign conflict = ((check_set_q & tiles_busy) != '0);
  assign fits = gov_admit_fits;
  assign remove = check_valid_q && listed_q[check_stream_q] && !gov_admit_hold && !conflict && fits;

  // An aged stream that is not admitted sends the walk back to the oldest stream, unless it
  // is over the live budget or needs a tile of a paused stream
  assign flagged = gov_over_budget || ((check_set_q & tiles_paused) != '0);
  assign block = check_valid_q && listed_q[check_stream_q] && check_aged_q && !flagged && !remove;

  assign admit_flag_valid = check_valid_q && listed_q[check_stream_q];
  assign admit_flag_stream = check_stream_q;
  assign admit_flag_value = check_aged_q && flagged;

  assign admit_valid = remove;
  assign admit_stream = check_stream_q;
  assign admit_weight = check_weight_q;
  assign admit_set = check_set_q;

  // Start a new round from the oldest stream after an admission, a block or a release, and
  // when every candidate has been tried. Admissions, blocks and empty rounds clear the tried
  // streams through registered flags in the next cycle, which gives the same candidates as
  // clearing the register and keeps these decisions off the 64 flops. An admission that ages
  // a stream starts the round a cycle later, once the pass shows, and its first pick is
  // dropped, so the walk cannot pass over the newly aged stream.
  assign round_over = remove_q || block_q || empty_q || restart_q;
  assign tried = round_over ? '0 : tried_so_far;

  // Add the pick of the previous cycle from its own register, so the age pick does not reach
  // the tried streams in the cycle it is made. A release of that cycle cleared them.
  assign tried_so_far = tried_before_q | (pick_onehot_q & {STREAMS{!release_q}});

  // Listed streams and the streams tried in this round
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
      tried_before_q <= '0;
      release_q <= 1'b0;
      remove_q <= 1'b0;
      block_q <= 1'b0;
      empty_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      remove_q <= remove;
      restart_q <= gov_aging;
      block_q <= block;
      empty_q <= !pick_found;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (weight_valid && (weight_stream == STREAM_W'(stream))) begin
          listed_q[stream] <= 1'b1;
        end else if (remove && (check_stream_q == STREAM_W'(stream))) begin
          listed_q[stream] <= 1'b0;
        end
      end
      tried_before_q <= gov_release_valid ? '0 : tried;
      release_q <= gov_release_valid;
    end
  end

  // Pick, then tile set and weight of the picked stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_onehot_q <= '0;
      check_valid_q <= 1'b0;
      check_stream_q <= '0;
      check_weight_q <= '0;
      check_aged_q <= 1'b0;
    end else begin
      pick_valid_q <= pick_found && !remove && !block && !gov_release_valid && !gov_aging;
      pick_onehot_q <= age_admit_pick;
      check_valid_q <= pick_valid_q && !remove && !block && !gov_release_valid && pick_listed;
      check_stream_q <= pick_stream;
      check_weight_q <= pick_weight;
      check_aged_q <= pick_aged;
    end
  end

  always_ff @(posedge clk) begin
    check_set_q <= pick_set;
  end

endmodule
