# Line, branch and cover point coverage under Verilator

COV_DIR ?= $(BUILD)/cov
COV_MIN ?= 90
COV_PLAN ?= doc/test_plan.rst
FL_COV_PLAN ?= doc/flink/test_plan.rst
COV_TIMEOUT ?= 600
export COV_TIMEOUT

# Coverage runs carry the names of the test runs (kind-name-seed). Each
# testbench is built once under $(COV_DIR)/build, in the folder of its file
# list, and each run leaves its data in $(COV_DIR)/runs.
cov_build = $(COV_DIR)/build/$(patsubst %/files.f,%,$(call run_list,$(1)))
cov_verdicts = $(addprefix $(COV_DIR)/runs/,$(addsuffix .verdict,$(1)))

# The runs that coverage takes from a list of test runs: every run, except
# that a test listed in KNOWN_FAIL keeps only its first seed, which must
# pass. Verilator stops a run at its first error, so a known failure would
# leave no coverage data and fail the gate.
cov_runs = $(filter-out $(foreach t,$(KNOWN_FAIL),$(wordlist 2,$(words $(1)),$(filter $(t)-%,$(1)))),$(1))

# The bridge's runs; each block's include has its own set
COV_RUNS = $(call cov_runs,$(BRIDGE_TEST_RUNS))

# Builds that start ahead of other jobs, because a top-level build and its
# longest run form the longest chain of the verification goals
COV_FIRST := $(COV_DIR)/build/dv/top/built

# Report: $(1) report folder, $(2) runs, $(3) lowest percentage, $(4) test
# plan whose cover points must be hit, or nothing, $(5) sources counted, as
# an lcov pattern
define cov_report
	@rm -rf $(1)
	@status=0; \
	cov/run.sh collect $(COV_DIR)/runs $(1) $(2) || status=1; \
	cov/summary.sh $(1) $(3) '$(4)' '$(5)' || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAIL"; exit 1; fi; \
	echo "coverage: PASS"
endef

.PHONY: coverage

# Every unit testbench and top-level test of the bridge, gated on the whole RTL
coverage: $(COV_FIRST) $(call cov_verdicts,$(COV_RUNS))
	$(call cov_report,$(COV_DIR)/all,$(COV_RUNS),$(COV_MIN),$(COV_PLAN),rtl/*)

# Build one testbench; every make call rebuilds, and Verilator skips the
# steps whose inputs did not change. Every testbench's build is named as a
# target, so that the runs find this rule ahead of top-% and unit-%.
COV_BUILDS := $(patsubst %/files.f,$(COV_DIR)/build/%/built,$(wildcard dv/*/files.f dv/*/*/files.f dv/*/*/*/files.f))

$(COV_BUILDS):

$(COV_DIR)/build/%/built: FORCE
	@$(TIME_JOB) cov/run.sh build $(COV_DIR)/build/$* $*/files.f

# Run one test on its testbench's build, which it alone waits for
.SECONDEXPANSION:
$(COV_DIR)/runs/%.verdict: $$(call cov_build,$$*)/built FORCE
	@$(TIME_JOB) cov/run.sh run $(call cov_build,$*) $(COV_DIR)/runs $* $(call run_seed,$*) $(call run_args,$*)

# One testbench, a unit name or a top-level test, reported without the gate
coverage-%:
	@$(MAKE) --no-print-directory cov-one COV_ONE_RUNS="$(if $(wildcard dv/unit/$*/files.f),$(foreach s,$(call seeds_of,$*),unit-$*-$(s)),$(foreach s,$(call seeds_of,$*),top-$*-$(s)))" COV_ONE_NAME=$*

# The runs of COV_ONE_RUNS, reported in $(COV_DIR)/COV_ONE_NAME
.PHONY: cov-one

cov-one: $(call cov_verdicts,$(COV_ONE_RUNS))
	$(call cov_report,$(COV_DIR)/$(COV_ONE_NAME),$(COV_ONE_RUNS),0,,$(or $(COV_ONE_SOURCES),rtl/*))
