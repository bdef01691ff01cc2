source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# routed nets
# A signal net with two or more pins counts as routed only if it has wires.
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] != "NULL"} {
    incr routed
  }
}
puts "pnr nets: $routed of $nets routed"

# slack per corner
# The worst slack of a corner is the smallest over its path groups. A line of the
# report that is neither its heading nor a group with its slack stops the report.
proc worst_slack { corner delay } {
  sta::redirect_string_begin
  report_checks -path_delay $delay -scenes $corner -format slack_only
  set text [sta::redirect_string_end]
  set worst ""
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line == "" || [regexp {^Group\s+Slack$} $line] || [regexp {^-+$} $line]} {
      continue
    }
    if {[llength $line] != 2 || ![string is double -strict [lindex $line 1]]} {
      error "pnr: unparsed line in the $delay report at $corner: $line"
    }
    set slack [lindex $line 1]
    if {$worst == "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst == ""} {
    error "pnr: no $delay slack at $corner"
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  puts "pnr slack $corner setup [worst_slack $corner max]"
  puts "pnr slack $corner hold [worst_slack $corner min]"
}
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format end
  report_checks -path_delay min -scenes $corner -format end
}
