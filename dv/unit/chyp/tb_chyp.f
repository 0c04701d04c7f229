rtl/lcw_pkg.sv
rtl/lcw_gate_pkg.sv
rtl/lcw_clock_gate.sv
rtl/lcw_chyp_pkg.sv
rtl/lcw_rmul.sv
rtl/lcw_lane_pos.sv
rtl/lcw_chyp_delay.sv
rtl/lcw_chyp_apr_delay.sv
rtl/lcw_chyp_list.sv
rtl/lcw_chyp_flip.sv
rtl/lcw_chyp_group.sv
rtl/lcw_chyp_redetect.sv
rtl/lcw_chyp_decide.sv
rtl/lcw_chyp.sv
dv/unit/chyp/tb_chyp.sv
