dv/unit/vt_mon/tb_vt_mon.sv
