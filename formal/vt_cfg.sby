[tasks]
quiet
bound
tight

[options]
mode prove
bound: depth 3
tight: expect fail

[engines]
quiet: abc pdr
tight: abc pdr
bound: smtbmc bitwuzla

[script]
quiet: read_slang -G CheckBound=0 --blackboxed-module vt_secded_dec -DVT_BUILD_SMALL -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_secded_enc.sv rtl/vt_secded_dec.sv rtl/vt_cfg_crc.sv rtl/vt_cfg_scrub.sv rtl/vt_tmr_copy.sv rtl/vt_tmr_cell.sv rtl/vt_cfg_ctrl.sv rtl/vt_cfg.sv vt_cfg_check.sv vt_cfg_formal.sv --top vt_cfg_formal
bound: read_slang --blackboxed-module vt_secded_dec -DVT_BUILD_SMALL -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_secded_enc.sv rtl/vt_secded_dec.sv rtl/vt_cfg_crc.sv rtl/vt_cfg_scrub.sv rtl/vt_tmr_copy.sv rtl/vt_tmr_cell.sv rtl/vt_cfg_ctrl.sv rtl/vt_cfg.sv vt_cfg_check.sv vt_cfg_formal.sv --top vt_cfg_formal
tight: read_slang -G SwitchSlack=28 --blackboxed-module vt_secded_dec -DVT_BUILD_SMALL -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_secded_enc.sv rtl/vt_secded_dec.sv rtl/vt_cfg_crc.sv rtl/vt_cfg_scrub.sv rtl/vt_tmr_copy.sv rtl/vt_tmr_cell.sv rtl/vt_cfg_ctrl.sv rtl/vt_cfg.sv vt_cfg_check.sv vt_cfg_formal.sv --top vt_cfg_formal
hierarchy -top vt_cfg_formal
cutpoint -blackbox
prep -top vt_cfg_formal

[files]
rtl/vt_assert.svh rtl/vt_assert.svh
rtl/vt_pkg.sv rtl/vt_pkg.sv
rtl/vt_secded_enc.sv rtl/vt_secded_enc.sv
rtl/vt_secded_dec.sv rtl/vt_secded_dec.sv
rtl/vt_cfg_crc.sv rtl/vt_cfg_crc.sv
rtl/vt_cfg_scrub.sv rtl/vt_cfg_scrub.sv
rtl/vt_tmr_copy.sv rtl/vt_tmr_copy.sv
rtl/vt_tmr_cell.sv rtl/vt_tmr_cell.sv
rtl/vt_cfg_ctrl.sv rtl/vt_cfg_ctrl.sv
rtl/vt_cfg.sv rtl/vt_cfg.sv
vt_cfg_check.sv formal/vt_cfg_check.sv
vt_cfg_formal.sv formal/vt_cfg_formal.sv
