// Test node capture phase

module fz_node_phase (
    input logic clk,
    input logic rst_n,

    input logic [15:0] regs_capture_offset,
    input logic [ 3:0] regs_capture_period,

    output logic phase_capture_match_next
);

  logic [15:0] count_next_q;
  logic [15:0] period_mask;

  // Count cycles from reset release on the free-running clock. The flop holds
  // the count of the next cycle, so the match needs no adder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_next_q <= 16'd1;
    end else begin
      count_next_q <= count_next_q + 16'd1;
    end
  end

  // Select the low bits of the period
  always_comb begin
    for (int i = 0; i < 16; i++) begin
      period_mask[i] = (4'(i) < regs_capture_period);
    end
  end

  // Compare the next cycle's phase with the offset
  assign phase_capture_match_next = (((count_next_q ^ regs_capture_offset) & period_mask) == '0);

endmodule
