rtl/lcw_pkg.sv
rtl/lcw_regs_queue.sv
rtl/lcw_regs.sv
rtl/lcw_ctrl.sv
dv/common/lcw_axil_host.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_header.c
