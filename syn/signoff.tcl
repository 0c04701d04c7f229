# Routed layout checks, run in the stock flow's environment after the final stage
# Writes lcw_signoff.txt into the reports folder; its last line is "result pass" or "result fail".
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] .. tools layout_checks.tcl]
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set lines {}
set pass 1

# The clock every unit is timed at, in ps
set clock_name i_clk
set clock_period 2500

# Signal nets with two pins or more and no wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
lappend lines "nets $nets" "unrouted $unrouted"
if {$nets == 0 || $unrouted != 0} {
  set pass 0
}

# Violations left by the detailed router
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  lappend lines "drc missing"
  set pass 0
} else {
  set handle [open $drc_report r]
  set text [read $handle]
  close $handle
  set drc [regexp -all -line {^\s*violation type:} $text]
  if {$drc == 0 && [string trim $text] ne ""} {
    # A report that holds text but no violation we can count is not a clean one
    set drc unparsed
  }
  lappend lines "drc $drc"
  if {$drc != 0} {
    set pass 0
  }
}

# The final layout again, with the router's rules, because fill and later steps come after
# the router's own report
set final_report $::env(REPORTS_DIR)/lcw_final_drc.rpt
file delete -force $final_report
lcw_final_drc $final_report
if {![file exists $final_report]} {
  lappend lines "drc_final missing"
  set pass 0
} else {
  set handle [open $final_report r]
  set text [read $handle]
  close $handle
  set drc_final [regexp -all -line {^\s*violation type:} $text]
  if {$drc_final == 0 && [string trim $text] ne ""} {
    set drc_final unparsed
  }
  lappend lines "drc_final $drc_final"
  if {$drc_final != 0} {
    set pass 0
  }
}

# Opens, dead ends and rings in the metal
set wiring [lcw_wiring_faults]
lappend lines "wiring $wiring"
if {![string is integer -strict $wiring] || $wiring != 0} {
  set pass 0
}

# Overlapping cells and cells off their rows or sites
if {[catch {check_placement} message]} {
  lappend lines "placement fail"
  set pass 0
} else {
  lappend lines "placement pass"
}

# Clock and period
set clocks [all_clocks]
if {[llength $clocks] == 0} {
  lappend lines "clock none"
  set pass 0
}
set sources {}
foreach clock $clocks {
  set name [get_property $clock name]
  set period [get_property $clock period]
  lappend lines [format "clock %s %.2f" $name $period]
  if {$name ne $clock_name || $period != $clock_period || [get_property $clock is_virtual]
      || [get_property $clock is_generated] || [llength $clocks] != 1} {
    set pass 0
  }
  foreach pin [get_property $clock sources] {
    lappend sources [get_full_name $pin]
  }
}

# Clock ports, including the stage clocks of units behind the clock gates
set clock_ports 0
set clock_ports_missing 0
foreach port [get_ports -quiet {i_clk i_stage_clk*}] {
  incr clock_ports
  if {[get_full_name $port] ni $sources} {
    incr clock_ports_missing
  }
}
lappend lines "clock_ports $clock_ports" "clock_ports_missing $clock_ports_missing"
if {$clock_ports == 0 || $clock_ports_missing != 0} {
  set pass 0
}

# Constraint gaps: ports without an input or output delay, untimed endpoints, unclocked registers
# and loops. A warning counts the listed objects, and a warning with none listed is unparsed.
set listing $::env(REPORTS_DIR)/lcw_check_setup.txt
foreach {key option} {
  no_input_delay -no_input_delay
  no_output_delay -no_output_delay
  unconstrained_endpoints -unconstrained_endpoints
  no_clock -no_clock
  loops -loops
} {
  file delete -force $listing
  set clean [check_setup $option -verbose > $listing]
  set count 0
  if {[file exists $listing]} {
    set handle [open $listing r]
    set count [regexp -all -line {^\s+\S} [read $handle]]
    close $handle
  }
  if {($clean == 1) != ($count == 0)} {
    set count unparsed
  }
  lappend lines "$key $count"
  if {$count != 0} {
    set pass 0
  }
}

# Setup and hold at every corner. With no timed path the worst slack comes back as a huge
# positive number, so a corner without one reads none and fails.
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set slack [worst_slack -$side -corner $corner]
    set ends [find_timing_paths -path_delay $side -scenes $corner -group_path_count 1 \
      -endpoint_path_count 1]
    if {[llength $ends] == 0 || ![string is double -strict $slack] || abs($slack) >= 1e6} {
      lappend lines "$check $corner none"
      set pass 0
      continue
    }
    lappend lines [format "%s %s %.2f" $check $corner $slack]
    if {$slack < 0} {
      set pass 0
    }
  }
}

lappend lines [expr {$pass ? "result pass" : "result fail"}]
set handle [open $::env(REPORTS_DIR)/lcw_signoff.txt w]
puts $handle [join $lines "\n"]
close $handle
puts [join $lines "\n"]
