dv/tile/fz_tile_pkg.sv
dv/tile/fz_tile_prefix_cell.sv
dv/tile/fz_tile_mux2.sv
dv/tile/fz_tile_compressor42.sv
dv/tile/fz_tile_compressor42_row.sv
dv/tile/fz_tile_booth_encoder.sv
dv/tile/fz_tile_booth_select.sv
dv/tile/fz_tile_hc_adder.sv
dv/tile/fz_tile_barrel_shifter.sv
dv/tile/fz_tile_booth_multiplier.sv
dv/tile/fz_tile_core.sv
