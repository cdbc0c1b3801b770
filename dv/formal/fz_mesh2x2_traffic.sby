[options]
mode bmc
depth 7
# Allow for a loaded machine, where this proof took over 9 minutes
timeout 1500

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -DFZ_SMALL -DFORMAL fz_pkg.sv fz_router_formal_gate.sv fz_rr_arb.sv fz_router_route.sv fz_router_vc.sv fz_router_mcast.sv fz_router_input.sv fz_router_alloc.sv fz_router_output.sv fz_router.sv fz_router_link_props.sv fz_mesh2x2_formal.sv --top fz_mesh2x2_formal
read_verilog -formal fz_mesh2x2_single.v
prep -top fz_mesh2x2_single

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
fz_router_link_props.sv
fz_mesh2x2_formal.sv
fz_mesh2x2_single.v
