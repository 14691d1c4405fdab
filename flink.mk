# Flit link build and test

FL_INC := rtl/flink/include
FL_FILES := rtl/pal_flink.f

# Expected macros: the replay buffer's four RAMs and two share register
# files, and the receive buffer's eight RAMs
FL_MACROS := fakeram7_256x256:12 fakeregfile_128x64:2

# Units with RTL, each with rtl/flink/<unit>/<unit>.f and top pal_fl_<unit>
FL_UNITS := enc dec lnk tx rpl rx

# Unit testbenches in dv/flink/unit/<name>, run as flunit-<name>
FL_TESTS := dec enc enc_loop lnk tx rpl txrpl rx rx_small

# Fixed seeds, overridable per test as FL_SEEDS_<name>
FL_SEEDS_lnk ?= 1 2 3
FL_SEEDS_tx ?= 1 2 3
FL_SEEDS_rpl ?= 1 2 3
FL_SEEDS_rx ?= 1 2 3 4 5 6 7 8
FL_SEEDS_rx_small ?= 1 2 3 4 5 6 7 8
fl_seeds_of = $(or $(FL_SEEDS_$(1)),$(SEEDS))

# Top-level tests, chosen by +test=<name> in dv/flink/top and run as fltop-<name>
FL_TOP_TESTS := smoke fl_random_init regs goodput correctable uncorrectable latency retrain \
                rpl_corrupt nak_lost_wrap holes3 nakq_overflow ed_128 retrain_mid_replay \
                burst_25_26 hdr_impossible tlast_early tlast_late peer_reset \
                pause_w1 pause_w128 peer_reset_inits reset_mid_flit retrain_resume \
                one_way_failed reset_a reset_b \
                fl_model_m1_ack_passes_goback fl_model_m2_ack_passes_range \
                fl_model_m3_goback_nothing_missing fl_model_m4_lost_nak_no_held_flit \
                fl_model_p1_bypass_moves_e fl_model_p2_read_meets_write \
                fl_model_p3_bypass_behind_delivery nakq_retrain retrain_ack_progress \
                fall_nak_ack fall_ack_muted reinit_peer_init retrain_ack_short retrain_ack_limit0 \
                retrain_ack_request retrain_after_flush retrain_flush_sweep retrain_at_bind random
FL_SEEDS_random ?= 1 2 3 4
FL_SEEDS_retrain_at_bind ?= 1 2 3
FL_SEEDS_uncorrectable ?= 1 2 3 4 5 6 7 8

FL_TEST_RUNS := $(foreach t,$(FL_TESTS),$(foreach s,$(call fl_seeds_of,$(t)),flunit-$(t)-$(s))) \
                $(foreach t,$(FL_TOP_TESTS),$(foreach s,$(call fl_seeds_of,$(t)),fltop-$(t)-$(s)))
TEST_RUNS += $(FL_TEST_RUNS)

# Testbenches of the flit link's runs
bench_list_flunit = dv/flink/unit/$(1)/files.f
bench_list_fltop = dv/flink/top/files.f
bench_args_fltop = +test=$(1)

# Coverage of every flit link run, gated on rtl/flink alone; the bridge's
# coverage target runs it too
.PHONY: flink-coverage

coverage: flink-coverage

COV_FIRST += $(COV_DIR)/build/dv/flink/top/built

flink-coverage: $(COV_DIR)/build/dv/flink/top/built $(call cov_verdicts,$(call cov_runs,$(FL_TEST_RUNS)))
	$(call cov_report,$(COV_DIR)/flink,$(call cov_runs,$(FL_TEST_RUNS)),$(COV_MIN),$(FL_COV_PLAN),rtl/flink/*)

# One flit link testbench, reported without the gate
flink-coverage-%:
	@$(MAKE) --no-print-directory cov-one COV_ONE_RUNS="$(if $(wildcard dv/flink/unit/$*/files.f),$(foreach s,$(call fl_seeds_of,$*),flunit-$*-$(s)),$(foreach s,$(call fl_seeds_of,$*),fltop-$*-$(s)))" COV_ONE_NAME=flink-$* COV_ONE_SOURCES='rtl/flink/*'

