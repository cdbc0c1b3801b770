rtl/fz_pkg.sv
rtl/fz_clk_gate.sv
rtl/fz_rr_arb.sv
-f rtl/fz_router.f
dv/formal/fz_router_link_props.sv
dv/formal/fz_mesh2x2_formal.sv
dv/formal/tb_mesh2x2_props.sv
