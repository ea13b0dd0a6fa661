# Every input of the port is free after the first tick, the receive pins, the time-code inputs,
# the queue's pop, the reply and the reset included.
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_sync.sv rtl/vt_fifo.sv rtl/vt_spw_tx.sv rtl/vt_spw_rx.sv rtl/vt_spw_link.sv rtl/vt_spw_pkt.sv rtl/vt_spw_time.sv rtl/vt_spw.sv vt_spw_credit_check.sv vt_spw_credit_formal.sv --top vt_spw_credit_formal
prep -top vt_spw_credit_formal

[files]
rtl/vt_assert.svh rtl/vt_assert.svh
rtl/vt_pkg.sv rtl/vt_pkg.sv
rtl/vt_sync.sv rtl/vt_sync.sv
rtl/vt_fifo.sv rtl/vt_fifo.sv
rtl/vt_spw_tx.sv rtl/vt_spw_tx.sv
rtl/vt_spw_rx.sv rtl/vt_spw_rx.sv
rtl/vt_spw_link.sv rtl/vt_spw_link.sv
rtl/vt_spw_pkt.sv rtl/vt_spw_pkt.sv
rtl/vt_spw_time.sv rtl/vt_spw_time.sv
rtl/vt_spw.sv rtl/vt_spw.sv
vt_spw_credit_check.sv formal/vt_spw_credit_check.sv
vt_spw_credit_formal.sv formal/vt_spw_credit_formal.sv
