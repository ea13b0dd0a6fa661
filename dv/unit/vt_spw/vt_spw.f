+incdir+dv/unit/vt_spw
dv/tb/vt_tb_spw_node.sv
dv/unit/vt_spw/tb_vt_spw.sv
