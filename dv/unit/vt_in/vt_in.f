rtl/vt_in_cfg.sv
rtl/vt_in_chan.sv
rtl/vt_in.sv
dv/unit/vt_in/tb_vt_in.sv
