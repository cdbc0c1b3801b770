[options]
mode bmc
depth 30

[engines]
smtbmc yices
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL fz_pkg.sv fz_fifo.sv fz_lz_encoder.sv fz_lz_decoder.sv fz_lz_roundtrip_formal.sv --top fz_lz_roundtrip_formal
prep -top fz_lz_roundtrip_formal

[files]
../../rtl/fz_pkg.sv
../../rtl/fz_fifo.sv
../../rtl/fz_lz_encoder.sv
../../rtl/fz_lz_decoder.sv
fz_lz_roundtrip_formal.sv
