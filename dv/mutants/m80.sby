# Mutant m80 against the channel receiver, run by equiv.sh with MUTANT_FILE naming the copy with
# the row applied and its module renamed. The receiver's own assertions are left out (SYNTHESIS),
# because they speak of the aligner's job queue, which the miter leaves free. The prove task is
# unbounded (k-induction at depth 2).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top lcw_m80_miter lcw_pkg.sv lcw_align_match.sv lcw_align_tags.sv lcw_align_ch.sv lcw_align_ch_mutant.sv lcw_m80_miter.sv
prep -top lcw_m80_miter

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_align_match.sv
../../rtl/lcw_align_tags.sv
../../rtl/lcw_align_ch.sv
lcw_m80_miter.sv
lcw_align_ch_mutant.sv ${MUTANT_FILE}