# File list of one unit alone: $(1) unit
fl_unit_list = +incdir+$(FL_INC) -f rtl/common/common.f -f rtl/flink/$(1)/$(1).f -f dv/models/models.f

.PHONY: flink-lint flink-test flink-elab

ifneq ($(FL_UNITS),)
lint: flink-lint
elab: flink-elab
endif

# Lint each unit as its own top
flink-lint:
	@test -n "$(FL_UNITS)" || { echo "flink-lint: no units listed"; exit 1; }
	@for u in $(FL_UNITS); do \
	  echo "flink-lint: Verilator -Wall on pal_fl_$$u"; \
	  verilator --lint-only -Wall lint/waivers.vlt $(call fl_unit_list,$$u) --top-module pal_fl_$$u || exit 1; \
	  echo "flink-lint: slang on pal_fl_$$u"; \
	  slang --top pal_fl_$$u -Werror $(call fl_unit_list,$$u) || exit 1; \
	done
	@echo "flink-lint: Verilator -Wall on $(FL_FILES), top pal_flink"
	verilator --lint-only -Wall lint/waivers.vlt -f $(FL_FILES) -f dv/models/models.f --top-module pal_flink
	@echo "flink-lint: slang on $(FL_FILES), top pal_flink"
	slang --top pal_flink -Werror -f $(FL_FILES) -f dv/models/models.f
	@echo "flink-lint: passed"

# Every flit link unit and top-level test
FL_TEST_RESULTS = $(addprefix $(BUILD)/test/,$(addsuffix .result,$(FL_TEST_RUNS)))

flink-test: $(FL_TEST_RESULTS)
	@test -n "$(FL_TEST_RUNS)" || { echo "flink-test: no tests listed"; exit 1; }
	@$(call test_count,flink-test,$(FL_TEST_RUNS),$(FL_TEST_RESULTS))

# One flit link unit test, output to the terminal
flunit-%:
	@test -f dv/flink/unit/$*/files.f || { echo "no dv/flink/unit/$*/files.f"; exit 1; }
	@for s in $(call fl_seeds_of,$*); do \
	  echo "flunit $* seed $$s"; \
	  $(call sim_run,dv/flink/unit/$*/files.f,tb,$$s) $(sim_flags_$*) || exit 1; \
	done

# One flit link top-level test, output to the terminal
fltop-%:
	@test -f dv/flink/top/files.f || { echo "no dv/flink/top/files.f"; exit 1; }
	@for s in $(call fl_seeds_of,$*); do \
	  echo "fltop $* seed $$s"; \
	  $(call sim_run,dv/flink/top/files.f,tb,$$s) +test=$* $(sim_flags_$*) || exit 1; \
	done

