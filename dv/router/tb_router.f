-f rtl/fz_common.f
-f rtl/fz_router.f
-f dv/router/fz_router_checker.f
dv/router/tb_router_mesh.sv
dv/router/tb_router_2x2.sv
dv/router/tb_router_4x4.sv
dv/router/tb_router_chain.sv
