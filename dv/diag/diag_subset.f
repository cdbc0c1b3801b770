+define+FZ_TILE_NETLIST
-f dv/top/top_small.f
build/diag/fz_tile_core_gates.v
dv/diag/fz_diag_gates.v
dv/diag/fz_diag_egress_log.sv
build/diag/subset/fz_diag_inject.sv
