# Simulator and synthesis commands

SIM_DEFAULT := poppy
FLOW_TOOLS := poppy gatesyn eqcheck

# $(call sim_run,FILE_LIST,TOP,SEED)
sim_run = poppy sim --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3)

# Elaboration check, with the clock gate and the macros (given by their models) as black boxes
# $(call synth_lint,TOP,PARAMETERS,FILE_LIST,MACRO_MODELS)
synth_lint = gatesyn lint --top $(1) $(addprefix -G ,$(2)) --rules chip --no-latches \
  --blackbox lcw_clock_gate \
  $(foreach model,$(4),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
  -f $(3)

# Compile and elaborate alone, so that a caller can tell a build error from a failed run
# $(call sim_check,FILE_LIST,TOP)
sim_check = poppy sim --timescale 1ns/1ps -f $(1) --top $(2) --lint-only

# Gate-level run of a netlist with the cells' specify blocks off, so no timing, and every
# register starting unknown. FILES holds the cell and macro models, the netlist and the
# testbench, and may hold -f lists.
# $(call sim_netlist_run,FILES,TOP,SEED,DEFINES)
sim_netlist_run = poppy sim --timescale 1ns/1ps -nospecify $(addprefix -D,$(4)) $(1) --top $(2) --seed $(3)
