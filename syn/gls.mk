# Gate-level simulation of the synthesized bridge

SYN_DIR ?= $(BUILD)/syn
GLS_DIR ?= $(BUILD)/gls
GLS_NETLIST := $(SYN_DIR)/pal_bridge/pal_bridge.v
GLS_DESIGN := $(shell find rtl -type f -not -path 'rtl/flink/*' -not -name 'pal_flink.f') syn/pal_bridge.sdc tools/synth.tcl
GLS_TEST ?= smoke
GLS_SEED ?= 1

.PHONY: gls gls-test gls-reset

gls: gls-test gls-reset

# Reuse the netlist of the synth target unless the design is newer
$(GLS_NETLIST): $(GLS_DESIGN)
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@echo "gls: synthesizing pal_bridge, the netlist is missing or older than the design"
	@rm -f $@
	@$(call synth_run,pal_bridge,rtl/pal_bridge.f,$(SYN_DIR)/pal_bridge)
	@test -s $@ || { echo "gls: synthesis wrote no netlist $@"; exit 1; }

# One top-level test on the netlist
gls-test: $(GLS_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@echo "gls: $(GLS_TEST) on $(GLS_NETLIST), seed $(GLS_SEED)"
	@$(call gls_run,dv/gls/files.f,$(GLS_NETLIST),tb,$(GLS_SEED)) +test=$(GLS_TEST) \
	  > $(GLS_DIR)/$(GLS_TEST).log 2>&1; status=$$?; \
	grep -E '^(\[[0-9]+\] )?$(GLS_TEST):' $(GLS_DIR)/$(GLS_TEST).log; \
	if [ $$status -ne 0 ] || ! grep -q '^$(GLS_TEST): PASS$$' $(GLS_DIR)/$(GLS_TEST).log; then \
	  tail -n 20 $(GLS_DIR)/$(GLS_TEST).log; \
	  echo "gls: $(GLS_TEST) failed on the netlist, log in $(GLS_DIR)/$(GLS_TEST).log"; exit 1; \
	fi; \
	echo "gls: $(GLS_TEST) passed on the netlist"

# Reset from unknown state, every control output checked
gls-reset: $(GLS_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@echo "gls: reset_x on $(GLS_NETLIST), seed $(GLS_SEED)"
	@$(call gls_run,dv/gls/reset_x.f,$(GLS_NETLIST),reset_x,$(GLS_SEED)) \
	  > $(GLS_DIR)/reset_x.log 2>&1; status=$$?; \
	grep -E '^(\[[0-9]+\] )?reset_x:|ERROR' $(GLS_DIR)/reset_x.log; \
	if [ $$status -ne 0 ] || ! grep -q '^reset_x: PASS$$' $(GLS_DIR)/reset_x.log; then \
	  echo "gls: reset_x failed on the netlist, log in $(GLS_DIR)/reset_x.log"; exit 1; \
	fi; \
	echo "gls: reset_x passed on the netlist"
