# Traffic manager build and test

TM_INC := rtl/tm/include
TM_FILES := rtl/pal_tm.f

# Expected macros: two data macros and one side macro in each of 16 banks
TM_MACROS := fakeram7_256x256:32 fakeram7_256x32:16
TM_SIDE_LIB = $(SYN_LIB_DIR)/fakeram7_256x32.lib
TM_MACRO_MODELS = $(MACRO_MODELS) dv/models/fakeram7_256x32.v

# Units with RTL, each with rtl/tm/<unit>/<unit>.f and top pal_tm_<unit>.
# A unit is listed in the landing that brings its RTL.
TM_UNITS := in adm buf qm sch out regs

# Set to pal_tm in the landing that brings rtl/tm/top/pal_tm.v
TM_TOP := pal_tm

# Unit testbenches in dv/tm/unit/<name>, run as tmunit-<name>
TM_TESTS := buf qm
TM_SEEDS_buf ?= 1 2 3
TM_SEEDS_qm ?= 1 2 3
TM_SEEDS_random ?= 1 2 3 4 5 6
TM_SEEDS_latency ?= 1 2 3

# Known issues, listed as the Makefile's KNOWN_FAIL describes
KNOWN_FAIL += tmtop-port_rate
KNOWN_KINDS_tmtop-port_rate := failures of: 65-byte target$$
KNOWN_ERRORS_tmtop-port_rate := : test port_rate failed$$

# Scheduler with port outputs, and the port outputs alone
TM_TESTS += sch out
TM_SEEDS_sch := 1 2 3
TM_SEEDS_out := 1 2 3

# Known issue: out_late delays two reads in a row by the read engine's worst
# delay, and only its gap check may fail
TM_TESTS += out_late
TM_SEEDS_out_late := 1
KNOWN_FAIL += tmunit-out_late
KNOWN_KINDS_tmunit-out_late := failures of: no gap$$
KNOWN_ERRORS_tmunit-out_late := dropped TVALID on [0-9]+ cycles inside packets$$|: pal_tm_out: TVALID dropped inside a packet$$|: FAIL: pal_tm_out unit test, [0-9]+ errors$$

# Known issue: sch_dwrr runs the DWRR, jumbo-quantum and strict priority
# phases alone, on a seed where a class misses its share by over 2%
TM_TESTS += sch_dwrr
TM_SEEDS_sch_dwrr := 9 10
KNOWN_FAIL += tmunit-sch_dwrr
KNOWN_KINDS_tmunit-sch_dwrr := failures of: dwrr share$$
KNOWN_ERRORS_tmunit-sch_dwrr := has [0-9.]+% of the bytes, its quantum [0-9.]+%$$|: FAIL: pal_tm_sch with pal_tm_out unit test, [0-9]+ errors$$

# Top-level tests, chosen by +test=<name> in dv/tm/top and run as tmtop-<name>
TM_TOP_TESTS := smoke latency ingress_rate port_rate incast dwrr shaper pause lossy_settle \
  reset_mid back_to_back xoff_ignored abort oversize keep_fault random tails_one_bank \
  jumbo_xoff xon_headroom

# Units whose share of the mutant table has joined CI
TM_MUTANT_UNITS := in adm buf qm sch out regs

# Fixed seeds, overridable per test as TM_SEEDS_<name>
tm_seeds_of = $(or $(TM_SEEDS_$(1)),$(SEEDS))

# Admission and ingress unit tests
TM_TESTS += adm in
TM_SEEDS_adm := 1 2 3 4
TM_SEEDS_in := 1 2 3 4

TM_TEST_RUNS := $(strip \
  $(foreach t,$(TM_TESTS),$(foreach s,$(call tm_seeds_of,$(t)),tmunit-$(t)-$(s))) \
  $(foreach t,$(TM_TOP_TESTS),$(foreach s,$(call tm_seeds_of,$(t)),tmtop-$(t)-$(s))))

# File list of one unit alone: $(1) unit
tm_unit_list = +incdir+$(TM_INC) -f rtl/common/common.f -f rtl/tm/$(1)/$(1).f -f dv/models/models.f

.PHONY: tm-lint tm-test tm-elab tm-synth tm-model tm-mutants tm-none

# Join CI only with something listed, and say so when nothing is
ifneq ($(strip $(TM_UNITS)),)
lint: tm-lint
elab: tm-elab
else
lint elab: tm-none
endif

ifneq ($(TM_TEST_RUNS),)
test: tm-test
else
test: tm-none
endif

ifneq ($(strip $(TM_MUTANT_UNITS)),)
mutants: tm-mutants
else
mutants: tm-none
endif

tm-none:
	@echo "tm: nothing of the traffic manager is listed yet, so none of it was checked"

# With nothing listed, say so instead of passing
ifeq ($(strip $(TM_UNITS)),)
tm-lint tm-elab:
	@echo "$@: no units listed, nothing checked"
