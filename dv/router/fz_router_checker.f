dv/router/fz_router_checker.sv
dv/router/fz_router_vc_checker.sv
dv/router/fz_router_mcast_checker.sv
dv/router/fz_router_bind.sv
