[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL emb_pkg.sv emb_rr_arbiter.sv emb_rb_credit.sv emb_formal_credit_turn.sv --top emb_formal_credit_turn -G NUM_PORTS=4
prep -top emb_formal_credit_turn

[files]
emb_assert.svh rtl/lib/emb_assert.svh
emb_pkg.sv rtl/emb_pkg.sv
emb_rr_arbiter.sv rtl/lib/emb_rr_arbiter.sv
emb_rb_credit.sv rtl/emb_rb_credit.sv
dv/formal/sched/emb_formal_credit_turn.sv
