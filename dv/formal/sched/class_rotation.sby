[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL emb_pkg.sv emb_rb_slice.sv emb_formal_rotation_step.sv emb_formal_rotation.sv --top emb_formal_rotation -G NUM_PORTS=4
prep -top emb_formal_rotation

[files]
emb_assert.svh rtl/lib/emb_assert.svh
emb_pkg.sv rtl/emb_pkg.sv
emb_rb_slice.sv rtl/emb_rb_slice.sv
dv/formal/sched/emb_formal_rotation_step.sv
dv/formal/sched/emb_formal_commit_timing.svh
dv/formal/sched/emb_formal_rotation.sv
