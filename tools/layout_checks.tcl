# The router's own checks of a finished layout, sourced by syn/signoff.tcl

# DRC of the final layout with the router's rules and its default checks, into REPORT. The
# default keeps the checks between fixed shapes, which catch a cell placed over another.
proc lcw_final_drc {report} {
  drt::check_drc -output_file $report
}

# Opens, dead ends and rings in the metal, as a count
proc lcw_wiring_faults {} {
  return [check_wiring]
}
