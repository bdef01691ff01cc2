source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# owning instance of a cell
# A cell belongs to the first instance on its path, found by the u_ prefix of instance
# names, and also to the next instance below when the first is named in BRG_SYN_PARTS.
# Cells outside every instance belong to the top.
proc brg_owners { name } {
  set scope {(?:g_[^./]*[./])*u_[^./]*}
  if { ![regexp "^($scope)\[./\](.*)$" $name -> owner rest] } {
    return [list $::env(DESIGN_NAME)]
  }
  set owners [list $owner]
  if { [lsearch -exact [env_var_or_empty BRG_SYN_PARTS] $owner] >= 0 &&
       [regexp "^($scope)\[./\]" $rest -> part] } {
    lappend owners "$owner/$part"
  }
  return $owners
}

# cells per instance, as synthesized
set owners {}
set cells [dict create]
set macros [dict create]
set sequential [dict create]
set memories [get_cells -filter "is_memory == 1" *]
foreach cell [get_cells *] {
  foreach owner [brg_owners [get_full_name $cell]] {
    if { ![dict exists $cells $owner] } {
      lappend owners $owner
      dict set macros $owner 0
      dict set sequential $owner {}
    }
    dict incr cells $owner
  }
}
foreach cell $memories {
  foreach owner [brg_owners [get_full_name $cell]] {
    dict incr macros $owner
  }
}
foreach cell [concat [all_registers] $memories] {
  foreach owner [brg_owners [get_full_name $cell]] {
    dict lappend sequential $owner $cell
  }
}

# Synthesis leaves high-fanout nets unbuffered, so slew, capacitance and fanout are
# repaired before timing, as the floorplan step will do.
repair_design

# paths from the reset port
puts "synth reset"
set reset [get_ports -quiet i_rst_n]
if { [llength $reset] } {
  report_checks -path_delay max -from $reset -format end
}

puts "synth repaired"
report_worst_slack -max
report_checks -path_delay max -fields {slew cap fanout}

# a path as slack in ps, startpoint and endpoint
proc brg_path { path_end } {
  set start [get_full_name [[[$path_end path] start_path] pin]]
  return [format "%.2f %s %s" [expr { [$path_end slack] * 1e12 }] $start [get_full_name [$path_end pin]]]
}

# worst paths of each class that start or end in an instance
# Paths from inputs form their own group, so that the worst path into an instance is
# found for register and input startpoints alike.
group_path -name inputs -from [all_inputs -no_clocks]
proc brg_classes { own } {
  set worst [dict create reg_to_reg none in_to_reg none reg_to_out none]
  foreach side {-to -from} {
    # A search frees the paths of the one before, so each is read at once.
    foreach path_end [find_timing_paths -path_delay max $side $own -group_path_count 1] {
      if { [[[[$path_end path] start_path] pin] is_top_level_port] } {
        set class in_to_reg
      } elseif { [$path_end is_output_delay] } {
        set class reg_to_out
      } else {
        set class reg_to_reg
      }
      set known [dict get $worst $class]
      if { $known == "none" || [$path_end slack] * 1e12 < [lindex $known 0] } {
        dict set worst $class [brg_path $path_end]
      }
    }
  }
  return $worst
}

# instances
puts "synth instances [llength $owners]"
foreach owner $owners {
  puts "synth instance $owner cells [dict get $cells $owner] macros [dict get $macros $owner]"
  set own [dict get $sequential $owner]
  set worst [dict create reg_to_reg none in_to_reg none reg_to_out none]
  if { [llength $own] } {
    set worst [brg_classes $own]
  }
  dict for {class path} $worst {
    puts "synth slack $owner $class $path"
  }
}
set through [find_timing_paths -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] -group_path_count 1]
puts "synth slack $::env(DESIGN_NAME) in_to_out [expr { [llength $through] ? [brg_path [lindex $through 0]] : "none" }]"
puts "synth instances end"

# failing paths
# One line per failing endpoint, with the cells and named nets between its ends.
puts "synth failing"
foreach path_end [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1] {
  set steps {}
  foreach pin [[$path_end path] pins] {
    if { ![$pin is_driver] || [$pin is_top_level_port] } {
      continue
    }
    regsub {_ASAP7_.*$} [[[$pin instance] cell] name] {} step
    set net [get_full_name [$pin net]]
    if { ![regexp {(^|/)_[0-9]+_$} $net] } {
      append step " $net"
    }
    lappend steps $step
  }
  puts "synth fail [brg_path $path_end] : [join $steps { > }]"
}
puts "synth failing end"
