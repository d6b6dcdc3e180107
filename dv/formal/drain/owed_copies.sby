[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL emb_pkg.sv emb_input_drain.sv emb_owed_copies_formal.sv --top emb_owed_copies_formal
prep -top emb_owed_copies_formal

[files]
emb_assert.svh rtl/lib/emb_assert.svh
emb_pkg.sv rtl/emb_pkg.sv
emb_input_drain.sv rtl/emb_input_drain.sv
dv/formal/drain/emb_owed_copies_formal.sv
