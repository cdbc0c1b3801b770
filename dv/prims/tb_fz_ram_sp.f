-f rtl/fz_common.f
dv/prims/tb_fz_ram_sp.sv
