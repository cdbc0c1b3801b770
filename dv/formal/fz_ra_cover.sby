[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define --unroll-limit=100000 -DFORMAL fz_pkg.sv fz_ra_proof_pkg.sv fz_node_ra_cover.sv fz_ra_cover_formal.sv --top fz_ra_cover_formal
prep -top fz_ra_cover_formal

[files]
../../rtl/fz_pkg.sv
../../rtl/fz_node_ra_cover.sv
fz_ra_proof_pkg.sv
fz_ra_cover_formal.sv
