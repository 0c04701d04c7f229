# The router's own checks of a finished layout, sourced by syn/signoff.tcl

# DRC of the final layout with the router's rules, into REPORT. Fixed pairs off, because the
# default adds off-track and width table faults that the router itself does not check.
proc lcw_final_drc {report} {
  drt::check_drc -output_file $report -fixed_pairs off
}

# Opens, dead ends and rings in the metal, as a count
proc lcw_wiring_faults {} {
  return [check_wiring]
}
