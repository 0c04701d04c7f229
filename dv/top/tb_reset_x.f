-f rtl/lcw_sim.f
dv/common/lcw_axil_host.sv
dv/top/tb_reset_x.sv
