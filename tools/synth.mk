# Synthesis recipe

# Synthesize one top: $(1) top, $(2) file list, $(3) output folder
synth_run = mkdir -p $(3) && \
	$(SYN) tools/synth.tcl $(1) $(2) $(SYN_SDC) $(3) $(SYN_THREADS) \
	  "$(SYN_DONT_USE)" $(SYN_LIBS) > $(3)/synth.log 2>&1 \
	|| { tail -n 20 $(3)/synth.log; echo "synth: $(1) failed, log in $(3)/synth.log"; exit 1; }

# Print the figures and check them: $(1) output folder, $(2) top,
# $(3) expected macros as KIND:COUNT words
synth_summary = python3 tools/synth_summary.py --dir $(1) --top $(2) --macros "$(3)" \
	> $(1)/summary.txt; status=$$?; cat $(1)/summary.txt; exit $$status
