rtl/vt_mon_count.sv
rtl/vt_mon_engine.sv
rtl/vt_mon_detect.sv
rtl/vt_mon.sv
dv/unit/vt_mon/tb_vt_mon.sv
