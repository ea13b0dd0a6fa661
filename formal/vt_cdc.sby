# Both clocks are free inputs of the harness under multiclock, so a formal step may raise
# either clock, both or neither. The legal task assumes three read edges between write edges.
[tasks]
legal
free
cover
legal_cover

[options]
legal: mode prove
free: mode prove
cover: mode cover
cover: depth 30
legal_cover: mode cover
legal_cover: depth 30
multiclock on

[engines]
legal: abc pdr
free: abc pdr
cover: smtbmc bitwuzla
legal_cover: smtbmc bitwuzla

[script]
legal: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_sync.sv rtl/vt_rst_sync.sv rtl/vt_cdc_fifo.sv vt_cdc_check.sv vt_cdc_formal.sv --top vt_cdc_formal
free: read_slang -G LegalClocks=0 -DSYNTHESIS -DFORMAL -I rtl rtl/vt_sync.sv rtl/vt_rst_sync.sv rtl/vt_cdc_fifo.sv vt_cdc_check.sv vt_cdc_formal.sv --top vt_cdc_formal
cover: read_slang -G LegalClocks=0 -DSYNTHESIS -DFORMAL -I rtl rtl/vt_sync.sv rtl/vt_rst_sync.sv rtl/vt_cdc_fifo.sv vt_cdc_check.sv vt_cdc_formal.sv --top vt_cdc_formal
legal_cover: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_sync.sv rtl/vt_rst_sync.sv rtl/vt_cdc_fifo.sv vt_cdc_check.sv vt_cdc_formal.sv --top vt_cdc_formal
prep -top vt_cdc_formal
legal_cover: chformal -cover -remove */a:src=vt_cdc_check.sv*

[files]
rtl/vt_assert.svh rtl/vt_assert.svh
rtl/vt_sync.sv rtl/vt_sync.sv
rtl/vt_rst_sync.sv rtl/vt_rst_sync.sv
rtl/vt_cdc_fifo.sv rtl/vt_cdc_fifo.sv
vt_cdc_check.sv formal/vt_cdc_check.sv
vt_cdc_formal.sv formal/vt_cdc_formal.sv
