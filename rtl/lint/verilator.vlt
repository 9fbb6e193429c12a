// Lint waivers

`verilator_config

// The package holds constants for every unit and for the testbench, so a
// design that leaves some of them unused is expected
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/trm_pkg.sv"

// Symbols such as queue are renamed in the C++ model that Verilator writes,
// and no other tool reads that model
lint_off -rule SYMRSVDWORD

// The synchronized reset drives the units' asynchronous resets and also the
// disable condition of their clocked assertions
lint_off -rule SYNCASYNCNET -file "*rtl/common/trm_rst_sync.sv"