# Read each unit as synthesis does
flink-elab:
	@test -n "$(FL_UNITS)" || { echo "flink-elab: no units listed"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@for u in $(FL_UNITS); do \
	  echo "+incdir+$(FL_INC)" > $(BUILD)/elab/pal_fl_$$u.f; \
	  echo "-f rtl/common/common.f" >> $(BUILD)/elab/pal_fl_$$u.f; \
	  echo "-f rtl/flink/$$u/$$u.f" >> $(BUILD)/elab/pal_fl_$$u.f; \
	  echo "elab: pal_fl_$$u"; \
	  $(call elab_run,pal_fl_$$u,$(BUILD)/elab/pal_fl_$$u.f,$(MACRO_MODELS)) > $(BUILD)/elab/pal_fl_$$u.log 2>&1; \
	  status=$$?; cat $(BUILD)/elab/pal_fl_$$u.log; \
	  if [ $$status -ne 0 ]; then echo "elab: pal_fl_$$u failed"; exit 1; fi; \
	  if grep -E -q '$(ELAB_FINDINGS)' $(BUILD)/elab/pal_fl_$$u.log; then echo "elab: findings in the pal_fl_$$u log"; exit 1; fi; \
	done
	@echo "elab: pal_flink from $(FL_FILES)"
	@$(call elab_run,pal_flink,$(FL_FILES),$(MACRO_MODELS)) > $(BUILD)/elab/pal_flink.log 2>&1; \
	status=$$?; cat $(BUILD)/elab/pal_flink.log; \
	if [ $$status -ne 0 ]; then echo "elab: pal_flink failed"; exit 1; fi; \
	if grep -E -q '$(ELAB_FINDINGS)' $(BUILD)/elab/pal_flink.log; then echo "elab: findings in the pal_flink log"; exit 1; fi
	@echo "flink-elab: passed"

# Expected macros of a unit synthesized alone: the receive buffer's four
# banks of two RAMs, and the replay buffer's four RAMs and the two register
# files that hold its shares
FL_SYN_MACROS_rx := fakeram7_256x256:8
FL_SYN_MACROS_rpl := fakeram7_256x256:4 fakeregfile_128x64:2

# Synthesize one unit alone with the bridge's constraints
flsynth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f rtl/flink/$*/$*.f || { echo "no rtl/flink/$*/$*.f"; exit 1; }
	@mkdir -p $(SYN_DIR)/pal_fl_$*
	@printf '%s\n' '+incdir+$(FL_INC)' '-f rtl/common/common.f' '-f rtl/flink/$*/$*.f' \
	  > $(SYN_DIR)/pal_fl_$*/files.f
	@echo "synth: pal_fl_$* alone"
	@$(call synth_run,pal_fl_$*,$(SYN_DIR)/pal_fl_$*/files.f,$(SYN_DIR)/pal_fl_$*)
	@$(call synth_summary,$(SYN_DIR)/pal_fl_$*,pal_fl_$*,$(FL_SYN_MACROS_$*))

# The whole flit link at the slow corner, with the bridge's constraints
.PHONY: flink-synth
flink-synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@echo "synth: pal_flink from $(FL_FILES)"
	@$(call synth_run,pal_flink,$(FL_FILES),$(SYN_DIR)/pal_flink)
	@$(call synth_summary,$(SYN_DIR)/pal_flink,pal_flink,$(FL_MACROS))

# One-line RTL faults from dv/flink/mutants.tsv, each run on a copy of the tree
.PHONY: flink-mutants

mutants: flink-mutants

flink-mutants: $(call mutant_results,flink,dv/flink/mutants.tsv)
	python3 scripts/mutants.py --block flink report --results $(BUILD)/mutants

# Layout of each flit link unit with the bridge's configuration and
# constraints. The whole flit link is past 40,000 cells, so it is laid out
# unit by unit.
FL_PNR_UNITS ?= $(FL_UNITS)

.PHONY: flink-pnr $(addprefix flpnr-,$(FL_PNR_UNITS))

pnr: flink-pnr

# One unit: synthesis, the layout flow, its checks and the equivalence proof
$(addprefix flpnr-,$(FL_PNR_UNITS)): flpnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/pal_fl_$*
	@mkdir -p $(PNR_DIR)/pal_fl_$*/synth
	@printf '%s\n' '+incdir+$(FL_INC)' '-f rtl/common/common.f' '-f rtl/flink/$*/$*.f' \
	  > $(PNR_DIR)/pal_fl_$*/synth/files.f
	@echo "pnr: synthesizing pal_fl_$*"
	@$(call synth_run,pal_fl_$*,$(PNR_DIR)/pal_fl_$*/synth/files.f,$(PNR_DIR)/pal_fl_$*/synth)
	@echo "pnr: layout of pal_fl_$* in $(PNR_DIR)/pal_fl_$*"
	@$(call pnr_run,pal_fl_$*,$(PNR_DIR)/pal_fl_$*/synth/pal_fl_$*.v,$(PNR_DIR)/pal_fl_$*)
	@$(call corner_run,pal_fl_$*,$(PNR_DIR)/pal_fl_$*)
	@python3 syn/pnr_check.py --dir $(PNR_DIR)/pal_fl_$* --top pal_fl_$* \
	  --corners $(PNR_DIR)/pal_fl_$*/corners.txt --sdc $(SYN_SDC) --macros "$(FL_SYN_MACROS_$*)" \
	  > $(PNR_DIR)/pal_fl_$*/check.txt; status=$$?; cat $(PNR_DIR)/pal_fl_$*/check.txt; \
	echo "pnr: equivalence of the routed pal_fl_$* against its RTL"; \
	$(call eqc_run,pal_fl_$*,$(PNR_DIR)/pal_fl_$*/synth,$(PNR_DIR)/pal_fl_$*) || status=1; \
	exit $$status

# Every unit, keeping going past failures
flink-pnr:
	@fail=0; \
	for u in $(FL_PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) flpnr-$$u || fail=$$((fail+1)); \
	done; \
	echo "flink-pnr: $$fail of $(words $(FL_PNR_UNITS)) units failed"; \
	test $$fail -eq 0

# Gate-level runs of the synthesized flit link
FL_GLS_NETLIST := $(SYN_DIR)/pal_flink/pal_flink.v
FL_GLS_DESIGN := $(shell find rtl/flink rtl/common -type f) $(FL_FILES) syn/pal_bridge.sdc tools/synth.tcl
FL_GLS_DIR ?= $(BUILD)/gls/flink
FL_GLS_TEST ?= smoke
FL_GLS_SEED ?= 1

.PHONY: flink-gls flink-gls-test flink-gls-reset

gls: flink-gls

flink-gls: flink-gls-test flink-gls-reset

# Reuse the netlist of flink-synth unless the design is newer
$(FL_GLS_NETLIST): $(FL_GLS_DESIGN)
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@echo "gls: synthesizing pal_flink, the netlist is missing or older than the design"
	@rm -f $@
	@$(call synth_run,pal_flink,$(FL_FILES),$(SYN_DIR)/pal_flink)
	@test -s $@ || { echo "gls: synthesis wrote no netlist $@"; exit 1; }

# One top-level test on the netlist
flink-gls-test: $(FL_GLS_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(FL_GLS_DIR)
	@echo "gls: $(FL_GLS_TEST) on $(FL_GLS_NETLIST), seed $(FL_GLS_SEED)"
	@$(call gls_run,dv/flink/gls/files.f,$(FL_GLS_NETLIST),tb,$(FL_GLS_SEED)) +test=$(FL_GLS_TEST) \
	  > $(FL_GLS_DIR)/$(FL_GLS_TEST).log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL)' $(FL_GLS_DIR)/$(FL_GLS_TEST).log; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS$$' $(FL_GLS_DIR)/$(FL_GLS_TEST).log; then \
	  tail -n 20 $(FL_GLS_DIR)/$(FL_GLS_TEST).log; \
	  echo "gls: $(FL_GLS_TEST) failed on the flit link netlist, log in $(FL_GLS_DIR)/$(FL_GLS_TEST).log"; exit 1; \
	fi; \
	echo "gls: $(FL_GLS_TEST) passed on the flit link netlist"

# Reset from unknown state, every control output checked
flink-gls-reset: $(FL_GLS_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(FL_GLS_DIR)
	@echo "gls: reset_x on $(FL_GLS_NETLIST), seed $(FL_GLS_SEED)"
	@$(call gls_run,dv/flink/gls/reset_x.f,$(FL_GLS_NETLIST),reset_x,$(FL_GLS_SEED)) \
	  > $(FL_GLS_DIR)/reset_x.log 2>&1; status=$$?; \
	grep -E '^(\[[0-9]+\] )?reset_x:|ERROR' $(FL_GLS_DIR)/reset_x.log; \
	if [ $$status -ne 0 ] || ! grep -q '^reset_x: PASS$$' $(FL_GLS_DIR)/reset_x.log; then \
	  echo "gls: reset_x failed on the flit link netlist, log in $(FL_GLS_DIR)/reset_x.log"; exit 1; \
	fi; \
	echo "gls: reset_x passed on the flit link netlist"
