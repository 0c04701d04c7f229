+define+LCW_TWIN
-f dv/top/tb_top.f
dv/top/tb_top_twin.sv
