[tasks]
voq_ecc voq voq_files
voq_plain voq voq_files
egress_ecc egress egress_files
egress_plain egress egress_files
cover_voq voq_files voq_read_ecc
cover_egress egress_files egress_read_ecc
bmc_voq voq_files voq_read_ecc
bmc_egress egress_files egress_read_ecc

[options]
voq: mode prove
voq: depth 2
cover_voq: mode cover
cover_voq: depth 30
egress: mode prove
egress: depth 2
cover_egress: mode cover
cover_egress: depth 48
bmc_voq: mode bmc
bmc_voq: depth 8
bmc_egress: mode bmc
bmc_egress: depth 24
timeout 3600

[engines]
voq: smtbmc bitwuzla
cover_voq: smtbmc yices
egress: smtbmc bitwuzla
cover_egress: smtbmc yices
bmc_voq: smtbmc bitwuzla
bmc_egress: smtbmc bitwuzla

[script]
voq_ecc: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv free_rf_1r1w.sv emb_secded_enc.sv emb_secded_dec.sv emb_voq_free_list.sv emb_voq_mcast_window.sv emb_voq_flush.sv emb_voq_occupancy.sv emb_voq_queues.sv emb_voq_link_step.sv emb_voq_banks.sv emb_voq_buffer.sv voq_harness.sv --top emb_voq_formal -G ECC_EN=1
voq_plain: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv free_rf_1r1w.sv emb_secded_enc.sv emb_secded_dec.sv emb_voq_free_list.sv emb_voq_mcast_window.sv emb_voq_flush.sv emb_voq_occupancy.sv emb_voq_queues.sv emb_voq_link_step.sv emb_voq_banks.sv emb_voq_buffer.sv voq_harness.sv --top emb_voq_formal -G ECC_EN=0
egress_ecc: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv flip_fifo.sv emb_secded_enc.sv emb_secded_dec.sv emb_egress_flush.sv emb_egress_read.sv emb_egress_link_check.sv emb_egress_buffer.sv egress_harness.sv --top emb_egress_formal -G ECC_EN=1
egress_plain: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv emb_fifo.sv emb_secded_enc.sv emb_secded_dec.sv emb_egress_flush.sv emb_egress_read.sv emb_egress_link_check.sv emb_egress_buffer.sv egress_harness.sv --top emb_egress_formal -G ECC_EN=0
egress_read_ecc: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv flip_fifo.sv emb_secded_enc.sv emb_secded_dec.sv emb_egress_flush.sv emb_egress_read.sv emb_egress_link_check.sv emb_egress_buffer.sv egress_harness.sv --top emb_egress_formal -G ECC_EN=1
voq_read_ecc: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv free_rf_1r1w.sv emb_secded_enc.sv emb_secded_dec.sv emb_voq_free_list.sv emb_voq_mcast_window.sv emb_voq_flush.sv emb_voq_occupancy.sv emb_voq_queues.sv emb_voq_link_step.sv emb_voq_banks.sv emb_voq_buffer.sv voq_harness.sv --top emb_voq_formal -G ECC_EN=1
voq_files: setundef -undriven -anyseq
voq_files: prep -top emb_voq_formal
egress_files: setundef -undriven -anyseq
egress_files: prep -top emb_egress_formal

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
../../../rtl/emb_voq_occupancy.sv
../../../rtl/emb_voq_queues.sv
../../../rtl/emb_voq_link_step.sv
../../../rtl/emb_voq_banks.sv
../../../rtl/emb_voq_buffer.sv
../../../rtl/lib/emb_fifo.sv
../../../rtl/emb_egress_flush.sv
../../../rtl/emb_egress_read.sv
../../../rtl/emb_egress_link_check.sv
../../../rtl/emb_egress_buffer.sv
flip_fifo.sv
voq_harness.sv
egress_harness.sv
