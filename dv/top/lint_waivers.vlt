`verilator_config

// class members are written and read through handles, which the usage check does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/brg_model_pkg.sv"
lint_off -rule UNDRIVEN -file "*dv/top/*"
lint_off -rule UNDRIVEN -file "*dv/model/brg_model_pkg.sv"

// related testbench classes share one file
lint_off -rule DECLFILENAME -file "*dv/top/*"
lint_off -rule DECLFILENAME -file "*dv/model/brg_model_pkg.sv"

// the model carries the whole register, event and code map, and no single test uses all of it
lint_off -rule UNUSEDPARAM -file "*dv/model/brg_model_pkg.sv"

// the matching reference is included inside the model package and repeats its status and event names
lint_off -rule VARHIDDEN -file "*dv/model/match_model.sv"

// the class map model is included inside the model package
lint_off -rule UNUSEDSIGNAL -file "*dv/model/brg_class_model.svh"
lint_off -rule UNDRIVEN -file "*dv/model/brg_class_model.svh"
