`verilator_config

// The package holds constants for every unit, and a build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fz_pkg.sv"

// The last synchronizer stage is both the next stage's data and the reset of the
// logic it serves, which is how a reset synchronizer works.
lint_off -rule SYNCASYNCNET -file "*rtl/fz_reset_sync.sv"

// An output that an instance does not use is written as .name() so the port list stays
// complete.
lint_off -rule PINCONNECTEMPTY

// tile_index keeps only the coordinate bits that the build's grid needs, so the
// small build leaves the upper two bits of each coordinate unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_pkg.sv" -match "*function variable are not used*"

// Bound checkers take whole structs and buses and look at the fields they check.
lint_off -rule UNUSEDSIGNAL -file "*_checker.sv"

// The checkers' first-edge flag is testbench state with a declared start value,
// because a random start value would defeat it.
lint_off -rule PROCASSINIT -file "*_checker.sv" -match "*started_q*"

// The configuration struct and the stream command words arrive whole, and each
// unit reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_governor.sv" -match "*regs_ctrl_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_stream_ingress.sv" -match "*cmd_open_word0*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_stream_ingress.sv" -match "*done_header*"

// The programmer takes the fuse fields of the configuration struct, and the
// signature fetch reads only the header fields that place a response's words.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_fuse_prog.sv" -match "*regs_ctrl_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_comp_fetch.sv" -match "*sink_fetch_flit*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_comp_fetch.sv" -match "*response_header*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_comp_fetch.sv" -match "*response_field*"

// The boot-test strap and the boot table reach the controller and the nodes ahead
// of the logic that reads them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_ctrl.sv" -match "*boot_test*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fz_node.sv" -match "*boot_program*"
