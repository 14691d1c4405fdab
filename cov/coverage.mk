# Line, branch and cover point coverage under Verilator

COV_DIR ?= $(BUILD)/cov
COV_MIN ?= 90
COV_PLAN ?= doc/test_plan.rst
COV_EXCLUSIONS ?= cov/exclusions.tsv
COV_RTL ?= rtl/pal_bridge.f
COV_TIMEOUT ?= 600
export COV_TIMEOUT

# Seeds come from the Makefile's seeds_of where it is defined
cov_seeds = $(or $(if $(value seeds_of),$(call seeds_of,$(1))),$(SEEDS),1)

# Runs as kind:name:seed
COV_UNIT_JOBS := $(foreach u,$(UNITS),$(foreach s,$(call cov_seeds,$(u)),unit:$(u):$(s)))
COV_TOP_JOBS := $(foreach t,$(TOP_TESTS),$(foreach s,$(call cov_seeds,$(t)),top:$(t):$(s)))

# Expected data file of each run: $(1) data folder, $(2) jobs
cov_dats = $(foreach j,$(2),$(1)/$(subst :,-,$(j)).dat)

# File lists that the runs compile: $(1) jobs
cov_lists = $(sort $(foreach j,$(1),$(if $(filter top:%,$(j)),dv/top/files.f,dv/unit/$(word 2,$(subst :, ,$(j)))/files.f)))

# Run, merge and report: $(1) report folder, $(2) jobs, $(3) report options
define cov_flow
	@rm -rf $(1)
	@mkdir -p $(1)/dat
	@sha1sum $$(find rtl -name '*.v' -o -name '*.sv' | sort) > $(1)/rtl.sha1
	@status=0; \
	cov/run.sh $(COV_DIR)/build $(1)/dat $(2) || status=1; \
	dats=$$(ls $(1)/dat/*.dat 2>/dev/null); \
	if [ -z "$$dats" ]; then echo "coverage: no data files in $(1)/dat"; exit 1; fi; \
	echo "coverage: merging $$(echo $$dats | wc -w) data files"; \
	verilator_coverage --write $(1)/merged.dat $$dats || exit 1; \
	python3 cov/cov_report.py --data $(1)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  $(foreach l,$(call cov_lists,$(2)),--compiled $(l)) \
	  $(foreach d,$(call cov_dats,$(1)/dat,$(2)),--expect $(d)) \
	  --plan $(COV_PLAN) --manifest $(1)/rtl.sha1 --write-rtl $(1)/rtl.dat --missed $(1)/missed.txt \
	  --summary $(1)/summary.txt $(3) || status=1; \
	if [ -f $(1)/rtl.dat ]; then \
	  verilator_coverage --annotate $(1)/annotated --annotate-min 1 $(1)/rtl.dat > $(1)/annotate.log 2>&1 \
	    || { cat $(1)/annotate.log; exit 1; }; \
	  echo "coverage: annotated RTL in $(1)/annotated (lines marked %00 were never run)"; \
	fi; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL"; exit 1; fi; \
	echo "coverage: PASS"
endef

.PHONY: coverage

# Every unit testbench and top-level test, gated on the whole RTL
coverage:
	$(call cov_flow,$(COV_DIR)/all,$(COV_UNIT_JOBS) $(COV_TOP_JOBS),--require $(COV_RTL) --min $(COV_MIN) --plan-gate)

# One testbench (a unit name or a top-level test), reported without the gate
coverage-%:
	$(call cov_flow,$(COV_DIR)/$*,$(if $(wildcard dv/unit/$*/files.f),$(foreach s,$(call cov_seeds,$*),unit:$*:$(s)),$(foreach s,$(call cov_seeds,$*),top:$*:$(s))),--min 0)
