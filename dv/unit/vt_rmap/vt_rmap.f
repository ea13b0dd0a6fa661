+incdir+dv/unit/vt_rmap
dv/unit/vt_rmap/tb_vt_rmap.sv
