[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 14
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -I . emb_pkg.sv emb_voq_flush.sv flush_hold_harness.sv --top emb_flush_hold_formal
prep -top emb_flush_hold_formal

[files]
../../../rtl/lib/emb_assert.svh
../../../rtl/emb_pkg.sv
../../../rtl/emb_voq_flush.sv
flush_hold_harness.sv
