# Team tools and their options

SIM := poppy
SYN := gatesyn
PNR := laypnr
EQC := eqcheck

# zlib for the DPI model, named without its .so suffix as the simulator wants it
LIBZ := $(basename $(shell gcc -print-file-name=libz.so))

# Run one testbench: $(1) file list, $(2) top, $(3) seed. One build thread
# a run: the default spreads the compile over every core and took up to
# twice the processor time for about the same wall time on a loaded machine.
sim_run = $(SIM) sim -f $(1) dv/c/pal_dpi.c -sv_lib $(LIBZ) --top $(2) --seed $(3) --build-threads 1

# Read a design as synthesis does and refuse latches, loops, undriven and
# multiply driven nets: $(1) top, $(2) file list, $(3) macro models
elab_run = $(SYN) lint --top $(1) --rules chip --no-latches -f $(2) $(foreach m,$(3),--ours $(m))

# The start of the simulator's line for a check, an assertion or a watchdog
# that failed at run time
SIM_FAILURE_LINE := ^(ERROR|FATAL):

# Findings that fail elab even if the exit code passes
ELAB_FINDINGS := latch|LINT-00|multiple conflicting drivers|no driver|logic loop

# Versions for the log
tool_versions = $(SIM) --version; $(SYN) --version; $(PNR) --version; $(EQC) --version

# Extra simulator options of one test, as sim_flags_<test>: the bridges of
# random_init start from a random register and memory state
sim_flags_random_init := --two-state=random:7 --two-state-module pal_bridge

# The flit link codec loop starts both units from a random register state
sim_flags_enc_loop := --two-state=random:7 --two-state-module pal_fl_enc --two-state-module pal_fl_dec
# The receive sequencer's unit tests start from a random register and memory state
sim_flags_rx := --two-state=random:7 --two-state-module pal_fl_rx
sim_flags_rx_small := --two-state=random:7 --two-state-module pal_fl_rx
# Both flit link blocks of the top-level test fl_random_init start from a
# random register and memory state
sim_flags_fl_random_init := --two-state=random:7 --two-state-module pal_flink
