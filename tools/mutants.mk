# Mutant equivalence recipe

# Prove a mutated copy of the tree equal to the RTL from reset: $(1) top,
# $(2) file list, $(3) mutated tree, $(4) work folder, $(5) libraries,
# $(6) resets held low. The mutant is synthesized, and both the RTL and the
# mutant are then proved equal to that netlist, so the two are equal at the
# top. The checker refuses inputs in its own folder, so they go one below.
# Two references that read alike mean that the mutated line is not in the
# top's design (a file outside the list, a module outside the top, or code
# that the top's parameters leave out), so the proof would say nothing of
# the fault and is refused.
mutant_proof = rm -rf $(4) && mkdir -p $(4)/rtl/in $(4)/mutant/in && \
	$(SYN) ref --top $(1) $(foreach l,$(5),--lib $(l)) -f $(2) \
	  -o $(abspath $(4))/rtl/in/ref.v > $(4)/ref_rtl.log 2>&1 && \
	(cd $(3) && $(SYN) ref --top $(1) $(foreach l,$(5),--lib $(l)) -f $(2) \
	  -o $(abspath $(4))/mutant/in/ref.v) > $(4)/ref_mutant.log 2>&1 && \
	(cd $(3) && $(SYN) --top $(1) $(foreach l,$(5),--lib $(l)) --threads 1 \
	  $(foreach p,$(SYN_DONT_USE),--dont-use '$(p)') --same-polarity \
	  -o $(abspath $(4))/net.v -f $(2)) > $(4)/synth.log 2>&1 \
	|| { tail -n 5 $(4)/*.log; echo "mutant proof: $(1) could not be read or synthesized"; exit 1; }; \
	if cmp -s $(4)/rtl/in/ref.v $(4)/mutant/in/ref.v; then \
	  echo "mutant proof: $(1) reads the same with the mutant, so the fault is not in its design"; exit 1; \
	fi; \
	for side in rtl mutant; do \
	  cp $(4)/net.v $(4)/$$side/in/net.v; \
	  resets=""; for r in $(6); do resets="$${resets:+$$resets, }$$r: 0"; done; \
	  $(call eqc_job,$(1),$(5),reset,$$resets,"threads: 2" "budget_wall_s: 1500") \
	    > $(4)/$$side/job.yaml; \
	  (cd $(4)/$$side && $(EQC) --config job.yaml > verdict.txt 2>&1); \
	  status=$$?; \
	  echo "mutant proof: $$side against the mutant's netlist: $$(grep -h 'Verdict' $(4)/$$side/verdict.txt | tail -n 1 | sed 's/.*Verdict: //' | cut -c1-120)"; \
	  if [ $$status -ne 0 ]; then \
	    echo "mutant proof: $(1) not proved ($$side, exit $$status, see $(4)/$$side)"; exit 1; \
	  fi; \
	  python3 tools/mutant_report.py $(4)/$$side/in/ref.v $(4)/$$side/report.json $$side || exit 1; \
	done; \
	echo "mutant proof: $(1) equivalent"
