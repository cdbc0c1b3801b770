// Router checker binding

bind fz_router fz_router_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .link_router_flit    (link_router_flit),
    .router_link_credit  (router_link_credit),
    .router_link_flit    (router_link_flit),
    .output_input_owned  (output_input_owned),
    .output_input_credits(output_input_credits),
    .alloc_output_valid  (alloc_output_valid),
    .alloc_output_input  (alloc_output_input),
    .alloc_output_slot   (alloc_output_slot),
    .alloc_output_vc     (alloc_output_vc),
    .alloc_output_head   (alloc_output_head),
    .alloc_output_tail   (alloc_output_tail),
    .input_output_slots  (input_output_slots)
);
