# Mutant m50 against the top search stage, run by equiv.sh with MUTANT_FILE naming the ranking with
# the row applied and SCOPE_FILE the stage that instantiates it, both renamed _mutant. The stage's
# own assertions are left out (SYNTHESIS). formalff turns the clock gates into clock enables.
#
# The five prove tasks are one k-induction at depth 2, split by helper group (see the miter), under
# two assumptions that other tasks prove: ranks shows on the unchanged stage that a searching RE's
# ranks are distinct (k-induction at depth 6), choices that a lane then chooses one value at most,
# and square_equal and square_saturated the square lemma from any state, one case of related()
# each. The prove tasks cut the squarers, which the lemma stands in for. withdraw drops the
# non-negative R diagonal and must find a difference within 18 cycles.
[tasks]
prove_ranking prove
prove_stores prove
prove_control prove
prove_choose prove
prove_square prove
ranks
choices
square_equal square
square_saturated square
withdraw

[options]
prove: mode prove
prove: depth 2
ranks: mode prove
ranks: depth 6
choices: mode bmc
choices: depth 3
square: mode bmc
square: depth 3
withdraw: mode bmc
withdraw: depth 18
withdraw: expect fail

[engines]
smtbmc bitwuzla

[script]
prove_ranking: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_RANKING --top lcw_m50_miter -f m50.f
prove_stores: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_STORES --top lcw_m50_miter -f m50.f
prove_control: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_CONTROL --top lcw_m50_miter -f m50.f
prove_choose: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_CHOOSE --top lcw_m50_miter -f m50.f
prove_square: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_SQUARE --top lcw_m50_miter -f m50.f
ranks: read_slang -D SYNTHESIS -D LCW_M50_RANKS --top lcw_m50_miter -f m50.f
choices: read_slang -D SYNTHESIS -D LCW_M50_CHOICES --top lcw_m50_miter -f m50.f
square_equal: read_slang -D SYNTHESIS -D LCW_M50_SQUARE --top lcw_m50_miter -f m50.f
square_saturated: read_slang -D SYNTHESIS -D LCW_M50_SQUARE -D LCW_M50_SATURATED --top lcw_m50_miter -f m50.f
withdraw: read_slang -D SYNTHESIS -D LCW_M50_ANY_DIAGONAL --top lcw_m50_miter -f m50.f
prep -top lcw_m50_miter
simplemap w:*enable_latch %co1 t:$logic_and %i
opt_expr -mux_undef
formalff -declockgate
opt_clean
select -assert-none t:$dlatch
memory_map
opt_clean
prove: cutpoint t:$mul

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_gate_pkg.sv
../../rtl/lcw_clock_gate.sv
../../rtl/lcw_ram_1r1w.sv
../../rtl/lcw_sb_fifo.sv
../../rtl/lcw_top_rank.sv
../../rtl/lcw_top_slot_map.sv
../../rtl/lcw_top.sv
lcw_m50_miter.sv
lcw_top_rank_mutant.sv ${MUTANT_FILE}
lcw_top_mutant.sv ${SCOPE_FILE}

[file m50.f]
lcw_pkg.sv
lcw_gate_pkg.sv
lcw_clock_gate.sv
lcw_ram_1r1w.sv
lcw_sb_fifo.sv
lcw_top_rank.sv
lcw_top_slot_map.sv
lcw_top.sv
lcw_top_rank_mutant.sv
lcw_top_mutant.sv
lcw_m50_miter.sv
