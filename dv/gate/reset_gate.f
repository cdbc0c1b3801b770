+define+FZ_SMALL
rtl/fz_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
dv/gate/fz_gate_reset_tb.sv
