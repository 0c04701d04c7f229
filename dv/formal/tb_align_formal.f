rtl/lcw_pkg.sv
rtl/lcw_align_match.sv
rtl/lcw_align_tags.sv
rtl/lcw_align_rx.sv
rtl/lcw_align_ch.sv
rtl/lcw_align_apr.sv
rtl/lcw_align.sv
dv/formal/lcw_align_formal.sv
dv/formal/tb_align_formal.sv
