# Mutant m21 against the LLR unit, run by equiv.sh with MUTANT_FILE naming the copy with the row
# applied and its module renamed. The unit's own assertions are left out (SYNTHESIS). The gated
# register stages need real clock edges, so the tasks run with multiclock on, and the clock gates
# keep their latch model from the RTL. The combining datapath is replaced by free results that
# both copies share (lcw_m21_comb_cut.sv), and cutpoint frees the wide products, which the miter
# ties together whenever the copies' operands agree. The prove task is unbounded (k-induction over
# 4 steps, two clock cycles) and restarts the solver for every check, which lets it substitute the
# registers that the two copies hold equal. The cover task shows the copies' decisions part, and
# the unmasked task must fail within 24 steps.
[tasks]
prove
cover
unmasked

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
unmasked: mode bmc
unmasked: depth 24
unmasked: expect fail
multiclock on

[engines]
prove: smtbmc bitwuzla -- --noincr
~prove: smtbmc --nopresat bitwuzla

[script]
~unmasked: read_verilog -formal -sv lcw_m21_clock.sv
unmasked: read_verilog -formal -sv -D LCW_CLOCK_LOW lcw_m21_clock.sv
~unmasked: read_slang -D SYNTHESIS --top lcw_m21_miter lcw_pkg.sv lcw_clock_gate.sv lcw_m21_comb_cut.sv lcw_llr_scale.sv lcw_llr_search.sv lcw_llr_prior.sv lcw_llr.sv lcw_llr_mutant.sv lcw_m21_miter.sv
unmasked: read_slang -D SYNTHESIS -D LCW_UNMASKED --top lcw_m21_miter lcw_pkg.sv lcw_clock_gate.sv lcw_m21_comb_cut.sv lcw_llr_scale.sv lcw_llr_search.sv lcw_llr_prior.sv lcw_llr.sv lcw_llr_mutant.sv lcw_m21_miter.sv
prep -top lcw_m21_miter
cutpoint t:$mul r:Y_WIDTH>=16 %i

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_clock_gate.sv
../../rtl/lcw_llr_scale.sv
../../rtl/lcw_llr_search.sv
../../rtl/lcw_llr_prior.sv
../../rtl/lcw_llr.sv
lcw_m21_clock.sv
lcw_m21_comb_cut.sv
lcw_m21_miter.sv
lcw_llr_mutant.sv ${MUTANT_FILE}
