-f rtl/lcw_sim.f
dv/top/tb_top_pkg.sv
dv/top/tb_top_gate_pkg.sv
dv/top/tb_top_source.sv
dv/top/tb_top_sink.sv
dv/common/lcw_axil_host.sv
dv/top/tb_top_score.sv
dv/top/tb_top_protocol.sv
dv/top/tb_top_cover.sv
dv/top/tb_top_random_cover.sv
dv/top/tb_top_gate_probe.sv
dv/top/tb_top_gates.sv
dv/top/tb_top.sv
