# Synthesis of the full design and of each unit

SYN_DIR ?= $(BUILD)/syn
SYN_SDC := syn/pal_bridge.sdc
SYN_UNITS := adm pack rpl rxchk coal rxbuf lnk
SYN_THREADS ?= $(shell nproc)

# ASAP7 slow corner, regular threshold cells, macros last
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS = \
	$(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS = \
	$(SYN_LIB_DIR)/fakeram7_256x256.lib \
	$(SYN_LIB_DIR)/fakeregfile_128x64.lib
SYN_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)

# The same cells the ASAP7 platform bars in layout
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Expected macros: 16 and 8 cell-store macros, register files for the
# link tables (4 and 2) and the descriptor and walk rings (3)
SYN_MACROS_pal_bridge := fakeram7_256x256:24 fakeregfile_128x64:9
SYN_MACROS_pal_adm := fakeram7_256x256:16 fakeregfile_128x64:4
SYN_MACROS_pal_rxbuf := fakeram7_256x256:8 fakeregfile_128x64:2
SYN_MACROS_pal_rpl := fakeregfile_128x64:3

.PHONY: synth synth-units $(addprefix synth-,$(SYN_UNITS))

# Full design
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@echo "synth: pal_bridge from rtl/pal_bridge.f"
	@$(call synth_run,pal_bridge,rtl/pal_bridge.f,$(SYN_DIR)/pal_bridge)
	@$(call synth_summary,$(SYN_DIR)/pal_bridge,pal_bridge,$(SYN_MACROS_pal_bridge))

# One unit alone, with the same constraints on its own ports
$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_DIR)/pal_$*
	@printf '%s\n' '+incdir+rtl/include' '-f rtl/common/common.f' \
	  '-f rtl/store/store.f' '-f rtl/$*/$*.f' > $(SYN_DIR)/pal_$*/files.f
	@echo "synth: pal_$* alone"
	@$(call synth_run,pal_$*,$(SYN_DIR)/pal_$*/files.f,$(SYN_DIR)/pal_$*)
	@$(call synth_summary,$(SYN_DIR)/pal_$*,pal_$*,$(SYN_MACROS_pal_$*))

# Every unit, keeping going past failures
synth-units:
	@fail=0; \
	for u in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-$$u || fail=$$((fail+1)); \
	done; \
	echo "synth-units: $$fail of $(words $(SYN_UNITS)) units failed"; \
	test $$fail -eq 0
