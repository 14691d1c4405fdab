# Gate-level simulation options

# Run a netlist testbench in four states with the cell models' specify
# blocks left out, so the cells carry no delays and no timing checks. The
# simulator's default start is unknown for every register and cell, and
# no two-state or initial-value option is given on purpose.
# $(1) file list, $(2) netlist, $(3) top, $(4) seed
gls_run = $(SIM) sim -f $(1) $(2) dv/c/pal_dpi.c -sv_lib $(LIBZ) --top $(3) --seed $(4) -nospecify
