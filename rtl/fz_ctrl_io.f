rtl/fz_port_ingress.sv
rtl/fz_port_merge.sv
rtl/fz_port_egress.sv
rtl/fz_port_bridge.sv
rtl/fz_regs.sv
rtl/fz_tap_ctrl.sv
rtl/fz_tap_dr.sv
rtl/fz_tap_access.sv
rtl/fz_tap_inject.sv
rtl/fz_tap.sv
rtl/fz_port_egress_checker.sv
rtl/fz_port_bridge_checker.sv
rtl/fz_regs_checker.sv
rtl/fz_tap_ctrl_checker.sv
rtl/fz_tap_access_checker.sv
rtl/fz_tap_inject_checker.sv
