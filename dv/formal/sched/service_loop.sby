[options]
timeout 900
mode bmc
depth 100

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D AGE_LOOP emb_pkg.sv emb_rr_arbiter.sv emb_match_engine.sv emb_formal_engine_pair.sv emb_formal_age.sv --top emb_formal_age -G NUM_PORTS=4
prep -top emb_formal_age

[files]
emb_assert.svh rtl/lib/emb_assert.svh
emb_pkg.sv rtl/emb_pkg.sv
emb_rr_arbiter.sv rtl/lib/emb_rr_arbiter.sv
emb_match_engine.sv rtl/emb_match_engine.sv
dv/formal/sched/emb_formal_engine_pair.sv
dv/formal/sched/emb_formal_age.sv
