# Timing constraints of lcw_top_mimo (ASAP7 units, ps)

# 400 MHz. Sub-modules behind the clock gates take their stage clocks as ports
# instead, and each of those is the same clock.
create_clock -name i_clk -period 2500 [get_ports -quiet {i_clk i_stage_clk*}]

# Ports: up to 40% of the period outside the block, and nothing at least.
# The reset and the static scan test enable are timed as data.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max 1000 $data_inputs
set_input_delay -clock i_clk -min 0 $data_inputs
set_output_delay -clock i_clk -max 1000 [all_outputs]
set_output_delay -clock i_clk -min 0 [all_outputs]
