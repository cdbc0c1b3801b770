-f rtl/fz_common.f
-f rtl/fz_router.f
-f rtl/fz_hub.f
rtl/fz_mesh.sv
rtl/fz_mesh_checker.sv
-f dv/checkers.f
-f dv/hub/fz_hub_checker.f
-f dv/router/fz_router_checker.f
dv/mesh/tb_mesh_pkg.sv
dv/mesh/fz_node_standin.sv
dv/mesh/tb_mesh.sv
