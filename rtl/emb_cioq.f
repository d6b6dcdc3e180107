+incdir+rtl/lib
rtl/emb_pkg.sv
rtl/lib/emb_reset_sync.sv
rtl/lib/emb_sram_sp.sv
rtl/lib/emb_rf_1r1w.sv
rtl/lib/emb_rr_arbiter.sv
rtl/lib/emb_fifo.sv
rtl/lib/emb_crc32.sv
rtl/lib/emb_secded_enc.sv
rtl/lib/emb_secded_dec.sv
rtl/emb_slot_copy.sv
rtl/emb_err_log.sv
rtl/emb_plane_status.sv
rtl/emb_ctrl.sv
rtl/emb_ingress_port.sv
rtl/emb_voq_free_list.sv
rtl/emb_voq_mcast_window.sv
rtl/emb_voq_flush.sv
rtl/emb_voq_occupancy.sv
rtl/emb_voq_queues.sv
rtl/emb_voq_link_step.sv
rtl/emb_voq_banks.sv
rtl/emb_voq_buffer.sv
rtl/emb_dequeue_seq.sv
rtl/emb_rb_slice.sv
rtl/emb_rb_credit.sv
rtl/emb_mcast_sched.sv
rtl/emb_request_builder.sv
rtl/emb_match_arbiters.sv
rtl/emb_match_pointers.sv
rtl/emb_match_engine.sv
rtl/emb_crossbar.sv
rtl/emb_egress_flush.sv
rtl/emb_egress_read.sv
rtl/emb_egress_link_check.sv
rtl/emb_egress_buffer.sv
rtl/emb_egress_sched.sv
rtl/emb_stats.sv
rtl/emb_input_drain.sv
rtl/emb_port_drain.sv
rtl/emb_cioq.sv
