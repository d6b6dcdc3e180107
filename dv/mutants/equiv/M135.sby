# M135 builds the counter words of one port past NUM_PORTS from a counter that does not exist.
# The control block decodes only the ports that are built, so the check compares the counts of
# those ports and every other output, from the same power-up state and a reset in the first
# cycle, at 8 ports. The index past the array is an error in slang by default and is let through.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I @GOLD@/lib @GOLD@/emb_pkg.sv @GOLD@/emb_plane_status.sv @GATE@ @EQUIV@/emb_plane_status_equiv.sv --top emb_plane_status_equiv -Wno-index-oob
prep -top emb_plane_status_equiv
setundef -zero -init
setundef -anyseq
