-f rtl/fz_common.f
-f rtl/fz_ctrl_io.f
dv/regs/tb_regs.sv
