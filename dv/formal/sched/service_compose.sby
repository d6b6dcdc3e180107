[tasks]
prove
cover

[options]
timeout 1200
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 200

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL emb_pkg.sv emb_rb_slice.sv emb_formal_rotation_step.sv emb_formal_compose.sv --top emb_formal_compose -G NUM_PORTS=4
prep -top emb_formal_compose

[files]
emb_assert.svh rtl/lib/emb_assert.svh
emb_pkg.sv rtl/emb_pkg.sv
emb_rb_slice.sv rtl/emb_rb_slice.sv
dv/formal/sched/emb_formal_rotation_step.sv
dv/formal/sched/emb_formal_commit_timing.svh
dv/formal/sched/emb_formal_compose.sv
