// Tile scan-wrapped arithmetic core

module fz_tile_core
  import fz_tile_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [TILE_CHAINS-1:0] scan_in,
    input  logic                   scan_enable,
    input  logic                   shift_strobe,
    input  logic                   capture_pulse,
    output logic [TILE_CHAINS-1:0] scan_out
);

  logic          [SCAN_CELLS-1:0] cells_q;
  logic          [SCAN_CELLS-1:0] cells_shifted;
  logic          [SCAN_CELLS-1:0] cells_captured;
  fz_tile_scan_t                  cells;
  fz_tile_scan_t                  captured;
  logic                           shift_enable;
  logic                           capture_enable;

  logic          [     ADD_W-1:0] add_operand_b;
  logic          [     ADD_W-1:0] add_sum;
  logic                           add_carry_out;
  logic          [   SHIFT_W-1:0] shift_result;
  logic          [ PRODUCT_W-1:0] mul_product;

  assign cells = fz_tile_scan_t'(cells_q);

  // Add with optional inversion of the second operand
  assign add_operand_b = cells.add_b ^ {ADD_W{cells.add_invert_b}};

  fz_tile_hc_adder #(
      .WIDTH(ADD_W)
  ) u_adder (
      .operand_a(cells.add_a),
      .operand_b(add_operand_b),
      .carry_in (cells.add_carry_in),
      .sum      (add_sum),
      .carry_out(add_carry_out)
  );

  fz_tile_barrel_shifter u_shifter (
      .data  (cells.shift_data),
      .amount(cells.shift_amount),
      .mode  (cells.shift_mode),
      .result(shift_result)
  );

  fz_tile_booth_multiplier u_multiplier (
      .operand_a(cells.mul_a),
      .operand_b(cells.mul_b),
      .a_signed (cells.mul_a_signed),
      .b_signed (cells.mul_b_signed),
      .product  (mul_product)
  );

  // Load results into the output cells and keep the operand cells
  always_comb begin
    captured = cells;
    captured.add_sum = add_sum;
    captured.add_carry_out = add_carry_out;
    captured.add_overflow = ~(cells.add_a[ADD_W-1] ^ add_operand_b[ADD_W-1])
                            & (cells.add_a[ADD_W-1] ^ add_sum[ADD_W-1]);
    captured.add_zero = ~|add_sum;
    captured.shift_result = shift_result;
    captured.mul_product = mul_product;
  end

  assign cells_captured = captured;

  // Move every chain one cell toward scan_out
  for (genvar chain = 0; chain < TILE_CHAINS; chain++) begin : g_chain
    assign cells_shifted[chain*CHAIN_LENGTH+:CHAIN_LENGTH] = {
      scan_in[chain], cells_q[chain*CHAIN_LENGTH+1+:CHAIN_LENGTH-1]
    };
    assign scan_out[chain] = cells_q[chain*CHAIN_LENGTH];
  end

  // Shift wins over capture, and a capture pulse during shift is ignored
  assign shift_enable   = scan_enable & shift_strobe;
  assign capture_enable = capture_pulse & ~scan_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_q <= '0;
    end else if (shift_enable) begin
      cells_q <= cells_shifted;
    end else if (capture_enable) begin
      cells_q <= cells_captured;
    end
  end

endmodule
