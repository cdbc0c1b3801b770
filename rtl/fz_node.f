rtl/fz_node_ingress.sv
rtl/fz_node_shifter.sv
rtl/fz_node_phase.sv
rtl/fz_node_capture.sv
rtl/fz_node_compare.sv
rtl/fz_node_regs.sv
rtl/fz_node_repair.sv
rtl/fz_node_mbist_address.sv
rtl/fz_node_mbist_data.sv
rtl/fz_node_ra_cam.sv
rtl/fz_node_ra_cover.sv
rtl/fz_node_mbist_signature.sv
rtl/fz_node_mbist_engine.sv
rtl/fz_node_mbist.sv
rtl/fz_node_resp.sv
rtl/fz_node.sv
