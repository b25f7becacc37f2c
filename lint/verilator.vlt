`verilator_config
// Waivers for Verilator -Wall. Each line names its reason.

// Shared package constants: each is used by some units, configurations or the testbench, never by
// all of them, so a single-unit lint sees them as unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Concurrent assertions sample rst_ni in "disable iff" at the clock edge, while the flops use it
// as an asynchronous reset; the assertions are not hardware.
lint_off -rule SYNCASYNCNET

// The width functions of jice_cfg_pkg take the whole configuration struct and read one or two of
// its fields, so that callers pass Cfg itself.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/jice_cfg_pkg.sv" -match "Bits of function variable are not used: 'cfg'*"
