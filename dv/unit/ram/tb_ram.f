rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/lcw_ram_1r1w.sv
rtl/lcw_ram_1p.sv
rtl/lcw_clock_gate.sv
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram_1p_check.sv
dv/unit/ram/tb_clock_gate_check.sv
dv/unit/ram/tb_ram.sv
