-f rtl/fz_small.f
-f dv/checkers.f
-f dv/node/fz_node_checker.f
-f dv/tile/tile.f
dv/fuse/fz_fuse_model.sv
dv/top/fz_top_tb_if.sv
dv/top/fz_top_tb_pkg.sv
dv/top/fz_top_tb.sv
