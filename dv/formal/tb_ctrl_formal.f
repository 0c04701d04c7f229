rtl/lcw_pkg.sv
rtl/lcw_ctrl.sv
dv/formal/lcw_ctrl_formal.sv
dv/formal/tb_ctrl_formal.sv
