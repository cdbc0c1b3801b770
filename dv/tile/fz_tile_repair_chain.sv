// Tile repair chain model

module fz_tile_repair_chain
  import fz_tile_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         repair_si,
    input  logic                         repair_shift,
    input  logic                         repair_update,
    output logic                         repair_so,
    output logic [REPAIR_CHAIN_BITS-1:0] applied_bits,
    output logic [                 31:0] update_count
);

  logic [REPAIR_CHAIN_BITS-1:0] chain_q;

  // Shift toward position 0, which drives the serial output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
    end else if (repair_shift) begin
      chain_q <= {repair_si, chain_q[REPAIR_CHAIN_BITS-1:1]};
    end
  end

  assign repair_so = chain_q[0];

  // Apply the chain as it stood before this edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_bits <= '0;
      update_count <= '0;
    end else if (repair_update) begin
      applied_bits <= chain_q;
      update_count <= update_count + 1'b1;
    end
  end

endmodule
