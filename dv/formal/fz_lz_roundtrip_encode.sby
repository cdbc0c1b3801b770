[options]
mode bmc
depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL -DFZ_LZ_ENCODE_ONLY fz_pkg.sv fz_fifo.sv fz_lz_encoder.sv fz_lz_decoder.sv fz_lz_roundtrip_formal.sv fz_lz_token_props.sv fz_lz_decoder_idle_props.sv --top fz_lz_roundtrip_formal
prep -top fz_lz_roundtrip_formal

[files]
../../rtl/fz_pkg.sv
../../rtl/fz_fifo.sv
../../rtl/fz_lz_encoder.sv
../../rtl/fz_lz_decoder.sv
fz_lz_roundtrip_formal.sv
fz_lz_token_props.sv
fz_lz_decoder_idle_props.sv
