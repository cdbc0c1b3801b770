-f rtl/fz_common.f
-f dv/checkers.f
rtl/fz_lz_encoder.sv
dv/lzprog/tb_lz_encoder.sv
