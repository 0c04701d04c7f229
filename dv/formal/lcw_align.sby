# Input aligner framing with jobs of at most four REs in groups of at most two, at two, four or
# eight antennas, at most two jobs held, and a free watched record position. Both tasks are
# bounded at 18 cycles from reset, which reaches the first REs of the first jobs, a two-beat RE
# and an RX_HALF fill (cover steps 10 to 13). The proof takes about 7 minutes. PDR did not close
# within the time of a CI run.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 18

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top lcw_align_formal lcw_pkg.sv lcw_align_match.sv lcw_align_rx.sv lcw_align_ch.sv lcw_align.sv lcw_align_formal.sv
prep -top lcw_align_formal

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_align_match.sv
../../rtl/lcw_align_rx.sv
../../rtl/lcw_align_ch.sv
../../rtl/lcw_align.sv
lcw_align_formal.sv
