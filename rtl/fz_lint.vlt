`verilator_config

// The package holds constants for every unit, and a build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fz_pkg.sv"

// The last synchronizer stage is both the next stage's data and the reset of the
// logic it serves, which is how a reset synchronizer works.
lint_off -rule SYNCASYNCNET -file "*rtl/fz_reset_sync.sv"

// An output that an instance does not use is written as .name() so the port list stays
// complete.
lint_off -rule PINCONNECTEMPTY