endif
ifeq ($(TM_TEST_RUNS),)
tm-test:
	@echo "tm-test: no tests listed, nothing run"
endif
ifeq ($(strip $(TM_MUTANT_UNITS)),)
tm-mutants:
	@echo "tm-mutants: no units listed, nothing run"
endif

ifneq ($(strip $(TM_UNITS)),)
# Lint each unit as its own top, then the block
tm-lint:
	@for u in $(TM_UNITS); do \
	  echo "tm-lint: Verilator -Wall on pal_tm_$$u"; \
	  verilator --lint-only -Wall lint/waivers.vlt $(call tm_unit_list,$$u) --top-module pal_tm_$$u || exit 1; \
	  echo "tm-lint: slang on pal_tm_$$u"; \
	  slang --top pal_tm_$$u -Werror $(call tm_unit_list,$$u) || exit 1; \
	done; \
	if [ -n "$(TM_TOP)" ]; then \
	  echo "tm-lint: Verilator -Wall on $(TM_FILES), top $(TM_TOP)"; \
	  verilator --lint-only -Wall lint/waivers.vlt -f $(TM_FILES) -f dv/models/models.f --top-module $(TM_TOP) || exit 1; \
	  echo "tm-lint: slang on $(TM_FILES), top $(TM_TOP)"; \
	  slang --top $(TM_TOP) -Werror -f $(TM_FILES) -f dv/models/models.f || exit 1; \
	else echo "tm-lint: pal_tm is not listed, the block was not linted whole"; fi; \
	echo "tm-lint: passed for $(TM_UNITS) $(TM_TOP)"

# Read each unit, and the block once listed, as synthesis does
tm-elab:
	@mkdir -p $(BUILD)/elab
	@for u in $(TM_UNITS); do \
	  printf '%s\n' '+incdir+$(TM_INC)' '-f rtl/common/common.f' "-f rtl/tm/$$u/$$u.f" > $(BUILD)/elab/pal_tm_$$u.f; \
	  echo "elab: pal_tm_$$u"; \
	  $(call elab_run,pal_tm_$$u,$(BUILD)/elab/pal_tm_$$u.f,$(TM_MACRO_MODELS)) > $(BUILD)/elab/pal_tm_$$u.log 2>&1; \
	  status=$$?; cat $(BUILD)/elab/pal_tm_$$u.log; \
	  if [ $$status -ne 0 ]; then echo "elab: pal_tm_$$u failed"; exit 1; fi; \
	  if grep -E -q '$(ELAB_FINDINGS)' $(BUILD)/elab/pal_tm_$$u.log; then echo "elab: findings in the pal_tm_$$u log"; exit 1; fi; \
	done
	@if [ -z "$(TM_TOP)" ]; then echo "tm-elab: pal_tm is not listed, the block was not read whole"; exit 0; fi; \
	echo "elab: $(TM_TOP) from $(TM_FILES)"; \
	$(call elab_run,$(TM_TOP),$(TM_FILES),$(TM_MACRO_MODELS)) > $(BUILD)/elab/$(TM_TOP).log 2>&1; \
	status=$$?; cat $(BUILD)/elab/$(TM_TOP).log; \
	if [ $$status -ne 0 ]; then echo "elab: $(TM_TOP) failed"; exit 1; fi; \
	if grep -E -q '$(ELAB_FINDINGS)' $(BUILD)/elab/$(TM_TOP).log; then echo "elab: findings in the $(TM_TOP) log"; exit 1; fi; \
	echo "tm-elab: passed for $(TM_UNITS) $(TM_TOP)"
endif

ifneq ($(TM_TEST_RUNS),)
# Every traffic manager unit and top-level test, run in the make pool
TM_TEST_RESULTS = $(addprefix $(BUILD)/tmtest/,$(addsuffix .result,$(TM_TEST_RUNS)))

tm-test: $(TM_TEST_RESULTS)
	@$(call test_count,tm-test,$(TM_TEST_RUNS),$(TM_TEST_RESULTS))
endif

# One run: kind-name-seed, its log beside its one-line result; every make
# call reruns it
$(BUILD)/tmtest/%.result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@kind=$(word 1,$(subst -, ,$*)); name=$(word 2,$(subst -, ,$*)); seed=$(word 3,$(subst -, ,$*)); \
	if [ $$kind = tmunit ]; then list=dv/tm/unit/$$name/files.f; plus=; \
	else list=dv/tm/top/files.f; plus=+test=$$name; fi; \
	if [ ! -f $$list ]; then echo "FAIL $$kind $$name seed $$seed (no $$list)" > $@; \
	elif $(TIME_JOB) $(call sim_run,$$list,tb,$$seed) $$plus $(sim_flags_$(word 2,$(subst -, ,$*))) > $(BUILD)/tmtest/$*.log 2>&1; then \
	  echo "PASS $$kind $$name seed $$seed" > $@; \
	elif grep -q 'checks failed' $(BUILD)/tmtest/$*.log \
	  && $(call known_only,$(call run_test,$*),$(BUILD)/tmtest/$*.log); then \
	  echo "KNOWN FAIL $$kind $$name seed $$seed, a listed known issue (see $(BUILD)/tmtest/$*.log)" > $@; \
	else echo "FAIL $$kind $$name seed $$seed (see $(BUILD)/tmtest/$*.log)" > $@; fi; \
	cat $@

