dv/node/fz_node_checker.sv
dv/node/fz_node_bind.sv
