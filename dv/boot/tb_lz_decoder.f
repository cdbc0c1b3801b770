rtl/fz_pkg.sv
rtl/fz_lz_decoder.sv
dv/boot/tb_lz_decoder.sv
