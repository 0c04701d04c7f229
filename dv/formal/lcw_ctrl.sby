# Pipeline controller at reduced size: taps at 3, 5, 10, 12, 14, 21 and 23 cycles (two tap FIFOs
# of two entries), a four-cycle flush, three credits, the package's eight contexts and the full
# lag count, with jobs of one, two and three beats. The prove task is unbounded. k-induction does
# not close here, because states that no run reaches (tap FIFO pointers out of step with the
# valid line) stay consistent for any number of idle cycles. PDR finds the strengthening
# invariants itself and proves every assertion, the controller's own included, at any depth.
[tasks]
prove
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

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_ctrl.sv
lcw_ctrl_formal.sv
