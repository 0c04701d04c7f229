# Input aligner framing with jobs of at most four REs in groups of at most two, at two, four or
# eight antennas, at most two jobs held in the package's twelve contexts, and a free watched record
# position. Both tasks are bounded at 18 cycles from reset, which reaches the first REs of the first
# jobs, a two-beat RE and an RX_HALF fill (cover steps 10 to 13). PDR did not close within the time
# of a CI run.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 18

# Bitwuzla takes about two minutes here, two thirds of the time of ABC's bmc3. Split into three
# tasks it took one minute each, with half as much processor time again, which gains nothing
# while the packer's a_packet_tag task takes two minutes, so the proof stays whole.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lcw_align_formal lcw_pkg.sv lcw_align_match.sv lcw_align_rx.sv lcw_align_ch.sv lcw_align_apr.sv lcw_align.sv lcw_align_formal.sv
prep -top lcw_align_formal

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_align_match.sv
../../rtl/lcw_align_rx.sv
../../rtl/lcw_align_ch.sv
../../rtl/lcw_align_apr.sv
../../rtl/lcw_align.sv
lcw_align_formal.sv
