rtl/lcw_pkg.sv
rtl/lcw_ram_1r1w.sv
rtl/lcw_ram_1p.sv
rtl/lcw_clock_gate.sv
