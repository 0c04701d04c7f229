rtl/lcw_pkg.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeram7_64x256.sv
rtl/lcw_ram_1r1w.sv
rtl/lcw_pack.sv
dv/formal/lcw_pack_formal.sv
dv/formal/tb_pack_formal.sv
