# Constrained-random top-level cases, drawn by the reference model into build/random when a
# run needs them. The generator writes gates.txt last. The tests themselves are registered in
# dv/tests.mk.
RANDOM_CASE = $(RANDOM_DIR)/s$(1)-n$(RANDOM_RES)

$(foreach seed,$(RANDOM_SEEDS),$(foreach dir,$(TEST_DIR) $(COVERAGE_DIR), \
  $(eval $(dir)/top_random_$(seed).s$(seed).result: $(call RANDOM_CASE,$(seed))/gates.txt)))

$(RANDOM_DIR)/s%-n$(RANDOM_RES)/gates.txt: dv/model/gen_random_cases.py $(wildcard dv/model/*.py)
	@mkdir -p $(@D)
	@$(PYTHON) dv/model/gen_random_cases.py --seed $* --res $(RANDOM_RES) --out $(@D) \
	  > $(@D).log 2>&1 || { cat $(@D).log; rm -f $@; false; }

# Long run outside CI: make regress SEEDS="..." [SIM=verilator] [RANDOM_RES=...]
SEEDS ?= $(shell seq 1001 1064)
.PHONY: regress
regress:
	@$(MAKE) --no-print-directory -k test RANDOM_SEEDS="$(SEEDS)" \
	  TESTS="$(addprefix top_random_,$(SEEDS))"
