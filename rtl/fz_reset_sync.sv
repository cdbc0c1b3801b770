// Reset synchronizer

module fz_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  logic [STAGES-1:0] stage_q;

  // Assert at once, release after STAGES edges
  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= STAGES'({stage_q, 1'b1});
    end
  end

  // A single stage retimes a synchronized reset at a block's boundary. Its output
  // comes from the flop alone, so the block's reset tree starts at that flop and
  // the net from the root synchronizer ends at its clear pin.
  if (STAGES == 1) begin : g_retime
    assign sync_rst_n = stage_q[0];
  end else begin : g_sync
    // Hold the output low while the input is low. An input that is low from the
    // start gives the stages no falling edge, and they keep their start value
    // until the first clock edge.
    assign sync_rst_n = stage_q[STAGES-1] && async_rst_n;
  end

endmodule
