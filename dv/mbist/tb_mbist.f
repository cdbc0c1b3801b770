-f rtl/fz_common.f
-f rtl/fz_node.f
-f dv/checkers.f
dv/mbist/tb_mbist.sv
