[tasks]
prove input
cover input
output_prove output
output_cover output

[options]
prove: mode prove
cover: mode cover
cover: depth 14
output_prove: mode prove
output_cover: mode cover
output_cover: depth 28
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices
output_prove: abc pdr
output_cover: smtbmc yices

[script]
input: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_voq_flush.sv emb_egress_flush.sv flush_hold_harness.sv --top emb_flush_hold_formal
input: prep -top emb_flush_hold_formal
output: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_voq_flush.sv emb_egress_flush.sv flush_hold_harness.sv --top emb_output_flush_hold_formal
output: prep -top emb_output_flush_hold_formal

[files]
../../../rtl/lib/emb_assert.svh
../../../rtl/emb_pkg.sv
../../../rtl/emb_voq_flush.sv
../../../rtl/emb_egress_flush.sv
flush_hold_harness.sv
