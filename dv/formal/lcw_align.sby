# Input aligner framing with jobs of at most four REs in groups of at most two, at two, four or
# eight antennas, at most two jobs held in the package's twelve contexts, a free watched record
# position, and a prior stream that either keeps the framing rules or is free. A model of each
# input's framing follows its runs, tag marks, late starts and silent drops. Descriptors and start
# beats carry only tags 0 to 3 (assumption m_tags_kept), because the models keep the marks of
# those tags alone, so the marks of tags 4 to 255 are not covered. A context retires only once
# every input has passed its job, so the prior queue never fills, and a job leaving the full
# queue, quiet marks and quiet starts are not covered either. The prove and cover tasks are
# bounded at 18 cycles from reset, which reaches the first REs of the first jobs, a two-beat RE,
# an RX_HALF fill (cover steps 10 to 13), the second RE of a prior job with its prior group (step
# 15), a channel run that ends a job (step 6), a silent drop (step 7), a late start (step 9), the
# fill RE and the zero priors of jobs that runs ended (step 10), and the 6 cycles that such a
# job's fill RE or RE 0 may then wait (up to step 17). The checks that a fill, an RE or a group
# belongs to a job its input passed, and the zero groups and priors, are bounded at 16 cycles
# (prove_frame), and the error checks at 15 (prove_errors). PDR did not close within the time of
# a CI run.
[tasks]
prove
prove_frame bmc_more
prove_errors bmc_more
cover

[options]
prove: mode bmc
prove: depth 18
bmc_more: mode bmc
prove_frame: depth 16
prove_errors: depth 15
cover: mode cover
cover: depth 18

# Bitwuzla takes about 10 minutes on prove, 6 on prove_frame and 7 on prove_errors, most of it in
# the last two steps. The check that each step's assumptions can hold (presat) is left out for a
# fifth of the time, as the cover task shows them satisfiable.
[engines]
prove: smtbmc --nopresat bitwuzla
bmc_more: smtbmc --nopresat bitwuzla
cover: smtbmc yices

[script]
read_slang --top lcw_align_formal -G MARK_N=4 lcw_pkg.sv lcw_align_match.sv lcw_align_tags.sv lcw_align_rx.sv lcw_align_ch.sv lcw_align_apr.sv lcw_align.sv lcw_align_formal.sv
prep -top lcw_align_formal

# The framing checks that take longest run as two more tasks at smaller depths, so that each task
# stays within a CI run's time. The tasks together hold every assertion, and the group counts
# stop a task whose names no longer match.
select -set frame lcw_align_formal/a_fill_due lcw_align_formal/a_fill_last lcw_align_formal/a_re_started lcw_align_formal/a_apr_started lcw_align_formal/a_group_started lcw_align_formal/a_ch_start_waits lcw_align_formal/a_group_zero lcw_align_formal/a_apr_replaced
select -set errors lcw_align_formal/g_error_event*
select -assert-count 8 @frame
select -assert-min 14 @errors
prove: chformal -remove @frame @errors
prove_frame: chformal -assert -remove lcw_align_formal/t:$check @frame %d
prove_errors: chformal -assert -remove lcw_align_formal/t:$check @errors %d

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_align_match.sv
../../rtl/lcw_align_tags.sv
../../rtl/lcw_align_rx.sv
../../rtl/lcw_align_ch.sv
../../rtl/lcw_align_apr.sv
../../rtl/lcw_align.sv
lcw_align_formal.sv
