-f rtl/fz_common.f
dv/prims/tb_fz_clock_reset.sv
