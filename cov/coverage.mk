# Line, branch and cover point coverage under Verilator

COV_DIR ?= $(BUILD)/cov
COV_MIN ?= 90
COV_PLAN ?= doc/test_plan.rst
FL_COV_PLAN ?= doc/flink/test_plan.rst
COV_TIMEOUT ?= 600
export COV_TIMEOUT

# Seeds come from the Makefile's seeds_of where it is defined
cov_seeds = $(or $(if $(value seeds_of),$(call seeds_of,$(1))),$(SEEDS),1)

# Runs as kind:name:seed
COV_UNIT_JOBS := $(foreach u,$(UNITS),$(foreach s,$(call cov_seeds,$(u)),unit:$(u):$(s)))
COV_TOP_JOBS := $(foreach t,$(TOP_TESTS),$(foreach s,$(call cov_seeds,$(t)),top:$(t):$(s)))

# Flit link runs on the seeds of flink.mk
FL_COV_UNIT_JOBS := $(foreach t,$(FL_TESTS),$(foreach s,$(call fl_seeds_of,$(t)),flunit:$(t):$(s)))
FL_COV_TOP_JOBS := $(foreach t,$(FL_TOP_TESTS),$(foreach s,$(call fl_seeds_of,$(t)),fltop:$(t):$(s)))

# Run and summarize: $(1) report folder, $(2) jobs, $(3) lowest percentage,
# $(4) test plan whose cover points must be hit, or nothing, $(5) sources
# counted, as an lcov pattern
define cov_flow
	@rm -rf $(1)
	@mkdir -p $(1)/dat
	@status=0; \
	cov/run.sh $(COV_DIR)/build $(1)/dat $(2) || status=1; \
	cov/summary.sh $(1) $(3) '$(4)' '$(5)' || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL"; exit 1; fi; \
	echo "coverage: PASS"
endef

.PHONY: coverage flink-coverage

# Every unit testbench and top-level test, gated on the whole RTL
coverage: flink-coverage
	$(call cov_flow,$(COV_DIR)/all,$(COV_UNIT_JOBS) $(COV_TOP_JOBS),$(COV_MIN),$(COV_PLAN),rtl/*)

# Every flit link unit testbench and top-level test, gated on rtl/flink alone
flink-coverage:
	$(call cov_flow,$(COV_DIR)/flink,$(FL_COV_UNIT_JOBS) $(FL_COV_TOP_JOBS),$(COV_MIN),$(FL_COV_PLAN),rtl/flink/*)

# One flit link testbench, reported without the gate
flink-coverage-%:
	$(call cov_flow,$(COV_DIR)/flink-$*,$(if $(wildcard dv/flink/unit/$*/files.f),$(foreach s,$(call fl_seeds_of,$*),flunit:$*:$(s)),$(foreach s,$(call fl_seeds_of,$*),fltop:$*:$(s))),0,,rtl/flink/*)

# One testbench (a unit name or a top-level test), reported without the gate
coverage-%:
	$(call cov_flow,$(COV_DIR)/$*,$(if $(wildcard dv/unit/$*/files.f),$(foreach s,$(call cov_seeds,$*),unit:$*:$(s)),$(foreach s,$(call cov_seeds,$*),top:$*:$(s))),0,,rtl/*)
