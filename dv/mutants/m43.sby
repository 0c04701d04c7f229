# Mutant m43 against the RX receiver, run by equiv.sh with MUTANT_FILE naming the copy with the
# row applied and its module renamed. The units' own assertions are left out (SYNTHESIS), because
# they speak of inputs that the miters leave free. prove_align and prove_rot are unbounded
# (k-induction at depths 2 and 1). The always task compares the vector in every cycle and must
# fail within 8 cycles, and rot_read lets the vectors differ at a valid tap and must fail within 14.
[tasks]
prove_align align exact
prove_rot rot
cover align exact
always align
rot_read rot

[options]
prove_align: mode prove
prove_align: depth 2
prove_rot: mode prove
prove_rot: depth 1
cover: mode cover
cover: depth 12
always: mode bmc
always: depth 8
always: expect fail
rot_read: mode bmc
rot_read: depth 14
rot_read: expect fail

[engines]
smtbmc bitwuzla

# The rotation unit's clock gates become load enables of the registers behind them (declockgate),
# which keeps their behaviour and lets the proof run on one clock. The pass knows the gate only
# as an AND, so the one-bit logical ANDs are mapped first. The rotation unit reads a context by
# the number in a tap and in a record word, and the free inputs can give numbers past the last
# context. Such a read is X, which the proof tool would turn into a free value of its own in each
# unit. The two units share that text and read it with equal operands, so we take X as zero in
# both. The receivers need no such step, because they read no vector past its end.
[script]
exact: read_slang -D SYNTHESIS --top lcw_m43_align_miter lcw_pkg.sv lcw_align_match.sv lcw_align_tags.sv lcw_align_rx.sv lcw_align_rx_mutant.sv lcw_ctrl.sv lcw_m43_align_miter.sv
always: read_slang -D SYNTHESIS -D LCW_READ_ALWAYS --top lcw_m43_align_miter lcw_pkg.sv lcw_align_match.sv lcw_align_tags.sv lcw_align_rx.sv lcw_align_rx_mutant.sv lcw_ctrl.sv lcw_m43_align_miter.sv
align: prep -top lcw_m43_align_miter
prove_rot: read_slang -D SYNTHESIS --top lcw_m43_rot_miter lcw_pkg.sv lcw_clock_gate.sv lcw_rot_buf.sv lcw_rot_apr.sv lcw_rot.sv lcw_m43_rot_miter.sv
rot_read: read_slang -D SYNTHESIS -D LCW_VECTOR_AT_TAP --top lcw_m43_rot_miter lcw_pkg.sv lcw_clock_gate.sv lcw_rot_buf.sv lcw_rot_apr.sv lcw_rot.sv lcw_m43_rot_miter.sv
rot: prep -top lcw_m43_rot_miter
rot: simplemap t:$logic_and
rot: formalff -declockgate
rot: setundef -zero

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_align_match.sv
../../rtl/lcw_align_tags.sv
../../rtl/lcw_align_rx.sv
../../rtl/lcw_ctrl.sv
../../rtl/lcw_clock_gate.sv
../../rtl/lcw_rot_buf.sv
../../rtl/lcw_rot_apr.sv
../../rtl/lcw_rot.sv
lcw_m43_align_miter.sv
lcw_m43_rot_miter.sv
lcw_align_rx_mutant.sv ${MUTANT_FILE}
