+incdir+rtl/include
+define+HF_BUILD_E
rtl/ram/hf_ram_sp.v
rtl/ram/hf_ram_1r1w.v
rtl/hf_ubtb.v
rtl/hf_btb.v
rtl/hf_tage_bank.v
rtl/hf_tage_bim.v
rtl/hf_tage_table.v
rtl/hf_tage_fwd.v
rtl/hf_tage_train.v
rtl/hf_tage_select.v
rtl/hf_tage_sc.v
rtl/hf_tage_loop.v
rtl/hf_tage.v
rtl/hf_ghist_fold.v
rtl/hf_ghist_shift.v
rtl/hf_ghist.v
rtl/hf_ras.v
rtl/hf_bpu_redirect.v
rtl/hf_bpu_sweep.v
rtl/hf_bpu_f0.v
rtl/hf_bpu_pred.v
rtl/hf_bpu.v
rtl/hf_ftq_train.v
rtl/hf_ftq.v
rtl/hf_itlb.v
rtl/hf_icache_mshr.v
rtl/hf_icache.v
rtl/hf_prefetch.v
rtl/hf_fetch_outq.v
rtl/hf_fetch_waypred.v
rtl/hf_fetch_buffer.v
rtl/hf_fetch_issue.v
rtl/hf_fetch_if2.v
rtl/hf_fetch_track.v
rtl/hf_fetch.v
rtl/hf_pdec.v
rtl/hf_uopc_rvc.v
rtl/hf_uopc_decode_operand.v
rtl/hf_uopc_decode.v
rtl/hf_uopc_ibuf.v
rtl/hf_uopc_queue.v
rtl/hf_uopc_target.v
rtl/hf_uopc_deliver.v
rtl/hf_uopc_write_queue.v
rtl/hf_lbuf_capture_lanes.v
rtl/hf_lbuf_capture_rules.v
rtl/hf_lbuf_capture.v
rtl/hf_lbuf.v
rtl/hf_uopc.v
rtl/hf_ctl.v
rtl/hf_ifu.v
