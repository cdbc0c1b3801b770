-f rtl/fz_common.f
-f rtl/fz_ctrl_core.f
rtl/fz_port_egress.sv
rtl/fz_port_egress_checker.sv
dv/stream_ctrl/tb_stream_ctrl.sv
