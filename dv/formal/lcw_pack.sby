# Output packer with the twelve contexts of the package, at most four groups held and a free watched
# group position.
# The prove tasks are bounded at 24 cycles from reset, with TDATA left out so that the output
# buffer's data words drop from the model; the data task adds the TDATA checks, bounded at
# 18 cycles. PDR did not close either within the time of a CI run.
[tasks]
prove_packet prove
prove_watch prove
prove_rest prove
data
cover

[options]
prove: mode bmc
prove: depth 24
data: mode bmc
data: depth 18
cover: mode cover
cover: depth 24

# Bitwuzla on the word-level model, with the buffer RAMs kept as arrays, takes less than half the
# time of ABC's bmc3 on the prove assertions and a third of it on the data task.
[engines]
prove: smtbmc bitwuzla
data: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --top lcw_pack_formal -G CHECK_DATA=0 lcw_pkg.sv lcw_ram_1r1w.sv fakeregfile_64x64.sv fakeram7_64x256.sv lcw_pack.sv lcw_pack_formal.sv
data: read_slang --top lcw_pack_formal lcw_pkg.sv lcw_ram_1r1w.sv fakeregfile_64x64.sv fakeram7_64x256.sv lcw_pack.sv lcw_pack_formal.sv
cover: read_slang --top lcw_pack_formal lcw_pkg.sv lcw_ram_1r1w.sv fakeregfile_64x64.sv fakeram7_64x256.sv lcw_pack.sv lcw_pack_formal.sv
prep -top lcw_pack_formal

# The prove assertions run as three tasks in parallel, because a_packet_tag alone takes about half
# the time of all of them together. The three tasks together hold every assertion, and the group
# counts stop a task whose names no longer match.
prove: select -set packet lcw_pack_formal/a_packet_tag
prove: select -set watch lcw_pack_formal/a_group_tag lcw_pack_formal/a_group_keep lcw_pack_formal/a_group_beats lcw_pack_formal/a_group_flags
prove: select -assert-count 1 @packet
prove: select -assert-count 4 @watch
prove_packet: chformal -assert -remove lcw_pack_formal/t:$check @packet %d
prove_watch: chformal -assert -remove lcw_pack_formal/t:$check @watch %d
prove_rest: chformal -assert -remove @packet @watch

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_ram_1r1w.sv
../../rtl/asap7/fakeregfile_64x64.sv
../../rtl/asap7/fakeram7_64x256.sv
../../rtl/lcw_pack.sv
lcw_pack_formal.sv
