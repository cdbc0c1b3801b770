-f rtl/fz_common.f
-f dv/checkers.f
rtl/fz_lz_encoder.sv
rtl/fz_lz_encoder_checker.sv
dv/lzprog/tb_lz_encoder.sv
