[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFZ_SMALL -DFZ_PROOF -DFZ_PROOF_NARROW -DFORMAL -DFZ_GOVERNOR_BUDGET fz_pkg.sv fz_fifo.sv fz_governor_tiles.sv fz_governor_queue.sv fz_governor_tally.sv fz_governor_weight.sv fz_governor_admit.sv fz_governor_age.sv fz_governor_decrease.sv fz_governor_release.sv fz_governor_timeout.sv fz_governor_fit.sv fz_governor_totals.sv fz_governor.sv fz_governor_props.sv fz_governor_formal.sv --top fz_governor_formal
prep -top fz_governor_formal
flatten
# Free the completion timeout, the pass counts, the tile table outputs and the weight
# results. Each cut signal may then take any value in any cycle, which covers every
# value the logic could give it, so a pass still holds for the real logic.
cutpoint fz_governor_formal/u_governor.u_timeout.scan_valid_q fz_governor_formal/u_governor.pass_q
cutpoint fz_governor_formal/u_governor.u_tiles.busy_q fz_governor_formal/u_governor.u_tiles.paused_q fz_governor_formal/u_governor.u_tiles.type_q fz_governor_formal/u_governor.u_tiles.type_valid_q
cutpoint fz_governor_formal/u_governor.u_weight.result_tiles_q fz_governor_formal/u_governor.u_weight.result_weight_q
opt_clean

[files]
../../rtl/fz_pkg.sv
../../rtl/fz_fifo.sv
../../rtl/fz_governor_tiles.sv
../../rtl/fz_governor_queue.sv
../../rtl/fz_governor_tally.sv
../../rtl/fz_governor_weight.sv
../../rtl/fz_governor_admit.sv
../../rtl/fz_governor_age.sv
../../rtl/fz_governor_decrease.sv
../../rtl/fz_governor_release.sv
../../rtl/fz_governor_timeout.sv
../../rtl/fz_governor_fit.sv
../../rtl/fz_governor_totals.sv
../../rtl/fz_governor.sv
fz_governor_props.sv
fz_governor_formal.sv
