# Timing constraints of vy_l1t_top (ASAP7 times in picoseconds).

set clock_period 2772
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Lanes, APB and the jet stream are registered on both sides, so a third of
# the period is left to the neighbour for the maximum and none for the minimum.
set io_max [expr {$clock_period / 3.0}]
set io_min 20

set data_inputs [get_ports {lane_tvalid_i* lane_tdata_i* lane_tlast_i* jet_tready_i
  psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The busy level and the reset come from other domains through synchronizers.
set_input_delay -clock clk -max $io_max [get_ports {daq_busy_i rst_ni}]
set_input_delay -clock clk -min $io_min [get_ports {daq_busy_i rst_ni}]
set_false_path -from [get_ports {daq_busy_i rst_ni}]
