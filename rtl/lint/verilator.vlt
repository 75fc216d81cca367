`verilator_config

// Assertions use the asynchronous reset in disable iff, which Verilator counts
// as a synchronous use of the same net. In the slice the net is named by a
// hierarchical path that ends in a unit's rst_ni.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni'*"

// The package serves every unit and every build. A build or a unit lint uses
// only part of its constants, and its helper functions take the whole
// configuration struct but read only the fields they need.
lint_off -rule UNUSEDPARAM -file "*rtl/dhn_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dhn_pkg.sv" -match "*function variable*'cfg'*"

// Outputs left open on purpose (units of features not built yet, and status
// that no one reads) are connected with empty pins.
lint_off -rule PINCONNECTEMPTY
