[tasks]
prove: whole small smt
cover: whole small smt
large: whole smt
queue: unit smt
queue_cover: unit smt
same: smt

[options]
prove: mode prove
prove: depth 3
large: mode prove
large: depth 3
cover: mode cover
cover: depth 16
queue: mode prove
queue: depth 2
queue_cover: mode cover
queue_cover: depth 24
same: mode prove
same: depth 2

[engines]
smt: smtbmc bitwuzla

[script]
small: read_slang -DVT_BUILD_SMALL -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_fifo.sv rtl/vt_evt_out.sv rtl/vt_evt_stream.sv rtl/vt_evt_msg.sv rtl/vt_evt.sv vt_evt_check.sv vt_evt_formal.sv --top vt_evt_formal
large: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_fifo.sv rtl/vt_evt_out.sv rtl/vt_evt_stream.sv rtl/vt_evt_msg.sv rtl/vt_evt.sv vt_evt_check.sv vt_evt_formal.sv --top vt_evt_formal
whole: prep -top vt_evt_formal
unit: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_evt_out.sv rtl/vt_evt_msg.sv vt_evt_queue_formal.sv --top vt_evt_queue_formal
unit: prep -top vt_evt_queue_formal
same: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_fifo.sv rtl/vt_evt_out.sv rtl/vt_evt_stream.sv rtl/vt_evt_msg.sv vt_evt_same_formal.sv --top vt_evt_same_formal
same: prep -top vt_evt_same_formal

[files]
rtl/vt_assert.svh rtl/vt_assert.svh
rtl/vt_pkg.sv rtl/vt_pkg.sv
rtl/vt_fifo.sv rtl/vt_fifo.sv
rtl/vt_evt_out.sv rtl/vt_evt_out.sv
rtl/vt_evt_stream.sv rtl/vt_evt_stream.sv
rtl/vt_evt_msg.sv rtl/vt_evt_msg.sv
rtl/vt_evt.sv rtl/vt_evt.sv
vt_evt_check.sv formal/vt_evt_check.sv
vt_evt_formal.sv formal/vt_evt_formal.sv
vt_evt_queue_formal.sv formal/vt_evt_queue_formal.sv
vt_evt_same_formal.sv formal/vt_evt_same_formal.sv
