dv/unit/vt_in/tb_vt_in.sv
