-f rtl/fz_common.f
-f rtl/fz_ctrl_core.f
dv/stream_ctrl/tb_stream_ctrl.sv
