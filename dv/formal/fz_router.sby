[tasks]
bmc

# Bounded proof of router (0,0) of a 2 x 2 mesh, 8 cycles from reset.
# Eight cycles let at most four flits leave by one output, so the bound is too
# short to show a credit overrun of a 5-flit VC. A depth of 10 did not finish
# within 45 minutes with smtbmc yices.
[options]
mode bmc
depth 8
# Allow for a loaded machine, where this proof takes over twice its time alone
timeout 1200

[engines]
abc bmc3

[script]
read_slang --no-synthesis-define -DFORMAL fz_pkg.sv fz_router_formal_gate.sv fz_rr_arb.sv fz_router_route.sv fz_router_vc.sv fz_router_mcast.sv fz_router_input.sv fz_router_alloc.sv fz_router_output.sv fz_router.sv fz_router_formal.sv --top fz_router_formal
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
