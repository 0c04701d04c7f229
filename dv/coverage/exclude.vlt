`verilator_config
// Coverage exclusions of the shipped RTL. Every coverage_off line (-file and -lines) follows a
// comment line that gives its reason.
