[tasks]
prove
cover
large

[options]
prove: mode prove
prove: depth 3
large: mode prove
large: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
~large: read_slang -DVT_BUILD_SMALL -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_fifo.sv rtl/vt_evt_stream.sv rtl/vt_evt.sv vt_evt_check.sv vt_evt_formal.sv --top vt_evt_formal
large: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_fifo.sv rtl/vt_evt_stream.sv rtl/vt_evt.sv vt_evt_check.sv vt_evt_formal.sv --top vt_evt_formal
prep -top vt_evt_formal

[files]
rtl/vt_assert.svh rtl/vt_assert.svh
rtl/vt_pkg.sv rtl/vt_pkg.sv
rtl/vt_fifo.sv rtl/vt_fifo.sv
rtl/vt_evt_stream.sv rtl/vt_evt_stream.sv
rtl/vt_evt.sv rtl/vt_evt.sv
vt_evt_check.sv formal/vt_evt_check.sv
vt_evt_formal.sv formal/vt_evt_formal.sv
