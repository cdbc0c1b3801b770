+define+FZ_SMALL
+define+FZ_GATE_LEVEL
rtl/fz_pkg.sv
rtl/fz_reset_sync.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
-f dv/tile/tile.f
dv/fuse/fz_fuse_model.sv
dv/gate/fz_top_gate.sv
dv/top/fz_top_tb_if.sv
dv/top/fz_top_tb_pkg.sv
dv/top/fz_top_tb.sv
