rtl/fz_pkg.sv
rtl/fz_lz_decoder.sv
rtl/fz_lz_decoder_checker.sv
dv/boot/tb_lz_decoder.sv
