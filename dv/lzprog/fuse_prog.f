-f rtl/fz_common.f
-f dv/checkers.f
rtl/fz_lz_encoder.sv
rtl/fz_comp_fetch.sv
rtl/fz_compressor.sv
rtl/fz_fuse_word.sv
rtl/fz_fuse_prog.sv
rtl/fz_lz_encoder_checker.sv
rtl/fz_compressor_checker.sv
rtl/fz_fuse_prog_checker.sv
dv/fuse/fz_fuse_model.sv
dv/lzprog/tb_fuse_prog.sv
