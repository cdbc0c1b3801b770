// Hub checker binding

bind fz_hub fz_hub_checker #(
  .SPAN(SPAN)
) u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .router_hub_flit  (router_hub_flit),
  .hub_router_credit(hub_router_credit),
  .hub_router_flit  (hub_router_flit),
  .router_hub_credit(router_hub_credit),
  .hub_node_flit    (hub_node_flit),
  .node_hub_ready   (node_hub_ready),
  .node_hub_flit    (node_hub_flit),
  .hub_node_ready   (hub_node_ready),
  .port_source_take (port_source_take),
  .ucast_in_ready   (ucast_in_ready),
  .mcast_count      (mcast_count),
  .merge_count      (merge_count),
  .merge_credits    (merge_credits),
  .merge_push_valid (u_merge.stage_valid_q),
  .merge_push_ready (u_merge.fifo_in_ready)
);
