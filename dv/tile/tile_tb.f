-f rtl/fz_common.f
-f dv/tile/tile.f
dv/tile/fz_tile_model_tb.sv
