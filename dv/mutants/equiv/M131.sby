# M131 changes only the reset value of a bank's read plane register, which is loaded at every
# start before a row is read. Both copies start from the same power-up state (setundef -init),
# are reset in the first cycle, and every output is compared in every cycle after it. The check
# runs without SECDED, whose decoder the register does not feed, because with it PDR times out.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I @GOLD@/lib @GOLD@/emb_pkg.sv @GOLD@/lib/emb_secded_dec.sv @GOLD@/emb_dequeue_seq.sv @GATE@ @EQUIV@/emb_dequeue_equiv.sv --top emb_dequeue_equiv -G ECC_EN=0
prep -top emb_dequeue_equiv
setundef -zero -init
