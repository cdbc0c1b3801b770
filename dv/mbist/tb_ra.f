rtl/fz_pkg.sv
rtl/fz_node_ra_cam.sv
rtl/fz_node_ra_cover.sv
dv/mbist/tb_ra.sv
