[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang --no-synthesis-define --unroll-limit=100000 -DFORMAL fz_pkg.sv fz_node_ra_cam.sv fz_node_ra_cover.sv fz_ra_formal.sv --top fz_ra_formal
prep -top fz_ra_formal

[files]
../../rtl/fz_pkg.sv
../../rtl/fz_node_ra_cam.sv
../../rtl/fz_node_ra_cover.sv
fz_ra_formal.sv
