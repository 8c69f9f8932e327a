# Ingest and sample buffer on its tile macros: every beat counted, written and read back once
[tasks]
induction
cover

[options]
induction: mode prove
induction: depth 6
cover: mode cover
cover: depth 12

[engines]
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
induction: read_slang -D BLX_FORMAL_INVARIANTS -D BLX_USE_MACROS blx_pkg.sv blx_ram_1r1w.sv fakeregfile_128x64.sv blx_ingest.sv blx_sample_buf.sv blx_ingest_formal.sv --top blx_ingest_formal
cover: read_slang -D BLX_USE_MACROS blx_pkg.sv blx_ram_1r1w.sv fakeregfile_128x64.sv blx_ingest.sv blx_sample_buf.sv blx_ingest_formal.sv --top blx_ingest_formal
prep -top blx_ingest_formal
async2sync

[files]
../../rtl/blx_pkg.sv
../../rtl/common/blx_ram_1r1w.sv
../../rtl/common/models/fakeregfile_128x64.sv
../../rtl/ingest/blx_ingest.sv
../../rtl/ingest/blx_sample_buf.sv
blx_ingest_formal.sv
