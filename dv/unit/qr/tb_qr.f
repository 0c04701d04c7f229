rtl/lcw_pkg.sv
rtl/lcw_qr_pkg.sv
rtl/lcw_clock_gate.sv
rtl/asap7/fakeram7_64x256.sv
rtl/lcw_ram_1p.sv
rtl/lcw_qr_weight.sv
rtl/lcw_qr_scale.sv
rtl/lcw_qr_pivot.sv
rtl/lcw_qr_proj.sv
rtl/lcw_qr.sv
dv/unit/qr/tb_qr.sv
