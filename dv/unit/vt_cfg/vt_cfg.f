rtl/vt_cfg_crc.sv
rtl/vt_cfg_scrub.sv
rtl/vt_cfg_ctrl.sv
rtl/vt_cfg.sv
rtl/vt_regs.sv
+incdir+dv/unit/vt_cfg
dv/unit/vt_cfg/tb.sv
dv/unit/vt_cfg/vt_cfg_hdr.c
dv/unit/vt_cfg/vt_cfg_hdr_small.c
