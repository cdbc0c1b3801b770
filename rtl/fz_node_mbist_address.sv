// MBIST address sequence

module fz_node_mbist_address
  import fz_pkg::*;
#(
    localparam int unsigned ROW_W = $clog2(MEM_ROWS_MAX),
    localparam int unsigned COLUMN_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Geometry of the memory under test
    input logic [   ROW_W-1:0] engine_address_row_last,
    input logic [COLUMN_W-1:0] engine_address_column_last,
    input logic [         1:0] engine_address_column_bits,

    // Element start and step
    input logic engine_address_load,
    input logic engine_address_step,
    input logic engine_address_descending,
    input logic engine_address_fast_row,

    output logic [     ROW_W-1:0] address_row,
    output logic                  address_column_odd,
    output logic [MEM_ADDR_W-1:0] address_word,
    output logic                  address_last
);

  logic [   ROW_W-1:0] row_q;
  logic [COLUMN_W-1:0] column_q;
  logic                descending_q;
  logic                fast_row_q;
  logic                row_end;
  logic                column_end;

  // Ends of the two counters in the element's direction
  assign row_end = descending_q ? (row_q == '0) : (row_q == engine_address_row_last);
  assign column_end = descending_q ? (column_q == '0) : (column_q == engine_address_column_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      column_q <= '0;
      descending_q <= 1'b0;
      fast_row_q <= 1'b0;
    end else if (engine_address_load) begin
      row_q <= engine_address_descending ? engine_address_row_last : '0;
      column_q <= engine_address_descending ? engine_address_column_last : '0;
      descending_q <= engine_address_descending;
      fast_row_q <= engine_address_fast_row;
    end else if (engine_address_step) begin
      // Step the fast counter, and the slow one when the fast one wraps
      if (fast_row_q) begin
        if (row_end) begin
          row_q <= descending_q ? engine_address_row_last : '0;
          column_q <= descending_q ? column_q - 1'b1 : column_q + 1'b1;
        end else begin
          row_q <= descending_q ? row_q - 1'b1 : row_q + 1'b1;
        end
      end else begin
        if (column_end) begin
          column_q <= descending_q ? engine_address_column_last : '0;
          row_q <= descending_q ? row_q - 1'b1 : row_q + 1'b1;
        end else begin
          column_q <= descending_q ? column_q - 1'b1 : column_q + 1'b1;
        end
      end
    end
  end

  assign address_row = row_q;
  assign address_column_odd = column_q[0];
  assign address_word = (MEM_ADDR_W'(row_q) << engine_address_column_bits) | MEM_ADDR_W'(column_q);
  assign address_last = row_end && column_end;

endmodule
