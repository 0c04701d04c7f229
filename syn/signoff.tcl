# Routed layout checks, run in the stock flow's environment after the final stage
# Writes lcw_signoff.txt into the reports folder; its last line is "result pass" or "result fail".
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set lines {}
set pass 1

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

# Setup and hold at every corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set slack [worst_slack -$side -corner $corner]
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
