# Palau-D2D build and test

include tools/tools.mk

BUILD ?= build
TOP ?= pal_bridge
FILES ?= rtl/pal_bridge.f
MACRO_MODELS := dv/models/fakeram7_256x256.v dv/models/fakeregfile_128x64.v

# Unit testbenches in dv/unit/<name> and top-level tests in dv/top/<name>
UNITS := crc fifo skid arb ram lnk
TOP_TESTS :=

# Fixed seeds, overridable per test as SEEDS_<name>
SEEDS ?= 1
SEEDS_lnk ?= 1 2 3
seeds_of = $(or $(SEEDS_$(1)),$(SEEDS))

.PHONY: all lint test elab model formal clean versions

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

# Run every unit and top-level test, keep going past failures
test:
	@mkdir -p $(BUILD)/test
	@pass=0; fail=0; \
	for t in $(foreach u,$(UNITS),$(foreach s,$(call seeds_of,$(u)),unit/$(u)/$(s))) \
	         $(foreach u,$(TOP_TESTS),$(foreach s,$(call seeds_of,$(u)),top/$(u)/$(s))); do \
	  kind=$${t%%/*}; rest=$${t#*/}; name=$${rest%%/*}; seed=$${rest#*/}; \
	  log=$(BUILD)/test/$$kind-$$name-$$seed.log; \
	  list=dv/$$kind/$$name/files.f; \
	  if [ ! -f $$list ]; then \
	    echo "FAIL $$kind $$name seed $$seed (no $$list)"; fail=$$((fail+1)); continue; \
	  fi; \
	  if $(call sim_run,$$list,tb,$$seed) > $$log 2>&1; then \
	    echo "PASS $$kind $$name seed $$seed"; pass=$$((pass+1)); \
	  else \
	    echo "FAIL $$kind $$name seed $$seed (see $$log)"; fail=$$((fail+1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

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
	  $(BUILD)/model/$$n || exit 1; \
	done

# Formal proofs; an undecided or failed proof fails
PROOFS := $(wildcard formal/*/*.sby)

formal:
	@test -n "$(PROOFS)" || { echo "formal: no formal/*/*.sby found"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@fail=0; \
	for p in $(PROOFS); do \
	  n=$$(basename $$p .sby); \
	  echo "formal: $$p"; \
	  if sby -f --prefix $(BUILD)/formal/$$n $$p > $(BUILD)/formal/$$n.log 2>&1 \
	     && grep -q 'DONE (PASS' $(BUILD)/formal/$$n.log \
	     && ! grep -E -q 'DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)' $(BUILD)/formal/$$n.log; then \
	    echo "PASS $$n"; \
	  else \
	    echo "FAIL $$n (see $(BUILD)/formal/$$n.log)"; fail=$$((fail+1)); \
	  fi; \
	done; \
	test $$fail -eq 0

clean:
	rm -rf $(BUILD)
