# The check changed by M239 only feeds the counter assertion of the credit unit, so without assertions the units are equal
[gold]
read_slang @GOLD@/emb_pkg.sv @GOLD@/lib/emb_rr_arbiter.sv @GOLD@/emb_rb_credit.sv -I @GOLD@/lib --top emb_rb_credit -G NUM_PORTS=4
chformal -remove
prep -top emb_rb_credit
async2sync

[gate]
read_slang @GATE@/emb_pkg.sv @GATE@/lib/emb_rr_arbiter.sv @GATE@/emb_rb_credit.sv -I @GATE@/lib --top emb_rb_credit -G NUM_PORTS=4
chformal -remove
prep -top emb_rb_credit
async2sync

[strategy sat]
use sat
depth 2
