# Palau-D2D build and test

include tools/tools.mk

BUILD ?= build

include tools/synth.mk
include tools/pnr.mk
include tools/mutants.mk
include syn/syn.mk
include syn/pnr.mk

TOP ?= pal_bridge
FILES ?= rtl/pal_bridge.f
MACRO_MODELS := dv/models/fakeram7_256x256.v dv/models/fakeregfile_128x64.v

# Unit testbenches in dv/unit/<name>; top-level tests share dv/top and are
# chosen by the plusarg +test=<name>
UNITS := crc fifo skid arb ffs ram cell_store cell_queue adm pack rpl rxchk rxbuf coal lnk
TOP_TESTS := smoke goodput latency errors retrain random reset_a reset_b \
             credit_only_flit_lost nak_lost_wrap retrain_mid_replay be_flood_min \
             credit_beyond_alloc window_full xoff_mid_cell xoff_beats init_overlap \
             init_xoff_hang retrain_one_way dup_class_mismatch oversize credit_err \
             lost_cells failed regs random_init model_m1_link_drop model_m2_reset_reuse \
             model_m3_dup_ack model_m4_late_ack goodput_one_class goodput_one_class_be \
             xoff_one_class rewinds_retrain credit_first_edge link_down_irq init_in_active \
             flush_ack_range reinit_in_flush coal_due fall_fields reinit_at_init \
             admission_edges retrain_at_commit

# Known issues: tests that fail for a reason listed in the README's known
# issues, named kind-name (for example tmtop-port_rate). A failed run of
# one of them counts as a known failure, which does not fail its goal, only
# when it finished, each of its "failures of:" lines matches
# KNOWN_KINDS_<kind>-<name>, a pattern anchored at both ends, and each error
# line of the simulator (a bench error, a failed assertion or checker, the
# verdict) matches KNOWN_ERRORS_<kind>-<name>. Any other failure in the
# same run therefore fails it. A block's include adds its own.
KNOWN_FAIL :=

# Whether log $(2) of a failed run of test $(1) holds only its listed known
# failure
known_only = echo " $(KNOWN_FAIL) " | grep -q " $(1) " \
	  && grep -q 'failures of:' $(2) \
	  && ! grep 'failures of:' $(2) | grep -v -E -q '$(KNOWN_KINDS_$(1))' \
	  && ! grep -E '$(SIM_FAILURE_LINE)' $(2) | grep -v -E -q '$(or $(KNOWN_ERRORS_$(1)),^$$)'

# Fixed seeds, overridable per test as SEEDS_<name>
SEEDS ?= 1
SEEDS_lnk ?= 1 2 3
SEEDS_random ?= 1 2 3 4 5 6 7 8
seeds_of = $(or $(SEEDS_$(1)),$(SEEDS))

# Solver behind randomize() in the Verilator runs of the top-level bench.
# Yices answers several times faster than Verilator's default, z3, and the
# bench randomizes every packet.
export VERILATOR_SOLVER ?= yices-smt2 --incremental

# Testbench of each kind of run, given the test name: its file list and
# plusargs. A block's include adds its own kinds.
bench_list_unit = dv/unit/$(1)/files.f
bench_list_top = dv/top/files.f
bench_args_top = +test=$(1)

# Runs are named kind-name-seed
run_kind = $(word 1,$(subst -, ,$(1)))
run_name = $(word 2,$(subst -, ,$(1)))
run_seed = $(word 3,$(subst -, ,$(1)))
run_test = $(call run_kind,$(1))-$(call run_name,$(1))
run_list = $(call bench_list_$(call run_kind,$(1)),$(call run_name,$(1)))
run_args = $(call bench_args_$(call run_kind,$(1)),$(call run_name,$(1)))

# Prefix of every pooled job's command, empty unless you time the jobs,
# for example TIME_JOB='/usr/bin/time -a -o times.txt -f "%e %U %S %C"'
TIME_JOB ?=

