// Bound cover modules of the coverage builds
dv/coverage/fz_port_bridge_cover.sv
dv/coverage/fz_resp_sink_cover.sv
dv/coverage/fz_stream_ingress_cover.sv
dv/coverage/fz_governor_cover.sv
dv/coverage/fz_tap_inject_cover.sv
dv/coverage/fz_node_shifter_cover.sv
dv/coverage/fz_node_compare_cover.sv
dv/coverage/fz_node_capture_cover.sv
dv/coverage/fz_node_repair_cover.sv
dv/coverage/fz_coverage_cycles.sv
