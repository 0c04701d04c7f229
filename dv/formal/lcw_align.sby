# Input aligner framing with jobs of at most four REs in groups of at most two, at two, four or
# eight antennas, at most two jobs held in the package's twelve contexts, a free watched record
# position, and a prior stream that either keeps the framing rules or is free. Both tasks are
# bounded at 18 cycles from reset, which reaches the first REs of the first jobs, a two-beat RE,
# an RX_HALF fill (cover steps 10 to 13) and the second RE of a prior job with its prior group
# (step 15). PDR did not close within the time of a CI run.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 18

# Bitwuzla takes about six minutes here with the prior stream, most of it in the last two steps.
# Without the prior stream it took about two minutes, two thirds of the time of ABC's bmc3.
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
