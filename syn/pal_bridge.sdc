# Palau-D2D timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 Liberty files
set clock_period 2500
set io_delay_max [expr {0.2 * $clock_period}]
set io_delay_min 50
# An input's minimum includes the insertion delay of the clock tree in front
# of the launching flop in the neighbouring unit, which a unit laid out
# alone does not see (about 170 ps at the fast corner)
set input_delay_min 200
set port_load 4.0

# Core clock, shared with the PHY parallel interface
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Collect data ports, leaving out the clock and the reset
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# Budget a fifth of the period outside the block on each side
set_input_delay -clock clk -max $io_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $io_delay_max $data_outputs
set_output_delay -clock clk -min $io_delay_min $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load $data_outputs

# The reset is asynchronous. Its release is synchronized to clk ahead of the
# port, and before placement its net is one unbuffered tree, so paths from it
# are not timed here.
set_false_path -from [get_ports rst_n]
