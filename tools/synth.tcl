# gatesyn script: one unit or the whole block to ASAP7 cells
# Words: top=T out=DIR list=FILE_LIST sdc=FILE libs=LIBERTY.. [dont_use=PATTERNS] [define=NAME..]
#        [parameter=NAME=VALUE..] [stages=0|1] [threads=N]

array set arg {dont_use {} define {} parameter {} stages 0 threads 1}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set arg([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach key {top out list sdc libs} {
  if {![info exists arg($key)]} {
    error "synth.tcl: missing $key="
  }
}

# File lists hold one path per line and may name further lists with -f
proc list_files {list_file} {
  set files {}
  set handle [open $list_file r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[list_files [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

file mkdir $arg(out)

# The first Liberty file sets the time unit, so the macros' files come last
read_liberty -dont_use $arg(dont_use) $arg(libs)

set read_options [list -top $arg(top)]
foreach name $arg(define) {
  lappend read_options -define $name
}
foreach setting $arg(parameter) {
  lappend read_options -parameter $setting
}
read_rtl {*}$read_options [list_files $arg(list)]

set_reset_inputs i_rst_n
set_design_rules -same_polarity
read_sdc $arg(sdc)
set_thread_count $arg(threads)

if {$arg(stages)} {
  synthesize -stages $arg(out)/stages
} else {
  synthesize
}

report_results > $arg(out)/results.txt
report_cell_usage > $arg(out)/cells.txt
report_checks -path_count 5 > $arg(out)/timing.txt
report_checks -slack_max 0 -path_count 1000000 -format end > $arg(out)/negative.txt
report_estimate > $arg(out)/estimate.txt

# Every output port and the path that ends there, for the boundary check
set handle [open $arg(out)/output_ports.txt w]
foreach port [all_outputs] {
  puts $handle [get_full_name $port]
}
close $handle
report_checks -to [all_outputs] -format full -path_count 1000000 > $arg(out)/outputs.txt
write_netlist $arg(out)/netlist.v
