[tasks]
voq_ecc voq
voq_plain voq
egress_ecc egress
egress_plain egress
cover_voq voq
cover_egress egress

[options]
voq_ecc: mode bmc
voq_ecc: depth 26
voq_plain: mode bmc
voq_plain: depth 26
cover_voq: mode cover
cover_voq: depth 30
egress_ecc: mode bmc
egress_ecc: depth 40
egress_plain: mode bmc
egress_plain: depth 40
cover_egress: mode cover
cover_egress: depth 40
timeout 2400

[engines]
voq_ecc: smtbmc yices
voq_plain: smtbmc yices
cover_voq: smtbmc yices
egress_ecc: smtbmc yices
egress_plain: smtbmc yices
cover_egress: smtbmc yices

[script]
voq_ecc: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv free_rf_1r1w.sv emb_secded_enc.sv emb_secded_dec.sv emb_voq_free_list.sv emb_voq_mcast_window.sv emb_voq_flush.sv emb_voq_buffer.sv voq_harness.sv --top emb_voq_formal -G ECC_EN=1
voq_plain: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv free_rf_1r1w.sv emb_secded_enc.sv emb_secded_dec.sv emb_voq_free_list.sv emb_voq_mcast_window.sv emb_voq_flush.sv emb_voq_buffer.sv voq_harness.sv --top emb_voq_formal -G ECC_EN=0
egress_ecc: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv flip_fifo.sv emb_secded_enc.sv emb_secded_dec.sv emb_egress_flush.sv emb_egress_buffer.sv egress_harness.sv --top emb_egress_formal -G ECC_EN=1
egress_plain: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv emb_fifo.sv emb_secded_enc.sv emb_secded_dec.sv emb_egress_flush.sv emb_egress_buffer.sv egress_harness.sv --top emb_egress_formal -G ECC_EN=0
cover_egress: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv flip_fifo.sv emb_secded_enc.sv emb_secded_dec.sv emb_egress_flush.sv emb_egress_buffer.sv egress_harness.sv --top emb_egress_formal -G ECC_EN=1
cover_voq: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv free_rf_1r1w.sv emb_secded_enc.sv emb_secded_dec.sv emb_voq_free_list.sv emb_voq_mcast_window.sv emb_voq_flush.sv emb_voq_buffer.sv voq_harness.sv --top emb_voq_formal -G ECC_EN=1
voq: setundef -undriven -anyseq
voq: prep -top emb_voq_formal
egress: setundef -undriven -anyseq
egress: prep -top emb_egress_formal

[files]
../../../rtl/lib/emb_assert.svh
../../../rtl/emb_pkg.sv
free_sram_sp.sv
free_rf_1r1w.sv
../../../rtl/lib/emb_secded_enc.sv
../../../rtl/lib/emb_secded_dec.sv
../../../rtl/emb_voq_free_list.sv
../../../rtl/emb_voq_mcast_window.sv
../../../rtl/emb_voq_flush.sv
../../../rtl/emb_voq_buffer.sv
../../../rtl/lib/emb_fifo.sv
../../../rtl/emb_egress_flush.sv
../../../rtl/emb_egress_buffer.sv
flip_fifo.sv
voq_harness.sv
egress_harness.sv
