// Simulation model of the 256 x 32 fakeram macro

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned BITS = 32;

  logic [BITS-1:0] storage_q[WORDS];

  // Read or write one row. The output is left unknown after a write or an idle cycle
  // because the macro does not specify it.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
