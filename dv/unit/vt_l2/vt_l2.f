dv/unit/vt_l2/tb_vt_l2.sv
