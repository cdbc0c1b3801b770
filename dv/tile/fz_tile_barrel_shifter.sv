// Tile barrel shifter

module fz_tile_barrel_shifter
  import fz_tile_pkg::*;
(
    input  logic [       SHIFT_W-1:0] data,
    input  logic [SHIFT_AMOUNT_W-1:0] amount,
    input  logic [  SHIFT_MODE_W-1:0] mode,
    output logic [       SHIFT_W-1:0] result
);

  localparam int unsigned LEVELS = SHIFT_AMOUNT_W;

  logic               shift_right;
  logic               shift_rotate;
  logic [SHIFT_W-1:0] reversed_data;
  logic [SHIFT_W-1:0] oriented_data;
  logic               fill_bit;
  logic [SHIFT_W-1:0] level_data      [LEVELS+1];
  logic [SHIFT_W-1:0] reversed_result;

  assign shift_right  = mode[SHIFT_MODE_RIGHT];
  assign shift_rotate = mode[SHIFT_MODE_ROTATE];

  // Reverse the data for right shifts so that one left shifter serves both directions, as in
  // "Functional Units: Integer Arithmetic", section "Unifying left and right shifts"
  for (genvar position = 0; position < SHIFT_W; position++) begin : g_reverse_in
    assign reversed_data[position] = data[SHIFT_W-1-position];

    fz_tile_mux2 u_mux (
        .select(shift_right),
        .in0   (data[position]),
        .in1   (reversed_data[position]),
        .out   (oriented_data[position])
    );
  end

  // Take the fill from the edge bit that is shifted away from
  assign fill_bit = mode[SHIFT_MODE_EXTEND] & oriented_data[0];

  assign level_data[0] = oriented_data;

  // Shift left by 32, 16, 8, 4, 2 and 1 (section "Barrel shifter: decomposing the shift amount")
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned DISTANCE = 1 << (LEVELS - 1 - level);
    localparam int unsigned AMOUNT_BIT = LEVELS - 1 - level;

    for (genvar position = 0; position < SHIFT_W; position++) begin : g_position
      logic shifted_bit;

      if (position >= DISTANCE) begin : g_inner
        assign shifted_bit = level_data[level][position-DISTANCE];
      end else begin : g_edge
        fz_tile_mux2 u_wrap_mux (
            .select(shift_rotate),
            .in0   (fill_bit),
            .in1   (level_data[level][position+SHIFT_W-DISTANCE]),
            .out   (shifted_bit)
        );
      end

      fz_tile_mux2 u_mux (
          .select(amount[AMOUNT_BIT]),
          .in0   (level_data[level][position]),
          .in1   (shifted_bit),
          .out   (level_data[level+1][position])
      );
    end
  end

  // Reverse the result back for right shifts
  for (genvar position = 0; position < SHIFT_W; position++) begin : g_reverse_out
    assign reversed_result[position] = level_data[LEVELS][SHIFT_W-1-position];

    fz_tile_mux2 u_mux (
        .select(shift_right),
        .in0   (level_data[LEVELS][position]),
        .in1   (reversed_result[position]),
        .out   (result[position])
    );
  end

endmodule
