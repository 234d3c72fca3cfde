# Timing constraints for sfu_aoa (ASAP7, times in ps)

set clk_period 2000
set clk_setup_uncertainty 50
set clk_hold_uncertainty 20
set input_delay_max 500
set input_delay_min 100
set output_delay_max 500
set output_delay_min 0

create_clock -name clk -period $clk_period [get_ports clk]

# Setup keeps room for jitter and for the skew that the clock tree will add.
# Hold launches and captures on the same edge, so jitter drops out and only a
# skew margin is left. Hold is repaired after clock tree synthesis.
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $clk_hold_uncertainty [get_clocks clk]

# data inputs
set data_inputs [get_ports {adc_a_valid adc_a_i0* adc_a_q0* adc_a_i1* adc_a_q1* \
  adc_b_valid adc_b_i0* adc_b_q0* adc_b_i1* adc_b_q1* rx_suspend \
  psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs

# outputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# reset
# rst_n only reaches the asynchronous pins of the reset synchronizer, whose
# release is retimed to clk inside the block, so no path from the port is
# timed. It still carries the delays of the data inputs, like every port.
set_input_delay -clock clk -max $input_delay_max [get_ports rst_n]
set_input_delay -clock clk -min $input_delay_min [get_ports rst_n]
set_false_path -from [get_ports rst_n]
