# Output packer with at most four groups held and a free watched group position
[tasks]
prove
data
cover

[options]
prove: mode bmc
prove: depth 30
data: mode bmc
data: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
data: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DLCW_FORMAL_NO_DATA --top lcw_pack_formal -G CHECK_DATA=0 lcw_pkg.sv lcw_ram_1r1w.sv fakeregfile_64x64.sv fakeram7_64x256.sv lcw_pack.sv lcw_pack_formal.sv
data: read_slang --top lcw_pack_formal lcw_pkg.sv lcw_ram_1r1w.sv fakeregfile_64x64.sv fakeram7_64x256.sv lcw_pack.sv lcw_pack_formal.sv
cover: read_slang --top lcw_pack_formal lcw_pkg.sv lcw_ram_1r1w.sv fakeregfile_64x64.sv fakeram7_64x256.sv lcw_pack.sv lcw_pack_formal.sv
prep -top lcw_pack_formal

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_ram_1r1w.sv
../../rtl/asap7/fakeregfile_64x64.sv
../../rtl/asap7/fakeram7_64x256.sv
../../rtl/lcw_pack.sv
lcw_pack_formal.sv
