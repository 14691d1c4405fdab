# Layout of each unit, sign-off checks and equivalence of the routed netlist

PNR_DIR ?= $(BUILD)/syn/pnr
PNR_UNITS ?= $(SYN_UNITS)

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

# One unit: synthesis, the layout flow, its checks and the equivalence proof
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/pal_$*
	@mkdir -p $(PNR_DIR)/pal_$*/synth
	@printf '%s\n' '+incdir+rtl/include' '-f rtl/common/common.f' \
	  '-f rtl/store/store.f' '-f rtl/$*/$*.f' > $(PNR_DIR)/pal_$*/synth/files.f
	@echo "pnr: synthesizing pal_$*"
	@$(call synth_run,pal_$*,$(PNR_DIR)/pal_$*/synth/files.f,$(PNR_DIR)/pal_$*/synth)
	@echo "pnr: layout of pal_$* in $(PNR_DIR)/pal_$*"
	@$(call pnr_run,pal_$*,$(PNR_DIR)/pal_$*/synth/pal_$*.v,$(PNR_DIR)/pal_$*)
	@$(call corner_run,pal_$*,$(PNR_DIR)/pal_$*)
	@python3 syn/pnr_check.py --dir $(PNR_DIR)/pal_$* --top pal_$* \
	  --corners $(PNR_DIR)/pal_$*/corners.txt --sdc $(SYN_SDC) --macros "$(SYN_MACROS_pal_$*)" \
	  > $(PNR_DIR)/pal_$*/check.txt; status=$$?; cat $(PNR_DIR)/pal_$*/check.txt; \
	echo "pnr: equivalence of the routed pal_$* against its RTL"; \
	$(call eqc_run,pal_$*,$(PNR_DIR)/pal_$*/synth,$(PNR_DIR)/pal_$*) || status=1; \
	exit $$status

# Every unit, keeping going past failures
pnr:
	@fail=0; \
	for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-$$u || fail=$$((fail+1)); \
	done; \
	echo "pnr: $$fail of $(words $(PNR_UNITS)) units failed"; \
	test $$fail -eq 0

# Libraries of the slow (WC) and fast (BC) corners for the slack report of
# each corner, as the layout flow reads them for ASAP7
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_LIBS_WC = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
PNR_LIBS_BC = \
	$(PNR_LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
	$(PNR_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
	$(PNR_LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
	$(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
	$(PNR_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz \
	$(SYN_MACRO_LIBS)
