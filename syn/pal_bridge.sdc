# Palau-D2D timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 Liberty files
set clock_period 2500
set io_delay_max [expr {0.2 * $clock_period}]
set io_delay_min 50
set port_load 4.0

# Inputs of the blocks pal_bridge, pal_flink and pal_tm, as they appear on
# each unit
set block_input_patterns {s_axis_* m_axis_* m_xoff phy_* psel penable pwrite paddr pwdata pause}

# Every other data input of a unit is driven by a neighbouring unit, whose
# clock tree a unit laid out alone does not see. Such an input changes no
# earlier than the neighbour's outputs, which changed 105 ps or more after
# the clock edge at the fast corner in every routed unit. The layout check
# fails a unit whose outputs to its neighbours change earlier than this.
set unit_input_delay_min 100

# Core clock, shared with the PHY parallel interface
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Sort data inputs into block inputs and unit inputs, leaving out the
# clock and the reset
set block_inputs {}
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  regsub {\[.*$} [get_name $port] {} base
  if {$base eq "rst_n"} {
    continue
  }
  set from_block 0
  foreach pattern $block_input_patterns {
    if {[string match $pattern $base]} {
      set from_block 1
    }
  }
  if {$from_block} {
    lappend block_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
set data_inputs [concat $block_inputs $unit_inputs]
set data_outputs [all_outputs]

# Budget a fifth of the period outside the block on each side
set_input_delay -clock clk -max $io_delay_max $data_inputs
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk -min $io_delay_min $block_inputs
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk -min $unit_input_delay_min $unit_inputs
}
set_output_delay -clock clk -max $io_delay_max $data_outputs
set_output_delay -clock clk -min $io_delay_min $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load $data_outputs

# The reset is asynchronous at every flop, and its release is synchronous
# to clk, because the integrator's reset synchronizer drives the port. Its
# release gets the budget of a block input, so the layout checks recovery
# and removal at every reset pin. Before placement the reset net is one
# unbuffered tree, so synthesis times data pins only and leaves rst_n as a
# false path. The layout flow sets TIME_RESET to 1 to time it.
if {[info exists ::env(TIME_RESET)] && $::env(TIME_RESET) eq "1"} {
  set_input_delay -clock clk -max $io_delay_max [get_ports rst_n]
  set_input_delay -clock clk -min $io_delay_min [get_ports rst_n]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
} else {
  set_false_path -from [get_ports rst_n]
}
