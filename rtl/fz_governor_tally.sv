// Sum of four tile counts

module fz_governor_tally
  import fz_pkg::*;
#(
  localparam int unsigned TILE_COUNT_W = $clog2(NUM_TILES + 1),
  localparam int unsigned TALLY_INPUTS = 4
) (
  input  logic [TALLY_INPUTS-1:0][TILE_COUNT_W-1:0] weight_tally_counts,
  output logic [TILE_COUNT_W-1:0]                   tally_weight_sum
);

  assign tally_weight_sum = weight_tally_counts[0] + weight_tally_counts[1]
                          + weight_tally_counts[2] + weight_tally_counts[3];

endmodule
