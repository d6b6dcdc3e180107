[tasks]
voq voq_files
egress egress_files
crossbar crossbar_files
cover_voq voq_files
cover_egress egress_files
cover_crossbar crossbar_files
bmc_voq voq_files
bmc_egress egress_files
bmc_crossbar crossbar_files

[options]
voq: mode bmc
voq: depth 32
egress: mode bmc
egress: depth 40
crossbar: mode prove
crossbar: depth 4
cover_voq: mode cover
cover_voq: depth 32
cover_egress: mode cover
cover_egress: depth 40
cover_crossbar: mode cover
cover_crossbar: depth 8
bmc_voq: mode bmc
bmc_voq: depth 22
bmc_egress: mode bmc
bmc_egress: depth 24
bmc_crossbar: mode bmc
bmc_crossbar: depth 4
timeout 2400

[engines]
voq: smtbmc bitwuzla
egress: smtbmc bitwuzla
crossbar: smtbmc yices
cover_voq: smtbmc yices
cover_egress: smtbmc yices
cover_crossbar: smtbmc yices
bmc_voq: smtbmc yices
bmc_egress: smtbmc yices
bmc_crossbar: smtbmc yices

[script]
voq_files: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv emb_rf_1r1w.sv emb_secded_enc.sv emb_secded_dec.sv emb_voq_free_list.sv emb_voq_mcast_window.sv emb_voq_flush.sv emb_voq_occupancy.sv emb_voq_queues.sv emb_voq_link_step.sv emb_voq_banks.sv emb_voq_buffer.sv voq_harness.sv --top emb_voq_formal -G ORDER=1 -G MCAST_EN=0
egress_files: read_slang -D SYNTHESIS -I . emb_pkg.sv free_sram_sp.sv flip_fifo.sv emb_secded_enc.sv emb_secded_dec.sv emb_egress_flush.sv emb_egress_read.sv emb_egress_link_check.sv emb_egress_buffer.sv egress_harness.sv --top emb_egress_formal -G ORDER=1
crossbar_files: read_slang -D SYNTHESIS -I . emb_pkg.sv emb_crossbar.sv crossbar_harness.sv --top emb_crossbar_formal
voq_files: setundef -undriven -anyseq
voq_files: prep -top emb_voq_formal
egress_files: setundef -undriven -anyseq
egress_files: prep -top emb_egress_formal
crossbar_files: prep -top emb_crossbar_formal

[files]
../../../rtl/lib/emb_assert.svh
../../../rtl/emb_pkg.sv
free_sram_sp.sv
../../../rtl/lib/emb_rf_1r1w.sv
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
flip_fifo.sv
../../../rtl/emb_egress_flush.sv
../../../rtl/emb_egress_read.sv
../../../rtl/emb_egress_link_check.sv
../../../rtl/emb_egress_buffer.sv
../../../rtl/emb_crossbar.sv
voq_harness.sv
egress_harness.sv
crossbar_harness.sv
