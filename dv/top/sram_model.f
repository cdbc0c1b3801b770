rtl/fz_pkg.sv
dv/tile/fz_tile_sram.sv
dv/top/fz_sram_tb.sv
