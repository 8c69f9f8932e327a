# blx_sync_fifo: every word leaves once and in order, occupancy and flow control
[tasks]
depth4_induction
depth3_induction
depth4_pdr
depth4_cover

[options]
depth4_induction: mode prove
depth4_induction: depth 8
depth3_induction: mode prove
depth3_induction: depth 8
depth4_pdr: mode prove
depth4_cover: mode cover
depth4_cover: depth 16

[engines]
depth4_induction: smtbmc yices
depth3_induction: smtbmc yices
depth4_pdr: abc pdr
depth4_cover: smtbmc yices

[script]
depth4_induction: read_slang -D BLX_FORMAL_INVARIANTS -G DEPTH=4 blx_sync_fifo.sv blx_sync_fifo_formal.sv --top blx_sync_fifo_formal
depth3_induction: read_slang -D BLX_FORMAL_INVARIANTS -G DEPTH=3 blx_sync_fifo.sv blx_sync_fifo_formal.sv --top blx_sync_fifo_formal
depth4_pdr: read_slang -G DEPTH=4 blx_sync_fifo.sv blx_sync_fifo_formal.sv --top blx_sync_fifo_formal
depth4_cover: read_slang -G DEPTH=4 blx_sync_fifo.sv blx_sync_fifo_formal.sv --top blx_sync_fifo_formal
prep -top blx_sync_fifo_formal
async2sync

[files]
../../rtl/common/blx_sync_fifo.sv
blx_sync_fifo_formal.sv
