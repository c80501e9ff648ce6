# Timing constraints of vy_l1t_top and of each of its units alone (ASAP7
# times in picoseconds). Port sets come from all_inputs and all_outputs, so
# the same file serves every top module.

set clock_period 2772
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# A third of the period is left to the neighbour for the maximum and a short
# wire for the minimum. Every unit output leaves a register, a macro or a
# constant, so the third on the output side is wire only. The chip pins
# pready_o, pslverr_o and jet_tvalid_o are driven by logic, which their third
# covers.
set io_max [expr {$clock_period / 3.0}]
set io_min 20

# The neighbours sit on the same clock tree at the top. Once the layout flow
# has placed the design and sources this file again with placed set (in
# syn/pre_cts.tcl), port delays count from the clock at one register inside,
# so the ports see the insertion delay that the neighbours' registers see.
set placed [expr {[info exists placed] && $placed}]
set reference {}
if {$placed} {
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![string match fakeram* [get_property [get_cells -of_objects $pin] ref_name]]} {
      set reference [list -reference_pin $pin]
      break
    }
  }
}

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk {*}$reference -max $io_max $inputs
set_input_delay -clock clk {*}$reference -min $io_min $inputs
set_output_delay -clock clk {*}$reference -max $io_max [all_outputs]
set_output_delay -clock clk {*}$reference -min $io_min [all_outputs]

# OTHER DOMAINS
# daq_busy_i is a level from the DAQ clock domain and enters through the
# two-flop synchronizer of the throttle, so no path from it is timed.
set busy [get_ports -quiet daq_busy_i]
if {[llength $busy] > 0} {
  set_false_path -from $busy
}

# At the top, rst_ni is asserted asynchronously from outside and released
# through the reset synchronizer, so no path from the port is timed. A unit
# alone gets the synchronizer's output, which is released on a clock edge and
# keeps its input delays.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# RESET PINS BEFORE PLACEMENT
# Until placement the reset is one unbuffered net to every register, so only
# data pins are timed. Once placement has buffered the net, recovery and
# removal are timed too.
if {!$placed} {
  set_false_path -to [all_registers -async_pins]
}
