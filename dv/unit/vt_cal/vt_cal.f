dv/unit/vt_cal/tb_vt_cal.sv
