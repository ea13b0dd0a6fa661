dv/unit/wrappers/tb_verdict.sv
dv/unit/wrappers/tb_vt_fifo_bench.sv
dv/unit/wrappers/tb_vt_fifo.sv
dv/unit/wrappers/tb_vt_secded.sv
dv/unit/wrappers/tb_vt_ram_1r1w_bench.sv
dv/unit/wrappers/tb_vt_ram_1rw_bench.sv
dv/unit/wrappers/tb_vt_ram.sv
dv/unit/wrappers/tb_vt_sync.sv
dv/unit/wrappers/tb_vt_img_bank_bench.sv
dv/unit/wrappers/tb_vt_img_bank.sv
dv/unit/wrappers/tb_vt_tmr_cell.sv
formal/vt_cdc_check.sv
formal/vt_cdc_bind.sv
dv/unit/wrappers/tb_vt_cdc_fifo.sv
dv/unit/wrappers/tb_vt_cdc_fifo_reset.sv
