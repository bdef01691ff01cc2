source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Synthesis leaves high-fanout nets unbuffered, so slew, capacitance and fanout are
# repaired before timing, as the floorplan step will do.
repair_design

puts "synth repaired"
report_worst_slack -max
report_checks -path_delay max -fields {slew cap fanout}
