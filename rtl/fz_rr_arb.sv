// Round-robin arbiter

module fz_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] priority_mask_q;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // Pick the lowest requester at or above the pointer, else the lowest overall
  assign masked_request = request & priority_mask_q;
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request & (~request + 1'b1);
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;

  // Move the pointer just past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      priority_mask_q <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
