rtl/fz_port_ingress.sv
rtl/fz_port_merge.sv
rtl/fz_port_egress.sv
rtl/fz_port_bridge.sv
rtl/fz_regs.sv
rtl/fz_tap.sv
rtl/fz_port_egress_checker.sv
rtl/fz_port_bridge_checker.sv
rtl/fz_regs_checker.sv
