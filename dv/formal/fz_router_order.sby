[options]
mode bmc
depth 7
timeout 1200

[engines]
abc bmc3

[script]
read_slang --no-synthesis-define -DFORMAL -G WATCH_PACKET=1 fz_pkg.sv fz_router_formal_gate.sv fz_rr_arb.sv fz_router_route.sv fz_router_vc.sv fz_router_mcast.sv fz_router_input.sv fz_router_alloc.sv fz_router_output.sv fz_router.sv fz_router_formal.sv --top fz_router_formal
prep -top fz_router_formal

[files]
../../rtl/fz_pkg.sv
fz_router_formal_gate.sv
../../rtl/fz_rr_arb.sv
../../rtl/fz_router_route.sv
../../rtl/fz_router_vc.sv
../../rtl/fz_router_mcast.sv
../../rtl/fz_router_input.sv
../../rtl/fz_router_alloc.sv
../../rtl/fz_router_output.sv
../../rtl/fz_router.sv
fz_router_formal.sv
