-f dv/mbist/tb_ra.f
dv/formal/fz_ra_cam_props.sv
