# Synthesis, layout and equivalence commands

# $(call synth_run,TOP,OUT_DIR,FILE_LIST,SDC,LIBERTY,DONT_USE,DEFINES,STAGES,PARAMETERS)
# Writes OUT_DIR/netlist.v, the reports and OUT_DIR/synth.log. STAGES=1 keeps the inner stages
# that guide the equivalence check. PARAMETERS are NAME=VALUE words for the top.
synth_run = gatesyn tools/synth.tcl top=$(1) out=$(2) list=$(3) sdc=$(4) 'libs=$(5)' \
  'dont_use=$(6)' 'define=$(7)' 'parameter=$(9)' stages=$(8) threads=$(JOBS) > $(2)/synth.log 2>&1

# $(call synth_check,OUT_DIR,TOP) prints "TOP cells registers area slack netlist_slack" and fails
# on negative slack by the layout estimate or a missing report section
synth_check = python3 tools/synth_report.py $(1) $(2)

# $(call synth_paths,OUT_DIR,TOP) prints the number of clock gates and the negative endpoints of
# the netlist's own timing, grouped by the instances at both ends, worst first
synth_paths = python3 tools/synth_report.py --paths $(1) $(2)

# The stock flow with laypnr in place of openroad
# $(call layout_run,CONFIG,UNIT,NETLIST,WORK_DIR,TARGETS)
LAYOUT_EXE := $(shell command -v laypnr)
layout_run = env MAKEFLAGS= MAKELEVEL= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) LCW_UNIT=$(2) LCW_NETLIST=$(abspath $(3)) WORK_HOME=$(abspath $(4)) \
  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(JOBS) $(5)

# $(call equiv_run,DIR,TOP,FILE_LIST,NETLIST,STAGES_DIR,DEFINES,LIBERTY,PARAMETERS,BUDGET_SECONDS),
# passes on exit 0 only
equiv_run = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) '$(6)' '$(8)' $(9) $(7)

# $(call synth_boundary,OUT_DIR,TOP,TOP_RTL,EXCEPTIONS) fails on an output of the unit TOP that
# feeds another unit and has a cell other than a buffer or inverter after its launching
# register, unless EXCEPTIONS lists the port
synth_boundary = python3 tools/synth_report.py --boundary $(1) $(2) $(3) $(4)
