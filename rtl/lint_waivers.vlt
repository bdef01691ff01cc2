`verilator_config

// package constants are shared by the units and the testbench, so no single build uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/brg_pkg.sv"

// unit parameters repeat the package's size names on purpose, so the formal configuration
// is set at the instance while the package gives the default
lint_off -rule VARHIDDEN -file "*rtl/*" -match "*hides declaration in upper scope*"
