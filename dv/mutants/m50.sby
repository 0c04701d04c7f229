# Mutant m50 against the top search stage, run by equiv.sh with MUTANT_FILE naming the ranking with
# the row applied and SCOPE_FILE the stage that instantiates it, both renamed _mutant. The stage's
# own assertions are left out (SYNTHESIS). formalff turns the clock gates into clock enables.
#
# The six prove tasks are one k-induction at depth 2, split by helper group (see the miter), under
# two lemmas that other tasks prove. ranks shows on the unchanged stage that a searching RE's ranks
# are distinct (k-induction at depth 6), and choices that in any state with distinct ranks a lane
# chooses one value at most. square_lemma shows for every lane and dimension, with all the others
# free, that equal distances and the saturated pair load equal squares. It cuts every register of
# the copies but the squares, so each of its cycles starts from any state. The prove tasks cut the
# squarers, which the square lemma stands in for.
#
# Two tasks must fail, and show that the harness fails on a real difference. square_differ is
# square_lemma with the mutant's value one below HIGH, whose square differs from that of LOW, so
# the lemma fails on the real squarers. parted runs from reset under the prove tasks' own
# environment, lemmas and cut squarers, and asserts that the two rankings give equal distances.
# It fails once a tap saturates a distance, which shows that those assumptions leave the mutated
# line reachable, so the prove tasks do not pass for want of a case.
#
# Tasks are listed longest first, because equiv.sh starts them in this order.
[tasks]
prove_distances prove cut
parted cut
choices
prove_stores prove cut
prove_choose prove cut
prove_control prove cut
prove_square prove cut
prove_ranking prove cut
ranks
square_lemma square
square_differ square

[options]
prove: mode prove
prove: depth 2
ranks: mode prove
ranks: depth 6
choices: mode bmc
choices: depth 1
square: mode bmc
square: depth 35
square_differ: expect fail
square_differ: vcd off
parted: mode bmc
parted: depth 16
parted: expect fail
parted: vcd off

[engines]
smtbmc bitwuzla

[script]
prove_ranking: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_RANKING --top lcw_m50_miter -f m50.f
prove_distances: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_DISTANCES --top lcw_m50_miter -f m50.f
prove_stores: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_STORES --top lcw_m50_miter -f m50.f
prove_control: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_CONTROL --top lcw_m50_miter -f m50.f
prove_choose: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_CHOOSE --top lcw_m50_miter -f m50.f
prove_square: read_slang -D SYNTHESIS -D LCW_M50_PROVE -D LCW_M50_GROUP=GROUP_SQUARE --top lcw_m50_miter -f m50.f
ranks: read_slang -D SYNTHESIS -D LCW_M50_RANKS --top lcw_m50_miter -f m50.f
choices: read_slang -D SYNTHESIS -D LCW_M50_CHOICES --top lcw_m50_miter -f m50.f
square_lemma: read_slang -D SYNTHESIS -D LCW_M50_SQUARE --top lcw_m50_miter -f m50.f
square_differ: read_slang -D SYNTHESIS -D LCW_M50_SQUARE -D LCW_M50_DIFFER --top lcw_m50_miter -f m50.f
parted: read_slang -D SYNTHESIS -D LCW_M50_PROVE --top lcw_m50_miter -f m50.f
prep -top lcw_m50_miter
simplemap w:*enable_latch %co1 t:$logic_and %i
opt_expr -mux_undef
formalff -declockgate
opt_clean
select -assert-none t:$dlatch
memory_map
opt_clean
cut: cutpoint t:$mul
square: cutpoint t:$*dff* w:*.square_r w:started_r w:step_r w:step_d w:square_loads_related_r %u %u %u %u %ci1 %d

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
