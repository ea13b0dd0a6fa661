+incdir+dv/unit/vt_cfg
dv/unit/vt_cfg/tb.sv
dv/unit/vt_cfg/vt_cfg_hdr.c
dv/unit/vt_cfg/vt_cfg_hdr_small.c
