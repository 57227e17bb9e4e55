bind hf_icache hf_icache_checker u_icache_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_open),
    .rd_probe(rd_probe),
    .rd_protect(rd_protect),
    .rd_ways(rd_ways),
    .cmp_reread(reread),
    .cmp_valid(cmp_valid),
    .cmp_hit(cmp_hit),
    .cmp_way_read(cmp_way_read),
    .tag_en({g_way[3].u_tag.en, g_way[2].u_tag.en, g_way[1].u_tag.en, g_way[0].u_tag.en}),
    .data_en({
      g_way[3].u_data_hi.en,
      g_way[3].u_data_lo.en,
      g_way[2].u_data_hi.en,
      g_way[2].u_data_lo.en,
      g_way[1].u_data_hi.en,
      g_way[1].u_data_lo.en,
      g_way[0].u_data_hi.en,
      g_way[0].u_data_lo.en
    }),
    .cmp_wait(cmp_wait && cmp_valid && !cmp_hit),
    .cmp_alloc(alloc_demand),
    .cmp_id(cmp_id),
    .fl_valid(fl_valid),
    .fl_id(fl_id),
    .fl_install(done_fill),
    .fl_error(fl_error),
    .busy_reg(ms_busy),
    .busy_match(u_mshr.busy_match),
    .held_match(u_mshr.held_match),
    .compare(rd_fire || reread),
    .way_hit(way_hit),
    .ways_read(rd_ways_reg),
    .hit_way(hit_way),
    .held_hit(ms_held_hit),
    .held_way(ms_held_way),
    .hit_data(hit_data),
    .held_data(ms_held_data),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast)
);

bind hf_itlb hf_itlb_checker u_itlb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lk_match(lk_match),
    .lk_load(lk_load),
    .lk_hit(lk_hit),
    .lk_fault(lk_fault),
    .lk_cause(lk_cause),
    .lk_ppn(lk_ppn),
    .lk_wait(lk_wait),
    .lk_walk_id(lk_walk_id),
    .walk_busy_reg(walk_busy_reg),
    .m_ptw_req_valid(m_ptw_req_valid),
    .m_ptw_req_ready(m_ptw_req_ready),
    .m_ptw_req_id(m_ptw_req_id),
    .m_ptw_req_vpn(m_ptw_req_vpn),
    .s_ptw_rsp_valid(s_ptw_rsp_valid),
    .s_ptw_rsp_id(s_ptw_rsp_id)
);

bind hf_fetch hf_refill_checker u_refill_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fb_head(u_track.u_buffer.fb_head_reg),
    .fb_count(u_track.u_buffer.fb_count_reg),
    .head_status(u_track.u_buffer.fb_status_reg[u_track.u_buffer.fb_head_reg]),
    .head_wait_id(u_track.u_buffer.fb_wait_id_reg[u_track.u_buffer.fb_head_reg]),
    .head_epoch(u_track.u_buffer.fb_epoch_reg[u_track.u_buffer.fb_head_reg]),
    .head_replaced(u_track.u_buffer.kept == 3'd0),
    .fl_valid(ic_fl_valid),
    .fl_id(ic_fl_id),
    .fl_install(ic_fl_install),
    .fence_hold(fence_hold),
    .fp_valid(fp_valid),
    .fp_ready(fp_ready),
    .stage_hold(uc_busy && !uc_pop && !uc_fail)
);

bind hf_fetch hf_prefetch_checker u_prefetch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .probe_valid(u_prefetch.issue),
    .cmp_probe(pf_cmp_probe),
    .demand_read(ic_rd_valid),
    .demand_compare(ic_cmp_valid),
    .rd_ready(ic_rd_ready),
    .walk_start(u_itlb.walk_start)
);

bind hf_fetch_outq hf_outq_checker u_outq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_hint(push_hint),
    .flush(flush),
    .survive(survive),
    .count_reg(count_reg)
);

bind hf_fetch_buffer hf_buffer_checker #(
    .FB_DEPTH(FB_DEPTH),
    .FB_W(FB_W)
) u_buffer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .new_alloc(new_alloc),
    .fq_ptr(fq_ptr),
    .head_next(head_next),
    .kept(kept),
    .fb_head(fb_head_reg),
    .fb_count(fb_count_reg),
    .fb_ptrs({fb_ptr_reg[3], fb_ptr_reg[2], fb_ptr_reg[1], fb_ptr_reg[0]}),
    .survive_is(survive_is)
);

bind hf_fetch hf_hold_checker u_hold_checker (
    .clk(clk),
    .rst_n(rst_n),
    .if1_load(issue_fb || issue_new || replay_now),
    .if1_icache(if1_icache),
    .if1_enter_if2(if1_advance && !if1_kill && if1_icache),
    .if1_ptr(if1_ptr_reg),
    .if1_vpn(if1_va_reg[`HF_VA_W-1:`HF_PAGE_OFF_W]),
    .if2_valid(if2_valid_reg),
    .if2_ptr(if2_ptr_reg),
    .demand_read(u_icache.rd_fire && !u_icache.rd_probe),
    .lk_valid(u_itlb.lk_valid),
    .lk_load(u_itlb.lk_load),
    .lk_wait(tlb_wait),
    .lk_walk_id(tlb_walk_id),
    .walk_start(u_itlb.walk_start),
    .walk_vpn(u_itlb.lk_vpn),
    .m_ptw_req_valid(m_ptw_req_valid),
    .m_ptw_req_ready(m_ptw_req_ready),
    .m_ptw_req_id(m_ptw_req_id),
    .m_ptw_req_vpn(m_ptw_req_vpn),
    .s_ptw_rsp_valid(s_ptw_rsp_valid),
    .s_ptw_rsp_id(s_ptw_rsp_id),
    .wk_done(wk_done),
    .wk_done_id(wk_done_id),
    .wk_done_fault(wk_done_fault)
);
