-f rtl/fz_common.f
-f rtl/fz_ctrl_core.f
dv/governor/tb_governor.sv
