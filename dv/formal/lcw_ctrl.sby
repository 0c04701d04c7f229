# Pipeline controller at reduced size: taps at 3, 5, 10, 12, 14, 21 and 23 cycles (two tap FIFOs
# of two entries), a four-cycle flush, three credits, three contexts and the full lag count, with
# jobs of one, two and three beats. The tags keep the package's four bits, so tags 3 to 15 name
# no context. Three contexts are the fewest that reach a free context below a held one and above
# another, and the cover task also reaches all of them held with a descriptor waiting, and a
# retirement and a copy in one cycle. The prove tasks are unbounded. k-induction does not close
# here, because states that no run reaches (tap FIFO pointers out of step with the valid line)
# stay consistent for any number of idle cycles. PDR finds the strengthening invariants itself
# and proves every assertion, the controller's own included, at any depth.
[tasks]
prove_taps prove
prove_order prove
prove_state prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

# The reader defines SYNTHESIS, which would hide the controller's own assertions. A descriptor's
# beat count is 32-bit arithmetic with a divide by 16, which prep leaves as a 32-bit divider, so
# the fine-grained passes narrow it to a shift before the model is written.
[script]
read_slang -U SYNTHESIS --top lcw_ctrl_formal lcw_pkg.sv lcw_ctrl.sv lcw_ctrl_formal.sv
prep -top lcw_ctrl_formal
opt_expr -fine
wreduce
opt_clean
opt_expr -fine
opt_clean

# PDR closes the tap records, the admission order and the rest each in under a minute when it
# proves them apart, and took about eight minutes on all of them at once. The three tasks
# together hold every assertion, and the group counts stop a task whose names no longer match.
prove: select -set taps lcw_ctrl_formal/g_tap_check*.a_tap_record
prove: select -set order lcw_ctrl_formal/u_ctrl.a_taps_follow_admission
prove: select -assert-count 7 @taps
prove: select -assert-count 1 @order
prove_taps: chformal -assert -remove lcw_ctrl_formal/t:$check @taps %d
prove_order: chformal -assert -remove lcw_ctrl_formal/t:$check @order %d
prove_state: chformal -assert -remove @taps @order

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_ctrl.sv
lcw_ctrl_formal.sv
