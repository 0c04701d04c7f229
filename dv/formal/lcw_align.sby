# Input aligner framing with jobs of at most four REs in groups of at most two, at two, four or
# eight antennas, at most two jobs held in the package's twelve contexts, a free watched record
# position, and a prior stream that either keeps the framing rules or is free. A model of each
# input's framing follows its runs, late starts and silent drops. Both tasks are bounded at 18
# cycles from reset, which reaches the first REs of the first jobs, a two-beat RE, an RX_HALF fill
# (cover steps 10 to 13), the second RE of a prior job with its prior group (step 15), a channel
# run that ends a job (step 6), a late start and a silent drop (step 7), the fill RE and the zero
# priors of jobs that runs ended (step 10), and the 6 cycles that such a job's fill RE or RE 0 may
# then wait (up to step 17). PDR did not close within the time of a CI run.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 18

# Bitwuzla takes about 13 minutes here with the framing models, most of it in the last two steps,
# and half the time of ABC's bmc3 to depth 14. The check that each step's assumptions can hold
# (presat) is left out for a fifth of the time, as the cover task shows them satisfiable.
[engines]
prove: smtbmc --nopresat bitwuzla
cover: smtbmc yices

# Six passed tags per input are as many as the rules' twelve here, because no more jobs pass an
# input within the depth, which a_passed_room checks.
[script]
read_slang --top lcw_align_formal -G LATE_N=6 lcw_pkg.sv lcw_align_match.sv lcw_align_rx.sv lcw_align_ch.sv lcw_align_apr.sv lcw_align.sv lcw_align_formal.sv
prep -top lcw_align_formal

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_align_match.sv
../../rtl/lcw_align_rx.sv
../../rtl/lcw_align_ch.sv
../../rtl/lcw_align_apr.sv
../../rtl/lcw_align.sv
lcw_align_formal.sv
