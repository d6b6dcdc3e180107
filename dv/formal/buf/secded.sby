[tasks]
w512
w32
w19
w9
w8
w7
w6
w4
cover
cover_w512

[options]
mode prove
depth 1
cover: mode cover
cover_w512: mode cover
timeout 600

[engines]
smtbmc bitwuzla

[script]
w512: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=512
w32: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=32
w19: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=19
w9: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=9
w8: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=8
w7: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=7
w6: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=6
w4: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=4
cover: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=19
cover_w512: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_secded_enc.sv emb_secded_dec.sv secded_harness.sv --top emb_secded_formal -G DATA_W=512
prep -top emb_secded_formal

[files]
../../../rtl/lib/emb_assert.svh
../../../rtl/emb_pkg.sv
../../../rtl/lib/emb_secded_enc.sv
../../../rtl/lib/emb_secded_dec.sv
secded_harness.sv
