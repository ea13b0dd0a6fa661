[tasks]
time
cover

[options]
time: mode prove
time: depth 2
cover: mode cover
cover: depth 8

[engines]
time: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
time: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_sync.sv rtl/vt_time.sv vt_time_check.sv vt_time_formal.sv --top vt_time_formal
cover: read_slang -G NearCarry=1 -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_sync.sv rtl/vt_time.sv vt_time_check.sv vt_time_formal.sv --top vt_time_formal
prep -top vt_time_formal

[files]
rtl/vt_assert.svh rtl/vt_assert.svh
rtl/vt_pkg.sv rtl/vt_pkg.sv
rtl/vt_sync.sv rtl/vt_sync.sv
rtl/vt_time.sv rtl/vt_time.sv
vt_time_check.sv formal/vt_time_check.sv
vt_time_formal.sv formal/vt_time_formal.sv
