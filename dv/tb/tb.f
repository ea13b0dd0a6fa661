+incdir+dv/tb
dv/model/vt_model.c
dv/tb/vt_tb_regs.c
dv/tb/vt_tb_if.sv
dv/tb/vt_tb_spw_node.sv
dv/tb/vt_tb_pkg.sv
dv/tb/tb_top.sv
-f formal/sva.f