# One unit test, output to the terminal
tmunit-%:
	@test -f dv/tm/unit/$*/files.f || { echo "no dv/tm/unit/$*/files.f"; exit 1; }
	@for s in $(call tm_seeds_of,$*); do \
	  echo "tmunit $* seed $$s"; \
	  $(call sim_run,dv/tm/unit/$*/files.f,tb,$$s) $(sim_flags_$*) || exit 1; \
	done

# One top-level test, output to the terminal
tmtop-%:
	@test -f dv/tm/top/files.f || { echo "no dv/tm/top/files.f"; exit 1; }
	@for s in $(call tm_seeds_of,$*); do \
	  echo "tmtop $* seed $$s"; \
	  $(call sim_run,dv/tm/top/files.f,tb,$$s) +test=$* $(sim_flags_$*) || exit 1; \
	done

# Synthesize one unit alone; the side macros need their own library
tmsynth-%: SYN_LIBS += $(TM_SIDE_LIB)
tmsynth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f rtl/tm/$*/$*.f || { echo "no rtl/tm/$*/$*.f"; exit 1; }
	@mkdir -p $(SYN_DIR)/pal_tm_$*
	@printf '%s\n' '+incdir+$(TM_INC)' '-f rtl/common/common.f' '-f rtl/tm/$*/$*.f' \
	  > $(SYN_DIR)/pal_tm_$*/files.f
	@echo "synth: pal_tm_$* alone"
	@$(call synth_run,pal_tm_$*,$(SYN_DIR)/pal_tm_$*/files.f,$(SYN_DIR)/pal_tm_$*)
	@$(call synth_summary,$(SYN_DIR)/pal_tm_$*,pal_tm_$*,$(TM_SYN_MACROS_$*))

# The whole block at the slow corner
tm-synth: SYN_LIBS += $(TM_SIDE_LIB)
tm-synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(TM_TOP)" || { echo "tm-synth: pal_tm is not listed, nothing to synthesize"; exit 1; }
	@echo "synth: $(TM_TOP) from $(TM_FILES)"
	@$(call synth_run,$(TM_TOP),$(TM_FILES),$(SYN_DIR)/$(TM_TOP))
	@$(call synth_summary,$(SYN_DIR)/$(TM_TOP),$(TM_TOP),$(TM_MACROS))

# Buffer pipeline protocol model, outside CI. A run past five minutes fails.
TM_MODEL_THREADS ?= 2

tm-model:
	@test -f model/tm_buf.m || { echo "tm-model: no model/tm_buf.m"; exit 1; }
	@mkdir -p $(BUILD)/model
	@echo "tm-model: translating model/tm_buf.m"
	@rumur --threads $(TM_MODEL_THREADS) --output $(BUILD)/model/tm_buf.c model/tm_buf.m
	@cc -O2 -mcx16 -o $(BUILD)/model/tm_buf $(BUILD)/model/tm_buf.c -lpthread
	@echo "tm-model: checking on $(TM_MODEL_THREADS) threads"
	@timeout 300 $(BUILD)/model/tm_buf > $(BUILD)/model/tm_buf.log 2>&1; status=$$?; \
	grep -E 'states,|Status|error|failed|Assertion|Invariant|liveness|cover' $(BUILD)/model/tm_buf.log; \
	if [ $$status -eq 124 ]; then echo "tm-model: ran past five minutes"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/model/tm_buf.log; then \
	  echo "tm-model: failed, see $(BUILD)/model/tm_buf.log"; exit 1; fi; \
	echo "tm-model: passed"

ifneq ($(strip $(TM_MUTANT_UNITS)),)
# One-line RTL faults from dv/tm/mutants.tsv, each run on a copy of the tree
# Rows of the units that have joined CI, each run as a job of the make pool
TM_MUTANT_RESULTS = $(foreach i,$(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ && index(" $(TM_MUTANT_UNITS) ", " " $$2 " ") { print $$1 }' dv/tm/mutants.tsv),$(BUILD)/mutants/tm-$(i).result)

tm-mutants: $(TM_MUTANT_RESULTS)
	python3 scripts/mutants.py --block tm report --results $(BUILD)/mutants --units $(TM_MUTANT_UNITS)
endif
