# Output packer with at most four groups held and a free watched group position.
# The prove task is bounded at 24 cycles from reset, with TDATA left out so that the output
# buffer's data words drop from the model; the data task adds the TDATA checks, bounded at
# 18 cycles. PDR did not close either within the time of a CI run.
[tasks]
prove
data
cover

[options]
prove: mode bmc
prove: depth 24
data: mode bmc
data: depth 18
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
data: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --top lcw_pack_formal -G CHECK_DATA=0 lcw_pkg.sv lcw_ram_1r1w.sv fakeregfile_64x64.sv fakeram7_64x256.sv lcw_pack.sv lcw_pack_formal.sv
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
