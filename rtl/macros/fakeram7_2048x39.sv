// Simulation model of the 2048 x 39 fakeram macro

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int unsigned WORDS = 2048;
  localparam int unsigned BITS = 39;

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
