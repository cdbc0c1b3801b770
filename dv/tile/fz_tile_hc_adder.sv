// Tile Han-Carlson adder

module fz_tile_hc_adder #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0] operand_a,
    input  logic [WIDTH-1:0] operand_b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int unsigned EVEN_LEVELS = $clog2(WIDTH);
  localparam int unsigned LEVELS = EVEN_LEVELS + 1;

  logic [WIDTH-1:0] bit_generate;
  logic [WIDTH-1:0] bit_propagate;
  logic [WIDTH-1:0] level_generate [LEVELS+1];
  logic [WIDTH-1:0] level_propagate[LEVELS+1];
  logic [  WIDTH:0] carry;

  // Form bit generate and propagate
  assign bit_generate  = operand_a & operand_b;
  assign bit_propagate = operand_a ^ operand_b;

  // Fold the carry-in into bit 0
  fz_tile_prefix_cell u_carry_in_cell (
      .upper_generate (bit_generate[0]),
      .upper_propagate(bit_propagate[0]),
      .lower_generate (carry_in),
      .lower_propagate(1'b0),
      .group_generate (level_generate[0][0]),
      .group_propagate(level_propagate[0][0])
  );

  assign level_generate[0][WIDTH-1:1]  = bit_generate[WIDTH-1:1];
  assign level_propagate[0][WIDTH-1:1] = bit_propagate[WIDTH-1:1];

  // Build the Kogge-Stone tree over even bits, then finish odd bits in one level, as in
  // "Functional Units: Integer Arithmetic", section "Han-Carlson adder"
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    for (genvar position = 0; position < WIDTH; position++) begin : g_position
      localparam bit IS_EVEN = (position % 2) == 0;
      localparam int unsigned SPAN = 1 << (level - 1);
      localparam bit EVEN_CELL = IS_EVEN && (level <= EVEN_LEVELS) && (position >= SPAN);
      localparam bit ODD_CELL = !IS_EVEN && (level == LEVELS);

      if (EVEN_CELL) begin : g_even_cell
        fz_tile_prefix_cell u_cell (
            .upper_generate (level_generate[level-1][position]),
            .upper_propagate(level_propagate[level-1][position]),
            .lower_generate (level_generate[level-1][position-SPAN]),
            .lower_propagate(level_propagate[level-1][position-SPAN]),
            .group_generate (level_generate[level][position]),
            .group_propagate(level_propagate[level][position])
        );
      end else if (ODD_CELL) begin : g_odd_cell
        fz_tile_prefix_cell u_cell (
            .upper_generate (level_generate[level-1][position]),
            .upper_propagate(level_propagate[level-1][position]),
            .lower_generate (level_generate[level-1][position-1]),
            .lower_propagate(level_propagate[level-1][position-1]),
            .group_generate (level_generate[level][position]),
            .group_propagate(level_propagate[level][position])
        );
      end else begin : g_pass
        assign level_generate[level][position]  = level_generate[level-1][position];
        assign level_propagate[level][position] = level_propagate[level-1][position];
      end
    end
  end

  // Form carries and sum
  assign carry[0] = carry_in;
  assign carry[WIDTH:1] = level_generate[LEVELS];
  assign sum = bit_propagate ^ carry[WIDTH-1:0];
  assign carry_out = carry[WIDTH];

endmodule