# Result files of the mutant table of block $(1), read from $(2)
mutant_results = $(foreach i,$(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ { print $$1 }' $(2)),$(BUILD)/mutants/$(1)-$(i).result)

# Every unit and top-level run; each block's include adds its own
BRIDGE_TEST_RUNS := $(foreach u,$(UNITS),$(foreach s,$(call seeds_of,$(u)),unit-$(u)-$(s))) \
                    $(foreach u,$(TOP_TESTS),$(foreach s,$(call seeds_of,$(u)),top-$(u)-$(s)))
TEST_RUNS := $(BRIDGE_TEST_RUNS)

# The verification goals share one pool of JOBS jobs unless make is given
# -j, so lint, test, elab, coverage, formal and mutants overlap when they
# are asked for together
JOBS ?= $(shell nproc)
POOL_GOALS := all lint test elab coverage formal mutants %-lint %-test %-elab \
              %-coverage %-mutants cov-one
ifeq ($(filter -j%,$(MAKEFLAGS)),)
ifeq ($(filter-out $(POOL_GOALS),$(or $(MAKECMDGOALS),all)),)
MAKEFLAGS += -j$(JOBS)
endif
endif

include cov/coverage.mk
include flink.mk
include tm.mk

# Start the first coverage builds ahead of the other goals' jobs
ifneq ($(filter coverage flink-coverage,$(MAKECMDGOALS)),)
$(firstword $(MAKECMDGOALS)): | $(COV_FIRST)
endif

.PHONY: all lint test elab model formal mutants clean versions FORCE

all: lint test elab

versions:
	@$(tool_versions)

# Lint with Verilator and slang, waivers in lint/waivers.vlt
lint:
	@mkdir -p $(BUILD)/lint
	@echo "lint: Verilator -Wall on $(FILES), top $(TOP)"
	verilator --lint-only -Wall lint/waivers.vlt -f $(FILES) -f dv/models/models.f --top-module $(TOP)
	@echo "lint: slang on $(FILES), top $(TOP)"
	slang --top $(TOP) -Werror -f $(FILES) -f dv/models/models.f
	@echo "lint: passed"

# Run every unit and top-level test in the pool, keep going past failures
TEST_RESULTS = $(addprefix $(BUILD)/test/,$(addsuffix .result,$(TEST_RUNS)))

test: $(TEST_RESULTS)
	@$(call test_count,test,$(TEST_RUNS),$(TEST_RESULTS))

# Count the results of goal $(1): its runs $(2) and result files $(3)
test_count = pass=$$(cat $(3) | grep -c '^PASS' || true); \
	known=$$(cat $(3) | grep -c '^KNOWN' || true); \
	fail=$$(( $(words $(2)) - pass - known )); \
	grep -h '^FAIL' $(3) || true; \
	grep -h '^KNOWN' $(3) || true; \
	echo "$(1): $$known failed as listed known issues"; \
	echo "$(1): $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# One run, its log beside its one-line result; every make call reruns it
$(BUILD)/test/%.result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@verdict="$(call run_kind,$*) $(call run_name,$*) seed $(call run_seed,$*)"; \
	list=$(call run_list,$*); \
	log=$(BUILD)/test/$*.log; \
	if [ ! -f "$$list" ]; then echo "FAIL $$verdict (no $$list)" > $@; \
	elif $(TIME_JOB) $(call sim_run,$$list,tb,$(call run_seed,$*)) $(call run_args,$*) \
	     $(sim_flags_$(call run_name,$*)) > $$log 2>&1; then \
	  echo "PASS $$verdict" > $@; \
	elif $(call known_only,$(call run_test,$*),$$log); then \
	  echo "KNOWN FAIL $$verdict, a listed known issue (see $$log)" > $@; \
	else echo "FAIL $$verdict (see $$log)" > $@; fi; \
	cat $@

FORCE:

# One top-level test, output to the terminal
top-%:
	@for s in $(call seeds_of,$*); do \
	  echo "top $* seed $$s"; \
	  $(call sim_run,dv/top/files.f,tb,$$s) +test=$* $(sim_flags_$*) || exit 1; \
	done

# One unit test, output to the terminal
unit-%:
	@test -f dv/unit/$*/files.f || { echo "no dv/unit/$*/files.f"; exit 1; }
	@for s in $(call seeds_of,$*); do \
	  echo "unit $* seed $$s"; \
	  $(call sim_run,dv/unit/$*/files.f,tb,$$s) $(sim_flags_$*) || exit 1; \
	done

# Read the design as synthesis does; refuse latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP) from $(FILES)"
	@$(call elab_run,$(TOP),$(FILES),$(MACRO_MODELS)) > $(BUILD)/elab/$(TOP).log 2>&1; \
	status=$$?; cat $(BUILD)/elab/$(TOP).log; \
	if [ $$status -ne 0 ]; then echo "elab: failed"; exit 1; fi; \
	if grep -E -q '$(ELAB_FINDINGS)' $(BUILD)/elab/$(TOP).log; then echo "elab: findings in the log"; exit 1; fi; \
	echo "elab: passed"

# Murphi models, outside CI
MODELS := $(wildcard model/*.m)

model:
	@test -n "$(MODELS)" || { echo "model: no model/*.m found"; exit 1; }
	@mkdir -p $(BUILD)/model
	@for m in $(MODELS); do \
	  n=$$(basename $$m .m); \
	  echo "model: $$n"; \
	  rumur --output $(BUILD)/model/$$n.c $$m || exit 1; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$n || { echo "model: $$n failed or ran past five minutes"; exit 1; }; \
	done

# Formal proofs; an undecided or failed proof fails
PROOFS := $(wildcard formal/*/*.sby)

PROOF_RESULTS := $(foreach p,$(PROOFS),$(BUILD)/formal/$(basename $(notdir $(p))).result)

formal: $(PROOF_RESULTS)
	@test -n "$(PROOFS)" || { echo "formal: no formal/*/*.sby found"; exit 1; }
	@pass=$$(cat $(PROOF_RESULTS) | grep -c '^PASS' || true); \
	fail=$$(( $(words $(PROOF_RESULTS)) - pass )); \
	echo "formal: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# One proof file, its tasks in parallel; only a plain pass of every task counts
$(BUILD)/formal/%.result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@p=$(filter %/$*.sby,$(PROOFS)); \
	echo "formal: $$p"; \
	if $(TIME_JOB) sby -f --prefix $(BUILD)/formal/$* $$p > $(BUILD)/formal/$*.log 2>&1 \
	   && grep -q 'DONE (PASS' $(BUILD)/formal/$*.log \
	   && ! grep -E -q 'DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)' $(BUILD)/formal/$*.log; then \
	  echo "PASS $*" > $@; \
	else \
	  echo "FAIL $* (see $(BUILD)/formal/$*.log)" > $@; \
	fi; \
	cat $@

# One-line RTL faults of the bridge's table, each applied to a copy of the
# tree and run against its test in the pool
mutants: $(call mutant_results,bridge,dv/mutants.tsv)
	python3 scripts/mutants.py --block bridge report --results $(BUILD)/mutants

$(BUILD)/mutants/%.result: FORCE
	@mkdir -p $(@D)
	@$(TIME_JOB) python3 scripts/mutants.py --block $(word 1,$(subst -, ,$*)) one $(word 2,$(subst -, ,$*)) --result $@

# Prove a mutant that survived its test equal to the RTL at MUTANT_TOP.
# scripts/mutants.py calls this with the mutated copy and a work folder.
MUTANT_LIST ?= $(FILES)
MUTANT_RESETS ?= rst_n
MUTANT_LIBS = $(SYN_LIBS) $(if $(filter tm,$(MUTANT_BLOCK)),$(TM_SIDE_LIB))

# Tests listed as known issues, whose failures scripts/mutants.py never
# counts as kills
.PHONY: known-fail
known-fail:
	@echo $(KNOWN_FAIL)

.PHONY: mutant-proof
mutant-proof:
	@test -n "$(MUTANT_TOP)" -a -d "$(MUTANT_COPY)" -a -n "$(MUTANT_OUT)" \
	  || { echo "mutant proof: MUTANT_TOP, MUTANT_COPY and MUTANT_OUT are needed"; exit 1; }
	@$(call mutant_proof,$(MUTANT_TOP),$(MUTANT_LIST),$(MUTANT_COPY),$(MUTANT_OUT),$(MUTANT_LIBS),$(MUTANT_RESETS))

clean:
	rm -rf $(BUILD)

# Gate-level runs
include tools/gls.mk
include syn/gls.mk
