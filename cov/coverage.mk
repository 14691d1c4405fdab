# Line, branch and cover point coverage under Verilator

COV_DIR ?= $(BUILD)/cov
COV_MIN ?= 90
COV_PLAN ?= doc/test_plan.rst
COV_TIMEOUT ?= 600
export COV_TIMEOUT

# Seeds come from the Makefile's seeds_of where it is defined
cov_seeds = $(or $(if $(value seeds_of),$(call seeds_of,$(1))),$(SEEDS),1)

# Runs as kind:name:seed
COV_UNIT_JOBS := $(foreach u,$(UNITS),$(foreach s,$(call cov_seeds,$(u)),unit:$(u):$(s)))
COV_TOP_JOBS := $(foreach t,$(TOP_TESTS),$(foreach s,$(call cov_seeds,$(t)),top:$(t):$(s)))

# Run and summarize: $(1) report folder, $(2) jobs, $(3) lowest percentage,
# $(4) test plan whose cover points must be hit, or nothing
define cov_flow
	@rm -rf $(1)
	@mkdir -p $(1)/dat
	@status=0; \
	cov/run.sh $(COV_DIR)/build $(1)/dat $(2) || status=1; \
	cov/summary.sh $(1) $(3) $(4) || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL"; exit 1; fi; \
	echo "coverage: PASS"
endef

.PHONY: coverage

# Every unit testbench and top-level test, gated on the whole RTL
coverage:
	$(call cov_flow,$(COV_DIR)/all,$(COV_UNIT_JOBS) $(COV_TOP_JOBS),$(COV_MIN),$(COV_PLAN))

# One testbench (a unit name or a top-level test), reported without the gate
coverage-%:
	$(call cov_flow,$(COV_DIR)/$*,$(if $(wildcard dv/unit/$*/files.f),$(foreach s,$(call cov_seeds,$*),unit:$*:$(s)),$(foreach s,$(call cov_seeds,$*),top:$*:$(s))),0,)
