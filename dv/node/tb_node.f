-f rtl/fz_common.f
-f rtl/fz_node.f
-f dv/checkers.f
-f dv/node/fz_node_checker.f
-f dv/tile/tile.f
dv/node/tb_node.sv
