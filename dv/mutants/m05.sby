# Mutant m05 against the pipeline controller at the package's tap offsets, run by equiv.sh with
# MUTANT_FILE naming the copy with the row applied and its module renamed. The controller's own
# assertions are left out (SYNTHESIS), because they speak of credits, contexts and the lag count,
# which the miter leaves free. Both prove tasks are unbounded (k-induction at depth 2), the cover
# task reaches an RE that leaves the copies from FIFO slots at different places, and the crowd
# task must fail within 20 cycles.
[tasks]
prove_control prove
prove_records prove
cover
crowd

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30
crowd: mode bmc
crowd: depth 20
crowd: expect fail

[engines]
smtbmc bitwuzla

# A descriptor's beat count divides by 16 in 32-bit arithmetic, which the fine-grained passes
# narrow to a shift before the model is written. The FIFO entries become plain registers, which
# the solver takes much faster than arrays.
[script]
~crowd: read_slang -D SYNTHESIS --top lcw_m05_miter lcw_pkg.sv lcw_ctrl.sv lcw_ctrl_mutant.sv lcw_m05_miter.sv
crowd: read_slang -D SYNTHESIS -D LCW_ADMIT_CROWDED --top lcw_m05_miter lcw_pkg.sv lcw_ctrl.sv lcw_ctrl_mutant.sv lcw_m05_miter.sv
hierarchy -top lcw_m05_miter
proc
opt_clean

# A single task on every helper invariant was stopped unfinished after ten minutes, so they come
# in two layers. prove_control shows the valid line, the pointers, the valid bits and the
# pairing of one watched slot. The watched slot is held for the run but otherwise free, so the
# pairing holds for every slot, and prove_records takes it as given for all of them at once,
# with the pointer ranges, the valid line and the valid bits of the taps, to show the records,
# the taps and the outputs. Neither task takes as given what it or a later task proves. Each
# task drops what it does not need before the netlist is prepared, so the first and the cover
# task also drop the power-up assumption, which only the outputs need.
prove: select -set line lcw_m05_miter/a_same_line lcw_m05_miter/a_grid_known lcw_m05_miter/g_line*.a_line_on_grid
prove: select -set control lcw_m05_miter/g_fifo*.a_pointers lcw_m05_miter/g_fifo*.a_ranges lcw_m05_miter/g_fifo*.a_valid lcw_m05_miter/g_fifo*.a_same_valid lcw_m05_miter/g_fifo*.a_tap_valid lcw_m05_miter/g_fifo*.a_pairing_watched
prove: select -set pairing lcw_m05_miter/g_fifo*.a_pairing
prove: select -set records lcw_m05_miter/g_fifo*.a_record lcw_m05_miter/g_fifo*.a_same_tap lcw_m05_miter/a_same_rest lcw_m05_miter/a_same_outputs
prove: select -assert-count 117 @line
prove: select -assert-count 41 @control
prove: select -assert-count 7 @pairing
prove: select -assert-count 16 @records
prove: select -assert-count 181 lcw_m05_miter/t:$check r:FLAVOR=assert %i
prove_control: chformal -remove @pairing @records
prove_records: chformal -assert2assume lcw_m05_miter/a_same_line lcw_m05_miter/g_fifo*.a_same_valid lcw_m05_miter/g_fifo*.a_ranges @pairing
prove_records: chformal -assert -remove @line @control
cover: chformal -assert -remove
prove_control: chformal -assume -remove lcw_m05_miter/m_same_power_up
cover: chformal -assume -remove lcw_m05_miter/m_same_power_up
opt_clean
prep -top lcw_m05_miter
opt_expr -fine
wreduce
opt_clean
memory_map
opt_clean

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_ctrl.sv
lcw_m05_miter.sv
lcw_ctrl_mutant.sv ${MUTANT_FILE}
