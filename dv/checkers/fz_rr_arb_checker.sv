// Round-robin arbiter checker

module fz_rr_arb_checker #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  logic out_of_reset_q;

  // Track reset, including pulses that fall between two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Grant shape
  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("fz_rr_arb: grant %b is not one-hot", grant);

  grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("fz_rr_arb: grant %b without request %b", grant, request);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0))
  else $error("fz_rr_arb: requests %b left without grant", request);

  // Advancing hands the grant on
  advance_moves_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && $onehot(grant) && $onehot(request) ##1 out_of_reset_q && (request == $past(request)) |-> grant == $past(grant))
  else $error("fz_rr_arb: lone requester lost its grant");

  not_twice_with_rivals :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && (grant != '0) && ((request & ~grant) != '0) ##1 out_of_reset_q && (request == $past(request))
      |-> grant != $past(grant))
  else $error("fz_rr_arb: same winner twice while others wait");

endmodule

bind fz_rr_arb fz_rr_arb_checker #(
    .N(N)
) u_fz_rr_arb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
