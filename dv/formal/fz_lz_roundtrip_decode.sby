[options]
mode bmc
depth 21
timeout 3000

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL -G FREE_STREAM=1 fz_pkg.sv fz_lz_decoder.sv fz_lz_roundtrip_formal.sv --top fz_lz_roundtrip_formal
prep -top fz_lz_roundtrip_formal

[files]
../../rtl/fz_pkg.sv
../../rtl/fz_lz_decoder.sv
fz_lz_roundtrip_formal.sv
