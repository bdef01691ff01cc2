# cells per module
# The steps of the flow's synthesis are taken in its order and with its settings,
# except that no module is flattened, so every cell stays in the module whose source
# it comes from. A flat run names only the flops of an instance.
source $::env(SCRIPTS_DIR)/synth_preamble.tcl
read_design_sources
hierarchy -check -top $::env(DESIGN_NAME)
opt_clean -purge

set synth_args [concat [env_var_or_empty SYNTH_ARGS] \
  "-extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v"]
synth -top $::env(DESIGN_NAME) -run :fine {*}$synth_args
synth -top $::env(DESIGN_NAME) -run fine: {*}$synth_args
chformal -remove
delete t:\$print
opt -purge

# flops through the map file, as in the flow
set legalize_args [list]
set map [open $::env(DFF_MAP_FILE) r]
while { [gets $map line] >= 0 } {
  if { [regexp {^\s*module\s+(\S+)\s*\(} $line -> cell] } {
    lappend legalize_args -cell $cell x
  }
}
close $map
dfflegalize {*}$legalize_args
techmap -map $::env(DFF_MAP_FILE)
opt
setundef -zero

abc {*}$abc_args
opt_clean -purge
check -assert -mapped
tee -o $::env(REPORTS_DIR)/synth_cells.txt stat {*}$lib_args
