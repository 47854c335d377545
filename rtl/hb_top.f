+incdir+rtl/include
+incdir+rtl/eng
+incdir+rtl/ctab
rtl/lib/hb_fifo.v
rtl/lib/hb_ram_1p.v
rtl/lib/hb_ram_2p.v
rtl/lib/hb_reset_sync.v
rtl/eng/hb_cnu.v
rtl/eng/hb_cnu_node.v
rtl/eng/hb_emem.v
rtl/eng/hb_emem_rdnet.v
rtl/eng/hb_emem_sched.v
rtl/eng/hb_emem_wrnet.v
rtl/eng/hb_eng.v
rtl/eng/hb_gamma_hash.v
rtl/eng/hb_relay.v
rtl/eng/hb_relay_dec.v
rtl/eng/hb_relay_parity.v
rtl/eng/hb_relay_seq.v
rtl/eng/hb_vnu.v
rtl/eng/hb_vnu_node.v
rtl/eng/hb_vnu_soft.v
rtl/ctab/hb_ctab.v
rtl/ctab/hb_ctab_bcast.v
rtl/ctab/hb_ctab_check.v
rtl/ctab/hb_ctab_read.v
rtl/ctab/hb_ctab_soft.v
rtl/ctab/hb_prior_conv.v
rtl/top/hb_cmt.v
rtl/top/hb_cmt_arb.v
rtl/top/hb_cmt_ctxl.v
rtl/top/hb_cmt_frame.v
rtl/top/hb_cmt_lane.v
rtl/top/hb_cmt_out.v
rtl/top/hb_cmt_slot.v
rtl/top/hb_csr.v
rtl/top/hb_csr_axil.v
rtl/top/hb_csr_counters.v
rtl/top/hb_csr_errlog.v
rtl/top/hb_csr_errq.v
rtl/top/hb_ctx.v
rtl/top/hb_ctx_bankarb.v
rtl/top/hb_ctx_carry.v
rtl/top/hb_ctx_codes.v
rtl/top/hb_ctx_engines.v
rtl/top/hb_ctx_events.v
rtl/top/hb_ctx_mem.v
rtl/top/hb_ctx_portarb.v
rtl/top/hb_ctx_ports.v
rtl/top/hb_ctx_report.v
rtl/top/hb_ctx_restore.v
rtl/top/hb_ctx_save.v
rtl/top/hb_ctx_seq.v
rtl/top/hb_ctx_trunc.v
rtl/top/hb_ing.v
rtl/top/hb_ing_code.v
rtl/top/hb_ing_parse.v
rtl/top/hb_sched.v
rtl/top/hb_sched_engine.v
rtl/top/hb_sched_guard.v
rtl/top/hb_sched_lane.v
rtl/top/hb_sched_linger.v
rtl/top/hb_sched_offer.v
rtl/top/hb_sched_rank.v
rtl/top/hb_sched_select.v
rtl/top/hb_sched_stop.v
rtl/top/hb_sched_stream.v
rtl/top/hb_top.v
rtl/top/hb_top_mem.v
