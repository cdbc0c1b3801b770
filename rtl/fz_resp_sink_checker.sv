// Response sink checker

`ifndef SYNTHESIS

module fz_resp_sink_checker
  import fz_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input fz_flit_t           mesh_ctrl_flit,
  input fz_flit_t           flit_q,
  input fz_credit_t         ctrl_mesh_credit,
  input logic               sink_egress_valid,
  input logic [FLIT_W-1:0]  sink_egress_data,
  input logic               sink_egress_last,
  input logic               sink_egress_reserved,
  input logic [6:0]         egress_sink_free
);

  logic in_packet_q;

  // Skip the first clock edge: a start with the reset already low gives the flops
  // no reset event before it. Testbench code, so the start value is declared.
  logic started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Responses arrive on their own VC
  a_resp_vc: assert property (@(posedge clk) disable iff (!rst_n)
    mesh_ctrl_flit.valid |-> (mesh_ctrl_flit.vc == VC_RESP));

  // One credit for every flit taken, in the cycle after it arrives
  a_credit: assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_mesh_credit == (flit_q.valid ? fz_credit_t'(1 << flit_q.vc) : '0));
  a_credit_reset: assert property (@(posedge clk) !rst_n && started_q |-> (ctrl_mesh_credit == '0));

  // A packet pushed without reserved room fits whole at its head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (sink_egress_valid) begin
      in_packet_q <= !sink_egress_last;
    end
  end

  a_egress_fits: assert property (@(posedge clk) disable iff (!rst_n)
    sink_egress_valid && !in_packet_q && !sink_egress_reserved
    |-> (32'(egress_sink_free) >= 32'(sink_egress_data[28:26]) + 32'd1));
  a_reserved_head: assert property (@(posedge clk) disable iff (!rst_n)
    sink_egress_reserved |-> sink_egress_valid && !in_packet_q);

endmodule

bind fz_resp_sink fz_resp_sink_checker u_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .mesh_ctrl_flit      (mesh_ctrl_flit),
  .flit_q              (flit_q),
  .ctrl_mesh_credit    (ctrl_mesh_credit),
  .sink_egress_valid   (sink_egress_valid),
  .sink_egress_data    (sink_egress_data),
  .sink_egress_last    (sink_egress_last),
  .sink_egress_reserved(sink_egress_reserved),
  .egress_sink_free    (egress_sink_free)
);

`endif
