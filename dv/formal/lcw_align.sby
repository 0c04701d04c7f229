# Input aligner framing with jobs of at most four REs in groups of at most two, and a free watched
# record position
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

[script]
read_slang --top lcw_align_formal lcw_pkg.sv lcw_align_match.sv lcw_align_rx.sv lcw_align_ch.sv lcw_align.sv lcw_align_formal.sv
prep -top lcw_align_formal

[files]
../../rtl/lcw_pkg.sv
../../rtl/lcw_align_match.sv
../../rtl/lcw_align_rx.sv
../../rtl/lcw_align_ch.sv
../../rtl/lcw_align.sv
lcw_align_formal.sv
