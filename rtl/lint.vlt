`verilator_config

// rst_ni appears in the disable iff clause of every module's assertions, which Verilator counts
// as a synchronous use next to the asynchronous reset of the flops
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// the synchronizer outputs are the resets of the units, so they meet the same disable iff clauses
lint_off -rule SYNCASYNCNET -file "*/rfdr_reset_sync.sv" -match "*.release_q'*"

// the package's format constants are shared with the testbench and the register header, so some
// have no user in the RTL
lint_off -rule UNUSEDPARAM -file "*/rfdr_pkg.sv"
