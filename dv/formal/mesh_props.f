-f dv/mesh/tb_mesh.f
dv/formal/fz_router_link_props.sv
