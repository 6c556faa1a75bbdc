# CLOCK
set clk_period 2034
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT BUDGETS
# The neighbours launch and capture on clk through their own flops, so each
# side gets a third of the period for its clock-to-output and routing. The
# minimum is one neighbour flop's clock-to-output on a short wire.
set io_max [expr {round($clk_period * 0.33)}]
set io_min 20

set clk_port [get_ports clk]
set rst_port [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $rst_port]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min -$io_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# RESET
# At the top, rst_n only reaches the asynchronous pins of the two-flop
# synchronizer, whose release is re-timed to clk, so the port carries no
# timed path. A unit laid out alone takes the synchronized reset on its
# rst_n, which is timed as a data input for recovery and removal.
set sync_nets [get_nets -quiet rst_sync_n]
if {[llength $sync_nets] > 0} {
  set_input_delay -max 0 -clock clk $rst_port
  set_input_delay -min 0 -clock clk $rst_port
  set_false_path -from $rst_port
  set reset_net $sync_nets
} else {
  set_input_delay -max $io_max -clock clk $rst_port
  set_input_delay -min $io_min -clock clk $rst_port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $rst_port
  set reset_net [get_nets rst_n]
}

# The synchronized reset is one unbuffered net until placement buffers it, so
# it stays ideal in synthesis and its recovery is timed after layout.
if {![info exists ::env(TMO_RESET_TIMED)]} {
  set_ideal_network $reset_net
}
