-f rtl/fz_common.f
-f rtl/fz_ctrl_io.f
dv/port_bridge/tb_port_bridge.sv
