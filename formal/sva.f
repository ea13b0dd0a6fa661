formal/vt_cfg_check.sv
formal/vt_evt_check.sv
formal/vt_time_check.sv
formal/vt_tmr_check.sv
formal/vt_cdc_check.sv
formal/vt_bind.sv
formal/vt_cdc_bind.sv
