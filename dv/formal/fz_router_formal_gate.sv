// Clock gate stand-in for the router proof

// The proof runs on one clock, so the gate passes it on and every input port
// is clocked each cycle. The gate enables are covered in simulation only.
module fz_clk_gate (
    input  logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic enable,
    input  logic test_enable,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic gated_clk
);

  assign gated_clk = clk;

endmodule
