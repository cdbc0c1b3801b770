// Tile model definitions

package fz_tile_pkg;

  // Scan chains
  localparam int unsigned TILE_CHAINS = fz_pkg::SCAN_CHANNELS;
  localparam int unsigned CHAIN_LENGTH = 38;
  localparam int unsigned SCAN_CELLS = TILE_CHAINS * CHAIN_LENGTH;

  // Arithmetic widths
  localparam int unsigned ADD_W = 32;
  localparam int unsigned SHIFT_W = 64;
  localparam int unsigned SHIFT_AMOUNT_W = 6;
  localparam int unsigned SHIFT_MODE_W = 3;
  localparam int unsigned MUL_W = 16;
  localparam int unsigned PRODUCT_W = 2 * MUL_W;

  // Shift mode bits
  localparam int unsigned SHIFT_MODE_RIGHT = 0;
  localparam int unsigned SHIFT_MODE_ROTATE = 1;
  localparam int unsigned SHIFT_MODE_EXTEND = 2;

  // Scan cells, last member at vector bit 0
  typedef struct packed {
    logic [PRODUCT_W-1:0]      mul_product;
    logic                      mul_b_signed;
    logic                      mul_a_signed;
    logic [MUL_W-1:0]          mul_b;
    logic [MUL_W-1:0]          mul_a;
    logic [SHIFT_W-1:0]        shift_result;
    logic [SHIFT_MODE_W-1:0]   shift_mode;
    logic [SHIFT_AMOUNT_W-1:0] shift_amount;
    logic [SHIFT_W-1:0]        shift_data;
    logic                      add_zero;
    logic                      add_overflow;
    logic                      add_carry_out;
    logic [ADD_W-1:0]          add_sum;
    logic                      add_invert_b;
    logic                      add_carry_in;
    logic [ADD_W-1:0]          add_b;
    logic [ADD_W-1:0]          add_a;
  } fz_tile_scan_t;

  // Clock controller answers
  typedef enum logic [1:0] {
    CAPTURE_NORMAL = 2'd0,
    CAPTURE_NEVER  = 2'd1,
    CAPTURE_LATE   = 2'd2
  } fz_capture_mode_e;

  localparam int unsigned CAPTURE_DELAY_W = 16;

  // Repair chain
  localparam int unsigned REPAIR_CHAIN_BITS = fz_pkg::REPAIR_FIELD_BITS;

endpackage
