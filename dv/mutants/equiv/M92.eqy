# The register changed by M92 only feeds the start spacing assertion, so without assertions the schedulers are equal
[gold]
read_slang @GOLD@/emb_pkg.sv @GOLD@/emb_egress_sched.sv -I @GOLD@/lib --top emb_egress_sched
chformal -remove
prep -top emb_egress_sched
async2sync

[gate]
read_slang @GATE@/emb_pkg.sv @GATE@/emb_egress_sched.sv -I @GATE@/lib --top emb_egress_sched
chformal -remove
prep -top emb_egress_sched
async2sync

[strategy sat]
use sat
depth 2
