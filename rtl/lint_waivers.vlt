`verilator_config

// The disable iff of a clocked assertion is counted as a synchronous use of
// the reset, next to the asynchronous reset of the flops it guards.
lint_off -rule SYNCASYNCNET -file "*.sv" -match "*rst_n*"

// The package holds every shared width and struct, and each unit uses only
// some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/dof_pkg.sv"

// Modules that nothing instantiates yet, such as generic blocks that no unit
// uses, are linted as tops of their own.
lint_off -rule MULTITOP

// The synchronizer's last stage is a flop that drives the asynchronous reset
// of the logic behind it, which is the purpose of the wrapper.
lint_off -rule SYNCASYNCNET -file "*rtl/common/dof_reset_sync.sv" -match "*stages*"
