`verilator_config

// ---- Package -----------------------------------------------------------------
// The package serves every unit and every build, so no one build uses all of
// its constants.
lint_off -rule UNUSEDPARAM -file "*/lx_pkg.sv"

// ---- Reset synchronizer ------------------------------------------------------
// The synchronized reset also enters the disable conditions of the bound
// checkers, which Verilator counts as a synchronous use of an asynchronous
// reset. It reports every such use on the synchronizer output, so this one
// waiver covers the units and checkers as well.
lint_off -rule SYNCASYNCNET -file "*/lx_rst_sync.sv"
