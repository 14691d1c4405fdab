# Layout and equivalence recipes

PNR_EXE = $(shell command -v $(PNR))

# Run the layout flow on a netlist: $(1) top, $(2) netlist, $(3) work folder
pnr_run = mkdir -p $(3) && \
	$(MAKE) --no-print-directory -C $(3) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) PNR_TOP=$(1) \
	  PNR_NETLIST=$(abspath $(2)) PNR_SDC=$(abspath $(SYN_SDC)) \
	  WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(SYN_THREADS) \
	  > $(3)/flow.log 2>&1 \
	|| { tail -n 30 $(3)/flow.log; echo "pnr: layout flow of $(1) failed, log in $(3)/flow.log"; exit 1; }

# Report the slack of a routed layout at each corner: $(1) top, $(2) work
# folder. The report goes to corners.txt in the work folder.
corner_run = PNR_RESULTS=$(abspath $(2))/results/asap7/$(1)/base \
	PNR_LIBS_WC="$(PNR_LIBS_WC)" PNR_LIBS_BC="$(PNR_LIBS_BC)" \
	$(PNR) -no_init -no_splash -threads 1 -exit syn/corner_slack.tcl > $(2)/corners.txt 2>&1 \
	|| echo "pnr: slack report of each corner failed, log in $(2)/corners.txt"

# Write the job of one equivalence check of in/net.v against in/ref.v, as
# shell commands: $(1) top, $(2) libraries, $(3) mode, $(4) resets as
# 'name: 0' items, $(5) further 'key: value' lines, each quoted
eqc_job = { echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach l,$(2),'$(l)'))]"; \
	  echo "mode: $(3)"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "reset: {$(4)}"; \
	  echo "reset_cycles: 2"; \
	  printf '%s\n' $(5); \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqc.log'"; }

# Prove the routed netlist equal to the RTL: $(1) top, $(2) synthesis folder
# with files.f and stages, $(3) work folder. The checker refuses inputs in its
# own folder, so they go one folder below it.
eqc_run = rm -rf $(3)/eqc && mkdir -p $(3)/eqc/in && \
	$(SYN) ref --top $(1) $(foreach l,$(SYN_LIBS),--lib $(l)) \
	  --findings $(3)/eqc/in/ref.findings -o $(3)/eqc/in/ref.v -f $(2)/files.f \
	  > $(3)/eqc/ref.log 2>&1 && \
	cp $(3)/results/asap7/$(1)/base/6_final.v $(3)/eqc/in/net.v && \
	cp -r $(2)/stages $(3)/eqc/in/stages && \
	$(call eqc_job,$(1),$(SYN_LIBS),replace,rst_n: 0,"hints: ['in/stages']" "budget_wall_s: 1800") \
	  > $(3)/eqc/job.yaml && \
	(cd $(3)/eqc && $(EQC) --config job.yaml > verdict.txt 2>&1); \
	eqc_status=$$?; grep -h "Verdict" $(3)/eqc/verdict.txt; \
	if [ $$eqc_status -eq 0 ]; then echo "PASS $(1) equivalence"; \
	else echo "FAIL $(1) equivalence (exit $$eqc_status, see $(3)/eqc)"; false; fi

comma := ,
