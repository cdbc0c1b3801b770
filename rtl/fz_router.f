rtl/fz_router_route.sv
rtl/fz_router_vc.sv
rtl/fz_router_mcast.sv
rtl/fz_router_input.sv
rtl/fz_router_alloc.sv
rtl/fz_router_output.sv
rtl/fz_router.sv
