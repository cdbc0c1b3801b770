[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -DFZ_SMALL -DFZ_PROOF -DFORMAL fz_pkg.sv fz_fifo.sv fz_governor_tiles.sv fz_governor_weight.sv fz_governor_admit.sv fz_governor_age.sv fz_governor.sv fz_governor_props.sv fz_governor_formal.sv --top fz_governor_formal
prep -top fz_governor_formal

[files]
../../rtl/fz_pkg.sv
../../rtl/fz_fifo.sv
../../rtl/fz_governor_tiles.sv
../../rtl/fz_governor_weight.sv
../../rtl/fz_governor_admit.sv
../../rtl/fz_governor_age.sv
../../rtl/fz_governor.sv
fz_governor_props.sv
fz_governor_formal.sv
