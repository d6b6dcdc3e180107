# The register changed by M185 (the fault of M08 on its moved line) only enables an assertion, so without assertions the engines are equal
[gold]
read_slang @GOLD@/emb_pkg.sv @GOLD@/lib/emb_rr_arbiter.sv @GOLD@/emb_match_arbiters.sv @GOLD@/emb_match_pointers.sv @GOLD@/emb_match_engine.sv -I @GOLD@/lib --top emb_match_engine -G NUM_PORTS=4
chformal -remove
prep -top emb_match_engine
async2sync

[gate]
read_slang @GATE@/emb_pkg.sv @GATE@/lib/emb_rr_arbiter.sv @GATE@/emb_match_arbiters.sv @GATE@/emb_match_pointers.sv @GATE@/emb_match_engine.sv -I @GATE@/lib --top emb_match_engine -G NUM_PORTS=4
chformal -remove
prep -top emb_match_engine
async2sync

[strategy sat]
use sat
depth 2
