# Palau-D2D build and test

include tools/tools.mk

BUILD ?= build

include tools/synth.mk
include tools/pnr.mk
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
             xoff_one_class

# Fixed seeds, overridable per test as SEEDS_<name>
SEEDS ?= 1
SEEDS_lnk ?= 1 2 3
SEEDS_random ?= 1 2 3 4 5 6 7 8
seeds_of = $(or $(SEEDS_$(1)),$(SEEDS))

# Solver behind randomize() in the Verilator runs of the top-level bench.
# Yices answers several times faster than Verilator's default, z3, and the
# bench randomizes every packet.
export VERILATOR_SOLVER ?= yices-smt2 --incremental

include flink.mk
include tm.mk

.PHONY: all lint test elab model formal mutants clean versions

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

# Run every unit and top-level test in parallel, keep going past failures
TEST_RUNS := $(foreach u,$(UNITS),$(foreach s,$(call seeds_of,$(u)),unit-$(u)-$(s))) \
             $(foreach u,$(TOP_TESTS),$(foreach s,$(call seeds_of,$(u)),top-$(u)-$(s))) \
             $(FL_TEST_RUNS)
JOBS ?= $(shell nproc)

test:
	@rm -rf $(BUILD)/test
	@mkdir -p $(BUILD)/test
	@echo "test: $(words $(TEST_RUNS)) runs on $(JOBS) jobs"
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix $(BUILD)/test/,$(addsuffix .result,$(TEST_RUNS)))
	@pass=$$(cat $(BUILD)/test/*.result | grep -c '^PASS' || true); \
	fail=$$(( $(words $(TEST_RUNS)) - pass )); \
	grep -h '^FAIL' $(BUILD)/test/*.result || true; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# One run: kind-name-seed, its log beside its one-line result
$(BUILD)/test/%.result:
	@kind=$(word 1,$(subst -, ,$*)); name=$(word 2,$(subst -, ,$*)); seed=$(word 3,$(subst -, ,$*)); \
	if [ $$kind = unit ]; then list=dv/unit/$$name/files.f; plus=; \
	elif [ $$kind = flunit ]; then list=dv/flink/unit/$$name/files.f; plus=; \
	elif [ $$kind = fltop ]; then list=dv/flink/top/files.f; plus=+test=$$name; \
	else list=dv/top/files.f; plus=+test=$$name; fi; \
	if [ ! -f $$list ]; then echo "FAIL $$kind $$name seed $$seed (no $$list)" > $@; \
	elif $(call sim_run,$$list,tb,$$seed) $$plus $(sim_flags_$(word 2,$(subst -, ,$*))) > $(BUILD)/test/$*.log 2>&1; then \
	  echo "PASS $$kind $$name seed $$seed" > $@; \
	else echo "FAIL $$kind $$name seed $$seed (see $(BUILD)/test/$*.log)" > $@; fi; \
	cat $@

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
	  $(call sim_run,dv/unit/$*/files.f,tb,$$s) || exit 1; \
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

formal:
	@test -n "$(PROOFS)" || { echo "formal: no formal/*/*.sby found"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@rm -f $(PROOF_RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(PROOF_RESULTS)
	@pass=$$(cat $(PROOF_RESULTS) | grep -c '^PASS' || true); \
	fail=$$(( $(words $(PROOF_RESULTS)) - pass )); \
	echo "formal: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# One proof file, its tasks in parallel; only a plain pass of every task counts
$(BUILD)/formal/%.result:
	@p=$(filter %/$*.sby,$(PROOFS)); \
	echo "formal: $$p"; \
	if sby -f --prefix $(BUILD)/formal/$* $$p > $(BUILD)/formal/$*.log 2>&1 \
	   && grep -q 'DONE (PASS' $(BUILD)/formal/$*.log \
	   && ! grep -E -q 'DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)' $(BUILD)/formal/$*.log; then \
	  echo "PASS $*" > $@; \
	else \
	  echo "FAIL $* (see $(BUILD)/formal/$*.log)" > $@; \
	fi; \
	cat $@

# One-line RTL faults from dv/mutants.tsv, each run on a copy of the tree
mutants:
	python3 scripts/mutants.py run

clean:
	rm -rf $(BUILD)

# Gate-level runs and coverage
include tools/gls.mk
include syn/gls.mk
include cov/coverage.mk
