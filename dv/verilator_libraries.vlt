`verilator_config

// A library's wrapper presents every output as combinational from every input,
// so the node and the tile core form loops with the hub and the tile model that
// the RTL does not have (the node's ready and flit ports, the tile's control and
// status). The model settles them by evaluating again. Real loops in the RTL are
// refused by the elaboration check, and a flat build reports every loop.
lint_off -rule UNOPTFLAT -file "*/lib_fz_node/fz_node.sv"
lint_off -rule UNOPTFLAT -file "*/lib_fz_tile_core/fz_tile_core.sv"
lint_off -rule UNOPTFLAT -file "*rtl/fz_cluster_tile.sv"
lint_off -rule UNOPTFLAT -file "*rtl/fz_hub*.sv"
lint_off -rule UNOPTFLAT -file "*rtl/fz_mesh.sv" -match "*tile_*"
lint_off -rule UNOPTFLAT -file "*rtl/fz_top.sv" -match "*tile_*"
lint_off -rule UNOPTFLAT -file "*dv/tile/fz_tile_model.sv"
lint_off -rule UNOPTFLAT -file "*dv/top/fz_top_tb.sv"
