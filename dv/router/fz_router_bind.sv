// Router checker binding

bind fz_router fz_router_checker u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .link_router_flit       (link_router_flit),
    .router_link_credit     (router_link_credit),
    .router_link_flit       (router_link_flit),
    .link_router_credit     (link_router_credit),
    .output_input_owned_next(output_input_owned_next),
    .output_input_room_next (output_input_room_next),
    .alloc_output_valid     (alloc_output_valid),
    .alloc_output_input     (alloc_output_input),
    .alloc_output_slot      (alloc_output_slot),
    .alloc_output_vc        (alloc_output_vc),
    .alloc_output_head      (alloc_output_head),
    .alloc_output_tail      (alloc_output_tail),
    .input_output_slots     (input_output_slots)
);

bind fz_router_vc fz_router_vc_checker #(
    .VC   (VC),
    .DEPTH(DEPTH)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .slot_ports_q        (slot_ports_q),
    .slot_productive_q   (slot_productive_q),
    .read_ptr_q          (read_ptr_q),
    .count_q             (count_q),
    .active_q            (active_q),
    .out_port_q          (out_port_q),
    .out_vc_q            (out_vc_q),
    .output_vc_owned_next(output_vc_owned_next),
    .output_vc_room_next (output_vc_room_next),
    .vc_input_request    (vc_input_request),
    .vc_input_any_request(vc_input_any_request),
    .vc_input_out_vc     (vc_input_out_vc),
    .input_vc_grant      (input_vc_grant)
);

bind fz_router_mcast fz_router_mcast_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .slot_q                 (slot_q),
    .slot_ports_q           (slot_ports_q),
    .free_ptr_q             (free_ptr_q),
    .count_q                (count_q),
    .ahead_q                (ahead_q),
    .branch_slot_q          (branch_slot_q),
    .branch_active_q        (branch_active_q),
    .branch_done_q          (branch_done_q),
    .output_mcast_owned_next(output_mcast_owned_next),
    .output_mcast_room_next (output_mcast_room_next),
    .mcast_input_request    (mcast_input_request),
    .mcast_input_any_request(mcast_input_any_request)
);
