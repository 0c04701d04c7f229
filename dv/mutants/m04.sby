# Mutant m04 against the channel receiver, both fed by one rule-keeping AXI4-Stream source.
# Unbounded proof (PDR), stopped after 30 minutes. The mutant's copy is written by
# dv/mutants/equiv.sh.
[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang --top lcw_align_ch_miter lcw_pkg.sv lcw_align_match.sv lcw_align_ch.sv lcw_align_ch_mutant.sv lcw_align_ch_miter.sv
prep -top lcw_align_ch_miter

