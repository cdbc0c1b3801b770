[options]
mode bmc
depth 21
timeout 3000

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL fz_pkg.sv fz_lz_decoder.sv fz_lz_decode_formal.sv --top fz_lz_decode_formal
prep -top fz_lz_decode_formal

[files]
../../rtl/fz_pkg.sv
../../rtl/fz_lz_decoder.sv
fz_lz_decode_formal.sv
