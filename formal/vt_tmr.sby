[tasks]
cell
word
cell_cover
word_cover

[options]
cell: mode prove
word: mode prove
cell_cover: mode cover
word_cover: mode cover
cell_cover: depth 5
word_cover: depth 6

[engines]
cell: abc pdr
word: abc pdr
cell_cover: smtbmc bitwuzla
word_cover: smtbmc bitwuzla

[script]
cell: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_tmr_copy.sv rtl/vt_tmr_cell.sv vt_tmr_check.sv vt_tmr_formal.sv --top vt_tmr_cell_formal
cell_cover: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_tmr_copy.sv rtl/vt_tmr_cell.sv vt_tmr_check.sv vt_tmr_formal.sv --top vt_tmr_cell_formal
cell: prep -top vt_tmr_cell_formal
cell_cover: prep -top vt_tmr_cell_formal
word: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_tmr_copy.sv rtl/vt_tmr_cell.sv rtl/vt_img_word.sv vt_tmr_check.sv vt_tmr_formal.sv --top vt_img_word_formal
word_cover: read_slang -DSYNTHESIS -DFORMAL -I rtl rtl/vt_pkg.sv rtl/vt_tmr_copy.sv rtl/vt_tmr_cell.sv rtl/vt_img_word.sv vt_tmr_check.sv vt_tmr_formal.sv --top vt_img_word_formal
word: prep -top vt_img_word_formal
word_cover: prep -top vt_img_word_formal

[files]
rtl/vt_assert.svh rtl/vt_assert.svh
rtl/vt_pkg.sv rtl/vt_pkg.sv
rtl/vt_tmr_copy.sv rtl/vt_tmr_copy.sv
rtl/vt_tmr_cell.sv rtl/vt_tmr_cell.sv
rtl/vt_img_word.sv rtl/vt_img_word.sv
vt_tmr_check.sv formal/vt_tmr_check.sv
vt_tmr_formal.sv formal/vt_tmr_formal.sv
