rtl/fz_pkg.sv
rtl/fz_fifo.sv
rtl/fz_lz_encoder.sv
rtl/fz_lz_decoder.sv
rtl/fz_lz_decoder_checker.sv
dv/formal/fz_lz_roundtrip_formal.sv
dv/formal/fz_lz_roundtrip_checker.sv
dv/formal/fz_lz_token_props.sv
dv/formal/fz_lz_decoder_idle_props.sv
dv/formal/tb_lz_roundtrip.sv
