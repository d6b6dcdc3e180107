[tasks]
prove
cover
idle
idle_cover

[options]
timeout 600
prove: mode prove
prove: depth 28
cover: mode cover
cover: depth 40
idle: mode bmc
idle: depth 24
idle_cover: mode cover
idle_cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices
idle: smtbmc yices
idle_cover: smtbmc yices

[script]
prove: read_slang -D FORMAL emb_pkg.sv emb_port_drain.sv emb_err_log.sv emb_drain_status_formal.sv --top emb_drain_status_formal
cover: read_slang -D FORMAL emb_pkg.sv emb_port_drain.sv emb_err_log.sv emb_drain_status_formal.sv --top emb_drain_status_formal
idle: read_slang -D FORMAL -D IDLE_CHECK emb_pkg.sv emb_port_drain.sv emb_err_log.sv emb_drain_status_formal.sv --top emb_drain_status_formal
idle_cover: read_slang -D FORMAL -D IDLE_CHECK emb_pkg.sv emb_port_drain.sv emb_err_log.sv emb_drain_status_formal.sv --top emb_drain_status_formal
prep -top emb_drain_status_formal

[files]
emb_assert.svh rtl/lib/emb_assert.svh
emb_pkg.sv rtl/emb_pkg.sv
emb_port_drain.sv rtl/emb_port_drain.sv
emb_err_log.sv rtl/emb_err_log.sv
dv/formal/drain/emb_drain_status_formal.sv
