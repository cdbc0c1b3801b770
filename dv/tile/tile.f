-f dv/tile/tile_core.f
dv/tile/fz_tile_clock_ctl.sv
dv/tile/fz_tile_repair_chain.sv
dv/tile/fz_tile_sram.sv
dv/tile/fz_tile_model.sv
