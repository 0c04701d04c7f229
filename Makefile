# Longclaw-MIMO checks
TOP := lcw_top_mimo
RTL_LIST := rtl/lcw.f
SIM_LIST := rtl/lcw_sim.f
MACRO_MODELS := $(wildcard rtl/asap7/*.sv)
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600

include tools/tools.mk

SIM ?= $(SIM_DEFAULT)

# A test is NAME, TOP, FILE_LIST, SEEDS and optional plusargs; tests with one list and top share
# a build, named after both
build_key = $(subst /,_,$(basename $(2)))-$(1)
add_test = $(eval TESTS += $(1))$(eval $(1)_TOP := $(2))$(eval $(1)_FILES := $(3))$(eval $(1)_SEEDS := $(4)) \
  $(eval $(1)_ARGS := $(5))$(eval $(1)_BUILD := $(call build_key,$(2),$(3))) \
  $(eval BUILD_$(call build_key,$(2),$(3))_FILES := $(3))$(eval BUILD_$(call build_key,$(2),$(3))_TOP := $(2))
include dv/tests.mk

# Builds written as TOP or TOP:PARAMETER=VALUE:..., the wrappers alone until the top is listed
ifneq ($(filter rtl/$(TOP).sv,$(file < $(RTL_LIST))),)
ELAB_BUILDS := $(TOP)
LINT_BUILDS := $(TOP)
LINT_FILES := -f $(SIM_LIST)
else
ELAB_BUILDS := lcw_ram_1r1w lcw_ram_1p lcw_ram_1r1w:DEPTH=16:WIDTH=32 lcw_ram_1p:DEPTH=16:WIDTH=32
LINT_BUILDS := $(ELAB_BUILDS) lcw_clock_gate
LINT_FILES := $(MACRO_MODELS) rtl/lcw_ram_1r1w.sv rtl/lcw_ram_1p.sv rtl/lcw_clock_gate.sv
endif
build_top = $(firstword $(subst :, ,$(1)))
build_parameters = $(wordlist 2,99,$(subst :, ,$(1)))
build_name = $(subst =,_,$(subst :,_,$(1)))

.PHONY: all lint elab test test-runs test-verilator check-tools clean FORCE
all: lint test elab

lint:
	@$(foreach build,$(LINT_BUILDS),echo "lint $(build)" && \
	  verilator --lint-only --quiet -Wall $(LINT_FILES) --top-module $(call build_top,$(build)) \
	    $(addprefix -G,$(call build_parameters,$(build))) && \
	  slang --quiet -Werror $(LINT_FILES) --top $(call build_top,$(build)) \
	    $(addprefix -G ,$(call build_parameters,$(build))) && ) true

elab:
	@mkdir -p build/elab
	@$(foreach build,$(ELAB_BUILDS),echo "elab $(build)" && \
	  { $(call synth_lint,$(call build_top,$(build)),$(call build_parameters,$(build)),$(RTL_LIST),$(MACRO_MODELS)) \
	    > build/elab/$(call build_name,$(build)).log 2>&1 || \
	    { cat build/elab/$(call build_name,$(build)).log; false; }; } && ) true

# Tests: a run passes when the simulator exits 0 and the testbench printed TEST PASSED
ifeq ($(SIM),verilator)
TEST_DIR := build/test-verilator
else
TEST_DIR := build/test
endif
TEST_RUNS := $(foreach test,$(TESTS),$(addprefix $(test).s,$($(test)_SEEDS)))
TEST_RESULTS := $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TEST_RUNS)))
test_name = $(basename $(1))
test_seed = $(patsubst .s%,%,$(suffix $(1)))

test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) test-runs
	@dv/known_failures.sh $(TEST_DIR) $(TEST_RUNS)

test-runs: $(TEST_RESULTS)

test-verilator:
	@$(MAKE) --no-print-directory test SIM=verilator

ifeq ($(SIM),verilator)
VERILATOR_TEST_FLAGS := --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique

$(TEST_DIR)/build-%/sim: FORCE
	@mkdir -p $(@D)
	@verilator $(VERILATOR_TEST_FLAGS) -f $(BUILD_$*_FILES) --top-module $(BUILD_$*_TOP) -Mdir $(@D) -o sim \
	  -j $(JOBS) > $(@D)/build.log 2>&1 || rm -f $@

.SECONDEXPANSION:
$(TEST_DIR)/%.result: $(TEST_DIR)/build-$$($$(basename $$*)_BUILD)/sim FORCE
	@log=$(TEST_DIR)/$*.log; \
	  test -x $< || echo "TEST FAILED: no binary, see $(<D)/build.log" > $$log; \
	  if test -x $< && timeout $(TEST_TIMEOUT) $< +verilator+seed+$(call test_seed,$*) +verilator+rand+reset+2 \
	    $($(call test_name,$*)_ARGS) > $$log 2>&1 && grep -q '^TEST PASSED' $$log && ! grep -q 'TEST FAILED' $$log; \
	  then echo pass > $@; echo "PASS $*"; else echo fail > $@; echo "FAIL $* ($$log)"; fi
else
$(TEST_DIR)/%.result: FORCE
	@log=$(TEST_DIR)/$*.log; \
	  if timeout $(TEST_TIMEOUT) $(call sim_run,$($(call test_name,$*)_FILES),$($(call test_name,$*)_TOP),$(call test_seed,$*)) \
	    $($(call test_name,$*)_ARGS) > $$log 2>&1 && grep -q '^TEST PASSED' $$log && ! grep -q 'TEST FAILED' $$log; \
	  then echo pass > $@; echo "PASS $*"; else echo fail > $@; echo "FAIL $* ($$log)"; fi
endif

# Coverage: every registered test on its seeds, built by Verilator with line, branch and user
# coverage, then merged and checked against the target by dv/coverage/report.sh
.PHONY: coverage coverage-runs mutants test-info
COVERAGE_DIR := build/coverage
COVERAGE_EXCLUDE := dv/coverage/exclude.vlt
COVERAGE_TARGET ?= 90
COVERAGE_FLAGS := --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
  --coverage-line --coverage-user
COVERAGE_RESULTS := $(addprefix $(COVERAGE_DIR)/,$(addsuffix .result,$(TEST_RUNS)))

coverage:
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_DIR)/*.result $(COVERAGE_DIR)/*.dat
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-runs
	@dv/coverage/report.sh $(COVERAGE_DIR) $(COVERAGE_TARGET) $(RTL_LIST) $(COVERAGE_EXCLUDE) $(COVERAGE_RESULTS)

coverage-runs: $(COVERAGE_RESULTS)

$(COVERAGE_DIR)/build-%/sim: FORCE
	@mkdir -p $(@D)
	@verilator $(COVERAGE_FLAGS) $(COVERAGE_EXCLUDE) -f $(BUILD_$*_FILES) --top-module $(BUILD_$*_TOP) -Mdir $(@D) -o sim \
	  -j $(JOBS) > $(@D)/build.log 2>&1 || rm -f $@

.SECONDEXPANSION:
$(COVERAGE_DIR)/%.result: $(COVERAGE_DIR)/build-$$($$(basename $$*)_BUILD)/sim FORCE
	@log=$(COVERAGE_DIR)/$*.log; \
	  test -x $< || echo "TEST FAILED: no binary, see $(<D)/build.log" > $$log; \
	  if test -x $< && timeout $(TEST_TIMEOUT) $< +verilator+seed+$(call test_seed,$*) +verilator+rand+reset+2 \
	    $($(call test_name,$*)_ARGS) +verilator+coverage+file+$(COVERAGE_DIR)/$*.dat > $$log 2>&1 && grep -q '^TEST PASSED' $$log && \
	    ! grep -q 'TEST FAILED' $$log; \
	  then echo pass > $@; echo "PASS $*"; else echo fail > $@; echo "FAIL $* ($$log)"; fi

# Mutants: every row of dv/mutants/table.tsv, or the rows of the given units, each on a copy of
# rtl/ against its test, for example make mutants UNITS="qr chyp regs"
UNITS ?=

# The unbounded proof of m21 on the LLR unit takes about half an hour, so a proof task may run
# for 45 minutes.
PROOF_TIMEOUT ?= 2700

mutants:
	@TEST_TIMEOUT=$(TEST_TIMEOUT) PROOF_TIMEOUT=$(PROOF_TIMEOUT) JOBS=$(JOBS) dv/mutants/run.sh $(UNITS)

# One registered test's seeds and the simulator's commands for it on another file list, read by
# dv/mutants/run.sh: make -s test-info TEST=NAME FILES=LIST SEED=N
test-info:
	$(if $($(TEST)_TOP),,$(error no registered test '$(TEST)'))
	@echo "seeds $($(TEST)_SEEDS)"
	@echo "list $($(TEST)_FILES)"
	@echo "check $(call sim_check,$(FILES),$($(TEST)_TOP))"
	@echo "run $(call sim_run,$(FILES),$($(TEST)_TOP),$(SEED)) $($(TEST)_ARGS)"

# Formal: the proofs of the controller, the packer and the aligner at reduced size, their cover
# points, and each harness on random stimulus in the simulator, so that every proved property also
# runs there. Runs go in parallel, and any failed, undecided or timed-out run fails the target.
.PHONY: formal formal-runs synth pnr pnr-job pnr-steps pnr-block boundary
FORMAL_DIR := build/formal
FORMAL_SEEDS := 1 2 3
# The aligner's longest proof took 733 s and then 951 s among the other tasks, so each task
# gets 30 minutes
FORMAL_TIMEOUT ?= 1800
# Longest first, so that they start at once when jobs are few
FORMAL_PROOFS := lcw_align.prove lcw_align.prove_frame lcw_align.prove_errors lcw_pack.prove_packet \
  lcw_align.cover lcw_pack.data \
  lcw_pack.prove_watch lcw_pack.prove_rest lcw_ctrl.prove_taps lcw_ctrl.prove_state \
  lcw_ctrl.prove_order lcw_ctrl.cover lcw_pack.cover
FORMAL_HARNESSES := ctrl pack align
FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/proof-,$(addsuffix .result,$(FORMAL_PROOFS))) \
  $(foreach harness,$(FORMAL_HARNESSES),$(foreach seed,$(FORMAL_SEEDS),$(FORMAL_DIR)/sim-$(harness).s$(seed).result))

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) -k formal-runs || true
	@status=0; \
	  for result in $(FORMAL_RESULTS); do grep -qx pass $$result 2> /dev/null || status=1; done; \
	  exit $$status

formal-runs: $(FORMAL_RESULTS)

$(FORMAL_DIR)/proof-%.result: FORCE
	@log=$(FORMAL_DIR)/proof-$*.log; \
	  if (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d ../../$(FORMAL_DIR)/$* $(basename $*).sby \
	    $(patsubst .%,%,$(suffix $*))) > $$log 2>&1 && grep -q 'DONE (PASS, rc=0)' $$log; \
	  then echo pass > $@; echo "PASS formal $*"; else echo fail > $@; echo "FAIL formal $* ($$log)"; fi

$(FORMAL_DIR)/sim-%.result: FORCE
	@log=$(FORMAL_DIR)/sim-$*.log; harness=$(basename $*); \
	  if timeout $(TEST_TIMEOUT) $(call sim_run,dv/formal/tb_$${harness}_formal.f,tb_$${harness}_formal,$(patsubst .s%,%,$(suffix $*))) \
	    > $$log 2>&1 && grep -q '^TEST PASSED' $$log && ! grep -q 'TEST FAILED' $$log; \
	  then echo pass > $@; echo "PASS formal harness $*"; else echo fail > $@; echo "FAIL formal harness $* ($$log)"; fi

# Synthesis and layout. Synthesis takes the top once it is listed in rtl/lcw.f and each listed
# unit alone until then; UNIT=NAME picks one, for example make synth UNIT=lcw_regs. Layout runs
# the plan of syn/syn.mk; JOB=NAME picks one job, for example make pnr JOB=lcw_lower:STAGE=2
include syn/syn.mk
include tools/flow.mk

SYN_DIR := build/syn
PNR_DIR := $(SYN_DIR)/pnr
PNR_TIMEOUT ?=
UNIT ?=
JOB ?=
listed = $(filter rtl/$(1).sv,$(file < $(RTL_LIST)))
LISTED_UNITS := $(foreach unit,$(SYN_UNITS),$(if $(call listed,$(unit)),$(unit)))
ifneq ($(UNIT),)
SYN_TARGETS := $(UNIT)
else ifneq ($(call listed,$(TOP)),)
SYN_TARGETS := $(TOP)
else
SYN_TARGETS := $(LISTED_UNITS)
endif

synth:
	@mkdir -p $(SYN_DIR)
	@echo "unit cells registers area_um2 slack_ps netlist_slack_ps" > $(SYN_DIR)/summary.txt
	@status=0; \
	  for unit in $(SYN_TARGETS); do \
	    out=$(SYN_DIR)/$$unit; rm -rf $$out; mkdir -p $$out; \
	    row="$$unit failed"; \
	    if $(call synth_run,$$unit,$$out,$(RTL_LIST),$(SYN_SDC),$(SYN_LIBS),$(SYN_DONT_USE),$(SYN_DEFINES),0,) && \
	      row=$$($(call synth_check,$$out,$$unit)); \
	    then echo "PASS synth $$unit"; else echo "FAIL synth $$unit ($$out/synth.log)"; status=1; fi; \
	    echo "$${row:-$$unit failed}" >> $(SYN_DIR)/summary.txt; \
	    $(call synth_paths,$$out,$$unit) > $$out/paths.txt || status=1; \
	  done; \
	  for unit in $(SYN_TARGETS); do \
	    echo "$$unit: $$(head -2 $(SYN_DIR)/$$unit/paths.txt | tr '\n' ' ')(paths in $(SYN_DIR)/$$unit/paths.txt)"; \
	  done; \
	  column -t $(SYN_DIR)/summary.txt; \
	  exit $$status

# Every job of the plan, one at a time, then the table of syn/pnr_report.py. The table also
# fails on a module of the design that no job covers. JOB=NAME runs one job alone and skips that
# check.
PNR_JOBS := $(or $(JOB),$(PNR_PLAN))
# Jobs laid out at once, each on JOBS cores
PNR_PARALLEL ?= 1

# Remove the jobs' old folders first, because a job that fails to start would leave them behind.
pnr:
	@mkdir -p $(PNR_DIR)
	@rm -rf $(PNR_DIR)/plan.txt $(foreach job,$(PNR_JOBS),$(PNR_DIR)/$(call build_name,$(job)))
	@$(foreach job,$(PNR_JOBS),echo "job $(job) $(call build_name,$(job))" >> $(PNR_DIR)/plan.txt;)
	@start=$$(date +%s); \
	  printf '%s\n' $(PNR_JOBS) | \
	    xargs -P $(PNR_PARALLEL) -I {} $(MAKE) --no-print-directory pnr-job PNR_JOB={} || true; \
	  echo "total_seconds $$(( $$(date +%s) - start ))" >> $(PNR_DIR)/plan.txt; \
	  $(PYTHON) syn/pnr_report.py $(if $(JOB),--no-coverage) $(PNR_DIR) $(RTL_LIST) $(TOP) $(PNR_BLOCK)

# The whole block through the same steps, outside the plan. A run that stops early still
# reports its time, its peak memory and the last layout stage it finished.
pnr-block:
	@mkdir -p $(PNR_DIR)
	@rm -rf $(PNR_DIR)/$(call build_name,$(PNR_BLOCK))
	@$(MAKE) --no-print-directory pnr-job PNR_JOB=$(PNR_BLOCK) || true
	@$(PYTHON) syn/pnr_report.py --job $(PNR_BLOCK) $(PNR_DIR)

# One job: synthesis with its stages kept, the layout, its checks, then the equivalence of the
# routed netlist with the RTL, under /usr/bin/time for the wall time and peak memory. The
# figures go into the job's own status file. A negative slack by the synthesis estimate does
# not stop the job, because the layout's own timing decides. The time-outs of the layout and of
# the equivalence check come from the unit's settings in the layout config, and PNR_TIMEOUT
# overrides the first.
PNR_MODULE = $(call build_top,$(PNR_JOB))
PNR_PARAMETERS = $(call build_parameters,$(PNR_JOB))
PNR_OUT = $(PNR_DIR)/$(call build_name,$(PNR_JOB))
PNR_REPORTS = $(PNR_OUT)/flow/reports/asap7/$(PNR_MODULE)/base
PNR_NETLIST = $(PNR_OUT)/flow/results/asap7/$(PNR_MODULE)/base/6_final.v
pnr_status = echo "$(1)" >> $(PNR_OUT)/status.txt
pnr_config_value = $$(env MAKEFLAGS= MAKELEVEL= $(MAKE) -s --no-print-directory -f $(PNR_CONFIG) \
  --eval 'lcw-value: ; @echo $$($(1))' lcw-value LCW_UNIT=$(PNR_MODULE))

pnr-job:
	$(if $(call listed,$(PNR_MODULE)),,$(error $(PNR_MODULE) is not in $(RTL_LIST)))
	@rm -rf $(PNR_OUT)
	@mkdir -p $(PNR_OUT)/synth
	@/usr/bin/time -v -o $(PNR_OUT)/time.txt $(MAKE) --no-print-directory pnr-steps PNR_JOB=$(PNR_JOB)

pnr-steps:
	@$(call pnr_status,job $(PNR_JOB)); \
	  $(call synth_run,$(PNR_MODULE),$(PNR_OUT)/synth,$(RTL_LIST),$(SYN_SDC),$(SYN_LIBS),$(SYN_DONT_USE),$(SYN_DEFINES),1,$(PNR_PARAMETERS)) && \
	  row=$$($(call synth_check,$(PNR_OUT)/synth,$(PNR_MODULE)) 2> $(PNR_OUT)/synth/check.log); \
	  test -n "$$row" || \
	  { $(call pnr_status,synthesis fail); echo "FAIL pnr $(PNR_JOB): synthesis ($(PNR_OUT)/synth/synth.log)"; exit 1; }; \
	  $(call pnr_status,cells $$(echo "$$row" | cut -d' ' -f2)); \
	  $(call pnr_status,synthesis pass); \
	  limit=$(or $(PNR_TIMEOUT),$(call pnr_config_value,LCW_TIMEOUT)); \
	  test -n "$$limit" || { echo "FAIL pnr $(PNR_JOB): no time-out in $(PNR_CONFIG)"; exit 1; }; \
	  $(call pnr_status,timeout $$limit); \
	  timeout $$limit $(call layout_run,$(PNR_CONFIG),$(PNR_MODULE),$(PNR_OUT)/synth/netlist.v,$(PNR_OUT)/flow,) \
	    > $(PNR_OUT)/flow.log 2>&1; \
	  code=$$?; \
	  test $$code -ne 124 || { $(call pnr_status,layout timeout); echo "FAIL pnr $(PNR_JOB): layout time-out"; exit 1; }; \
	  test $$code -eq 0 || \
	  { $(call pnr_status,layout fail); echo "FAIL pnr $(PNR_JOB): layout ($(PNR_OUT)/flow.log)"; exit 1; }; \
	  $(call pnr_status,layout pass); \
	  $(call layout_run,$(PNR_CONFIG),$(PNR_MODULE),$(PNR_OUT)/synth/netlist.v,$(PNR_OUT)/flow,run RUN_SCRIPT=$(abspath syn/signoff.tcl)) \
	    > $(PNR_OUT)/signoff.log 2>&1; \
	  cp $(PNR_REPORTS)/lcw_signoff.txt $(PNR_REPORTS)/5_route_drc.rpt $(PNR_OUT)/ 2>/dev/null; \
	  equiv=fail; \
	  budget=$(call pnr_config_value,LCW_EQUIV_BUDGET); \
	  $(call equiv_run,$(PNR_OUT)/equiv,$(PNR_MODULE),$(RTL_LIST),$(PNR_NETLIST),$(PNR_OUT)/synth/stages,$(SYN_DEFINES),$(SYN_LIBS),$(PNR_PARAMETERS),$$budget) \
	    && equiv=pass; \
	  $(call pnr_status,equivalence $$equiv); \
	  grep -qx 'result pass' $(PNR_OUT)/lcw_signoff.txt 2>/dev/null || \
	  { echo "FAIL pnr $(PNR_JOB): layout checks ($(PNR_OUT)/signoff.log)"; exit 1; }; \
	  test $$equiv = pass || { echo "FAIL pnr $(PNR_JOB): equivalence ($(PNR_OUT)/equiv/check.log)"; exit 1; }; \
	  echo "PASS pnr $(PNR_JOB)"

# Boundary check on each unit of the layout plan, synthesized alone. An output that feeds another
# unit must leave a register through buffers and inverters only, so that the paths between the
# units are timed by the layouts of the units. The table of doc/design.rst, Unit boundaries,
# lists the exceptions.
BOUNDARY_DIR := $(SYN_DIR)/boundary
BOUNDARY_EXCEPTIONS := doc/design.rst

boundary:
	@mkdir -p $(BOUNDARY_DIR)
	@status=0; \
	  $(foreach job,$(PNR_PLAN),out=$(BOUNDARY_DIR)/$(call build_name,$(job)); rm -rf $$out; mkdir -p $$out; \
	    if $(call synth_run,$(call build_top,$(job)),$$out,$(RTL_LIST),$(SYN_SDC),$(SYN_LIBS),$(SYN_DONT_USE),$(SYN_DEFINES),0,$(call build_parameters,$(job))); \
	    then $(call synth_boundary,$$out,$(call build_top,$(job)),rtl/$(TOP).sv,$(BOUNDARY_EXCEPTIONS)) && \
	      echo "PASS boundary $(job)" || { echo "FAIL boundary $(job)"; status=1; }; \
	    else echo "FAIL boundary $(job): synthesis ($$out/synth.log)"; status=1; fi; ) \
	  exit $$status

# Netlist checks, outside the per-landing checks, on the whole block as make synth leaves it:
# the eight-antenna jobs case at random valid and ready in tb_top, and the start from unknown
# registers in tb_reset_x. Both fail if the netlist or a cell model is missing, or the netlist is
# older than the RTL. The cells are the platform's regular-threshold models.
.PHONY: netlist-test netlist-reset
NETLIST := $(SYN_DIR)/$(TOP)/netlist.v
NETLIST_DIR := build/netlist
NETLIST_SEED ?= 1
NETLIST_TIMEOUT ?= 1800
NETLIST_DEFINES := LCW_NETLIST
NETLIST_CELLS := $(addprefix $(ASAP7_DIR)/verilog/stdcell/, \
  asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  empty.v)
RTL_FILES := $(filter-out -f %.f,$(file < $(RTL_LIST)))

# A testbench list without the design's own list, then the models and the netlist before it
bench_files = $(filter-out -f $(SIM_LIST),$(file < $(1)))
netlist_files = $(NETLIST_CELLS) $(MACRO_MODELS) $(NETLIST) $(call bench_files,$(1))

# $(call netlist_run,NAME,BENCH_LIST,TOP,PLUSARGS)
define netlist_run
	@mkdir -p $(NETLIST_DIR)
	@test -f $(NETLIST) || { echo "FAIL $(1): no netlist at $(NETLIST), run make synth"; exit 1; }
	@for file in $(NETLIST_CELLS) $(MACRO_MODELS); do \
	  test -f $$file || { echo "FAIL $(1): cell or macro model $$file is missing"; exit 1; }; \
	done
	@for file in $(RTL_FILES); do \
	  test ! $$file -nt $(NETLIST) || { echo "FAIL $(1): $$file is newer than $(NETLIST)"; exit 1; }; \
	done
	@log=$(NETLIST_DIR)/$(1).log; start=$$(date +%s); \
	  if timeout $(NETLIST_TIMEOUT) \
	    $(call sim_netlist_run,$(call netlist_files,$(2)),$(3),$(NETLIST_SEED),$(NETLIST_DEFINES)) $(4) \
	    > $$log 2>&1 && grep -q '^TEST PASSED' $$log && ! grep -q 'TEST FAILED' $$log; \
	  then echo "PASS $(1), $$(($$(date +%s) - start)) s"; \
	  else echo "FAIL $(1) ($$log)"; exit 1; fi
endef

netlist-test:
	$(call netlist_run,netlist-test,dv/top/tb_top.f,tb_top,+lcw_case=a8_jobs +lcw_valid=70 +lcw_ready=70)

netlist-reset:
	$(call netlist_run,netlist-reset,dv/top/tb_reset_x.f,tb_reset_x,)

# Share of lane cycles that the clock gates hold closed, per mode, rank and L total
.PHONY: gate-share
GATE_SHARE_RUNS := top_gate_share.s1

gate-share:
	@mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(GATE_SHARE_RUNS)))
	@for run in $(GATE_SHARE_RUNS); do \
	  grep -qx pass $(TEST_DIR)/$$run.result || { echo "FAIL gate-share: $$run"; exit 1; }; \
	  grep -q '^MEASURE gate_lane_share' $(TEST_DIR)/$$run.log || { echo "FAIL gate-share: $$run measured nothing"; exit 1; }; \
	  echo "class gated_share REs"; \
	  sed -n 's/^MEASURE gate_lane_share\.\([^=]*\)=\([0-9.]*\) (\([0-9]*\) REs.*/\1 \2 \3/p' $(TEST_DIR)/$$run.log; \
	done | column -t

# Figures of the reference model, outside the per-landing checks
.PHONY: ber accuracy
PYTHON ?= python3

ber:
	@$(PYTHON) dv/model/ber_fixed.py

accuracy:
	@$(PYTHON) dv/model/accuracy.py

check-tools:
	@for tool in verilator verilator_coverage slang sby yosys yosys-abc yices-smt2 bitwuzla \
	  $(FLOW_TOOLS) timeout python3; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done

clean:
	rm -rf build

FORCE:
include dv/top/random.mk
