-f rtl/fz_common.f
-f rtl/fz_node.f
-f dv/checkers.f
dv/mbist/fz_node_mbist_checker.sv
dv/mbist/fz_node_mbist_bind.sv
dv/mbist/tb_mbist.sv
