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

# The packer's credit return follows i_llr_tready in the same cycle, because a
# registered return would hold admission back by a slot. It is the one
# unit-to-unit output with logic in front of it, so the two units split its
# cycle: the packer must have it out by 1250 ps, the wire between the units
# gets 150 ps, and the controller takes it at 1400 ps. Each line matches only
# the port of its own unit.
set_output_delay -clock i_clk -max 1250 [get_ports -quiet o_credit_return]
set_input_delay -clock i_clk -max 1400 [get_ports -quiet i_credit_return]
