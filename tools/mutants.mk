# Mutant equivalence recipe

# Prove a mutated copy of the tree equal to the RTL from reset: $(1) top,
# $(2) file list, $(3) mutated tree, $(4) work folder, $(5) libraries,
# $(6) resets held low. The mutant is synthesized, and both the RTL and the
# mutant are then proved equal to that netlist, so the two are equal at the
# top. The checker refuses inputs in its own folder, so they go one below.
mutant_proof = rm -rf $(4) && mkdir -p $(4)/rtl/in $(4)/mutant/in && \
	$(SYN) ref --top $(1) $(foreach l,$(5),--lib $(l)) -f $(2) \
	  -o $(abspath $(4))/rtl/in/ref.v > $(4)/ref_rtl.log 2>&1 && \
	(cd $(3) && $(SYN) ref --top $(1) $(foreach l,$(5),--lib $(l)) -f $(2) \
	  -o $(abspath $(4))/mutant/in/ref.v) > $(4)/ref_mutant.log 2>&1 && \
	(cd $(3) && $(SYN) --top $(1) $(foreach l,$(5),--lib $(l)) --threads 1 \
	  $(foreach p,$(SYN_DONT_USE),--dont-use '$(p)') --same-polarity \
	  -o $(abspath $(4))/net.v -f $(2)) > $(4)/synth.log 2>&1 \
	|| { tail -n 5 $(4)/*.log; echo "mutant proof: $(1) could not be read or synthesized"; exit 1; }; \
	for side in rtl mutant; do \
	  cp $(4)/net.v $(4)/$$side/in/net.v; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$(1)'"; \
	    echo "verilog_design2_top: '$(1)'"; \
	    echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach l,$(5),'$(l)'))]"; \
	    echo "mode: reset"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['clk']"; \
	    resets=""; for r in $(6); do resets="$${resets:+$$resets, }$$r: 0"; done; \
	    echo "reset: {$$resets}"; \
	    echo "reset_cycles: 2"; \
	    echo "threads: 2"; \
	    echo "budget_wall_s: 1500"; \
	    echo "report_json: 'report.json'"; \
	    echo "log_file: 'eqc.log'"; } > $(4)/$$side/job.yaml; \
	  (cd $(4)/$$side && $(EQC) --config job.yaml > verdict.txt 2>&1); \
	  status=$$?; \
	  echo "mutant proof: $$side against the mutant's netlist: $$(grep -h 'Verdict' $(4)/$$side/verdict.txt | tail -n 1 | sed 's/.*Verdict: //' | cut -c1-120)"; \
	  if [ $$status -ne 0 ]; then \
	    echo "mutant proof: $(1) not proved ($$side, exit $$status, see $(4)/$$side)"; exit 1; \
	  fi; \
	done; \
	echo "mutant proof: $(1) equivalent"
