-f rtl/fz_common.f
-f rtl/fz_ctrl_io.f
-f rtl/fz_ctrl_core.f
-f rtl/fz_router.f
-f rtl/fz_node.f
-f rtl/fz_hub.f
rtl/fz_mesh.sv
rtl/fz_mesh_checker.sv
rtl/fz_top.sv
