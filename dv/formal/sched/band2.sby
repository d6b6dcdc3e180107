[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL emb_pkg.sv emb_rb_slice.sv emb_formal_band2.sv --top emb_formal_band2 -G NUM_PORTS=4
prep -top emb_formal_band2

[files]
emb_assert.svh rtl/lib/emb_assert.svh
emb_pkg.sv rtl/emb_pkg.sv
emb_rb_slice.sv rtl/emb_rb_slice.sv
dv/formal/sched/emb_formal_commit_timing.svh
dv/formal/sched/emb_formal_band2.sv
