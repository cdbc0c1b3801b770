dv/router/fz_router_checker.sv
dv/router/fz_router_bind.sv
