`include "hf_defs.vh"

module hf_fetch (
    input wire clk,
    input wire rst_n,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire fq_valid,
    output wire fq_ready,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire [`HF_VA_W-1:0] fq_start_pc,
    input wire fq_va_bad,
    input wire [`HF_OFF_W-1:0] fq_end,
    input wire fq_taken,
    input wire [`HF_VA_W-1:0] fq_target,
    input wire fq_final,
    input wire fq_in_f2,
    input wire fq_way_valid,
    input wire [1:0] fq_way,
    input wire pf_valid,
    input wire [`HF_VA_W-1:0] pf_start_pc,
    output wire pf_ready,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire ovr_pending,
    input wire ovr_shape,
    input wire [`HF_FTQ_PTR_W-1:0] ovr_ptr,
    input wire [`HF_OFF_W-1:0] ovr_end,
    input wire ovr_taken,
    input wire [`HF_VA_W-1:0] ovr_target,
    output wire hw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] hw_ptr,
    output wire [1:0] hw_way,
    output wire fp_valid,
    input wire fp_ready,
    output wire [`HF_FTQ_PTR_W-1:0] fp_ptr,
    output wire [`HF_VA_W-1:0] fp_pc,
    output wire [`HF_WIN_BYTES*8-1:0] fp_data,
    output wire fp_fault,
    output wire [`HF_XC_W-1:0] fp_cause,
    output wire [`HF_OFF_W-1:0] fp_end,
    output wire fp_taken,
    output wire [`HF_VA_W-1:0] fp_target,
    output wire fp_skip,
    output wire [`HF_VA_W-1:0] uc_lk_va,
    output wire [`HF_OFF_W-1:0] uc_lk_end,
    output wire uc_lk_taken,
    output wire [`HF_VA_W-1:0] uc_lk_target,
    output wire [`HF_FTQ_PTR_W-1:0] uc_lk_ptr,
    output wire uc_lk_issue,
    output wire uc_lk_issue_lb,
    output wire uc_lk_convert,
    output wire uc_lk_rejoin,
    output wire uc_lk_keep,
    output wire uc_lk_drop,
    input wire uc_lk_hit,
    input wire uc_lk_start,
    input wire [`HF_OFF_W-1:0] uc_lk_rec_end,
    input wire uc_lk_rec_taken,
    input wire [`HF_VA_W-1:0] uc_lk_rec_target,
    input wire [`HF_UC_WAY_W-1:0] uc_lk_way,
    input wire uc_lk_pair,
    input wire [`HF_UC_WAY_W-1:0] uc_lk_pair_way,
    input wire uc_supply,
    output wire uc_rd_valid,
    output wire [`HF_UC_SET_W-1:0] uc_rd_set,
    output wire [`HF_UC_WAY_W-1:0] uc_rd_way,
    output wire uc_rd_pair,
    output wire [`HF_UC_WAY_W-1:0] uc_rd_pair_way,
    output wire [`HF_VA_W-1:0] uc_if2_va,
    input wire uc_cmp_ok,
    output wire uc_take,
    output wire [`HF_FTQ_PTR_W-1:0] uc_take_ptr,
    output wire [`HF_OFF_W-1:0] uc_take_end,
    output wire uc_head_skip,
    output wire outq_busy,
    input wire uc_busy,
    input wire uc_wait,
    input wire uc_pop,
    input wire uc_pop_known,
    input wire uc_cmp_dangle,
    input wire uc_take_open,
    input wire uc_fail,
    input wire uc_dangle,
    input wire fence_hold,
    input wire ic_inv_all,
    input wire ic_nofill_all,
    input wire tlb_flush_valid,
    input wire tlb_flush_addr_valid,
    input wire [`HF_VA_W-1:0] tlb_flush_addr,
    input wire tlb_flush_asid_valid,
    input wire [`HF_ASID_W-1:0] tlb_flush_asid,
    input wire [31:0] cfg_ctrl,
    output wire m_ptw_req_valid,
    input wire m_ptw_req_ready,
    output wire m_ptw_req_id,
    output wire [`HF_VPN_W-1:0] m_ptw_req_vpn,
    input wire s_ptw_rsp_valid,
    input wire s_ptw_rsp_id,
    input wire [1:0] s_ptw_rsp_status,
    input wire [1:0] s_ptw_rsp_level,
    input wire [63:0] s_ptw_rsp_pte,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`HF_AXI_ID_W-1:0] m_axi_arid,
    output wire [`HF_PA_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`HF_AXI_ID_W-1:0] m_axi_rid,
    input wire [`HF_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    output wire [`HF_EV_W-1:0] events
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam XC_W = `HF_XC_W;
  localparam WIN_W = `HF_WIN_BYTES * 8;
  localparam PPN_W = `HF_PPN_W;
  localparam ID_W = `HF_AXI_ID_W;
  localparam WAYS = `HF_IC_WAYS;

  // fetch buffer and output queue
  localparam FB_DEPTH = 4;
  localparam FB_W = 2;
  localparam EPOCH_W = 2;

  localparam OUT_DEPTH = 4;

  wire way_pred_en = cfg_ctrl[`HF_CTRL_WAYPRED_EN];
  wire [3:0] satp_mode = satp[63:60];
  wire translate = (priv != `HF_PRIV_M) &&
      (satp_mode == `HF_SATP_SV39 || satp_mode == `HF_SATP_SV48);

  // fetch buffer
  wire fb_full;
  wire fb_candidate;
  wire [FB_W-1:0] issue_slot;
  wire [EPOCH_W-1:0] issue_epoch;
  wire [PTR_W-1:0] issue_ptr;
  wire [VA_W-1:0] issue_va;
  wire [OFF_W-1:0] issue_end;
  wire issue_taken;
  wire issue_way_valid;
  wire issue_way_known;
  wire [1:0] issue_way;
  wire issue_inherit;
  wire issue_fault;
  wire [XC_W-1:0] issue_cause;
  wire issue_uc_ok;
  wire [OFF_W-1:0] if2_end;
  wire if2_taken;
  wire head_wait_miss;
  wire [`HF_IC_MSHR-1:0] ic_hold;

  // IF1
  wire [FB_W-1:0] if1_slot_reg;
  wire [EPOCH_W-1:0] if1_epoch_reg;
  wire [PTR_W-1:0] if1_ptr_reg;
  wire [VA_W-1:0] if1_va_reg;
  wire if1_one_way_reg;
  wire if1_fault_reg;
  wire [XC_W-1:0] if1_cause_reg;
  wire if1_uc;
  wire if1_kill;
  wire if1_lookup;
  wire if1_answer_load;
  wire if1_fetch;
  wire if1_icache;
  wire if1_advance;
  wire replay_now;
  wire new_alloc;
  wire issue_fb;
  wire issue_new;

  // itlb and icache
  wire tlb_hit;
  wire tlb_fault;
  wire [XC_W-1:0] tlb_cause;
  wire [PPN_W-1:0] tlb_ppn;
  wire tlb_wait;
  wire tlb_walk_id;
  wire wk_done;
  wire wk_done_id;
  wire wk_done_fault;
  wire [XC_W-1:0] wk_done_cause;
  wire tlb_ev_miss;
  wire ic_rd_valid;
  wire ic_rd_ready;
  wire [WAYS-1:0] ic_rd_ways;
  wire ic_cmp_valid;
  wire ic_cmp_hit;
  wire [1:0] ic_cmp_way;
  wire ic_cmp_way_read;
  wire ic_cmp_reread;
  wire [WIN_W-1:0] ic_cmp_data;
  wire ic_cmp_wait;
  wire [ID_W-1:0] ic_cmp_id;
  wire ic_ev_miss;
  wire ic_fl_valid;
  wire [ID_W-1:0] ic_fl_id;
  wire ic_fl_install;
  wire [1:0] ic_fl_way;
  wire ic_fl_error;

  // IF2
  wire if2_valid_reg;
  wire [FB_W-1:0] if2_slot_reg;
  wire [EPOCH_W-1:0] if2_epoch_reg;
  wire [PTR_W-1:0] if2_ptr_reg;
  wire [VA_W-1:0] if2_va_reg;
  wire [XC_W-1:0] if2_cause_reg;
  wire if2_way_miss;
  wire if2_hit;
  wire deliver;
  wire reread_ok;
  wire reread;
  wire head_fail;
  wire way_replay;
  wire uc_behind;
  wire if1_after_head;
  wire if1_behind_uc;
  wire if1_behind_dangle;

  wire [2:0] out_count;

  // predicted way of a new block
  wire new_way_valid;
  wire [1:0] new_way;
  wire new_way_inherit;
  wire new_protect;
  reg [FB_DEPTH-1:0] protect_slot_reg;
  reg if1_protect_reg;

  wire [XC_W-1:0] bad_cause = translate ? `HF_XC_IPF : `HF_XC_IAF;

  // IF0 selection and IF1
  hf_fetch_issue #(
      .FB_W(FB_W),
      .EPOCH_W(EPOCH_W),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .fence_hold(fence_hold),
      .way_pred_en(way_pred_en),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .fq_valid(fq_valid),
      .fq_ready(fq_ready),
      .fq_ptr(fq_ptr),
      .fq_start_pc(fq_start_pc),
      .fq_va_bad(fq_va_bad),
      .fq_end(fq_end),
      .fq_taken(fq_taken),
      .fq_target(fq_target),
      .fq_final(fq_final),
      .fq_in_f2(fq_in_f2),
      .fb_full(fb_full),
      .fb_candidate(fb_candidate),
      .alloc_slot(fq_ptr[FB_W-1:0]),
      .alloc_epoch(fq_ptr[FB_W+EPOCH_W-1:FB_W]),
      .issue_slot(issue_slot),
      .issue_epoch(issue_epoch),
      .issue_ptr(issue_ptr),
      .issue_va(issue_va),
      .issue_end(issue_end),
      .issue_taken(issue_taken),
      .issue_way_valid(issue_way_valid),
      .issue_way_known(issue_way_known),
      .issue_way(issue_way),
      .issue_inherit(issue_inherit),
      .issue_fault(issue_fault),
      .issue_cause(issue_cause),
      .issue_uc_ok(issue_uc_ok),
      .new_way_valid(new_way_valid),
      .new_way(new_way),
      .new_way_inherit(new_way_inherit),
      .bad_cause(bad_cause),
      .uc_lk_hit(uc_lk_hit),
      .uc_lk_start(uc_lk_start),
      .uc_lk_rec_end(uc_lk_rec_end),
      .uc_lk_rec_taken(uc_lk_rec_taken),
      .uc_lk_rec_target(uc_lk_rec_target),
      .uc_lk_way(uc_lk_way),
      .uc_lk_pair(uc_lk_pair),
      .uc_lk_pair_way(uc_lk_pair_way),
      .uc_supply(uc_supply),
      .out_count(out_count),
      .if2_valid(if2_valid_reg),
      .if2_slot(if2_slot_reg),
      .if2_epoch(if2_epoch_reg),
      .if2_ptr(if2_ptr_reg),
      .if2_va(if2_va_reg),
      .if2_cause(if2_cause_reg),
      .if2_end(if2_end),
      .if2_taken(if2_taken),
      .way_replay(way_replay),
      .if2_hit(if2_hit),
      .head_fail(head_fail),
      .uc_fail(uc_fail),
      .reread(reread),
      .hit_way(ic_cmp_way),
      .ic_rd_ready(ic_rd_ready),
      .tlb_hit(tlb_hit),
      .tlb_wait(tlb_wait),
      .tlb_walk_id(tlb_walk_id),
      .wk_done(wk_done),
      .wk_done_id(wk_done_id),
      .wk_done_fault(wk_done_fault),
      .wk_done_cause(wk_done_cause),
      .uc_wait(uc_wait),
      .uc_behind(uc_behind),
      .if1_after_head(if1_after_head),
      .if1_behind_uc(if1_behind_uc),
      .if1_behind_dangle(if1_behind_dangle),
      .ovr_pending(ovr_pending),
      .ovr_shape(ovr_shape),
      .ovr_ptr(ovr_ptr),
      .ovr_end(ovr_end),
      .ovr_taken(ovr_taken),
      .ovr_target(ovr_target),
      .new_alloc(new_alloc),
      .issue_fb(issue_fb),
      .issue_new(issue_new),
      .replay_now(replay_now),
      .if1_slot_reg(if1_slot_reg),
      .if1_epoch_reg(if1_epoch_reg),
      .if1_ptr_reg(if1_ptr_reg),
      .if1_va_reg(if1_va_reg),
      .if1_one_way_reg(if1_one_way_reg),
      .if1_fault_reg(if1_fault_reg),
      .if1_cause_reg(if1_cause_reg),
      .if1_uc(if1_uc),
      .if1_kill(if1_kill),
      .if1_lookup(if1_lookup),
      .if1_answer_load(if1_answer_load),
      .if1_fetch(if1_fetch),
      .if1_icache(if1_icache),
      .if1_advance(if1_advance),
      .uc_lk_va(uc_lk_va),
      .uc_lk_end(uc_lk_end),
      .uc_lk_taken(uc_lk_taken),
      .uc_lk_target(uc_lk_target),
      .uc_lk_ptr(uc_lk_ptr),
      .uc_lk_issue(uc_lk_issue),
      .uc_lk_issue_lb(uc_lk_issue_lb),
      .uc_lk_convert(uc_lk_convert),
      .uc_lk_rejoin(uc_lk_rejoin),
      .uc_lk_keep(uc_lk_keep),
      .uc_lk_drop(uc_lk_drop),
      .uc_rd_valid(uc_rd_valid),
      .uc_rd_set(uc_rd_set),
      .uc_rd_way(uc_rd_way),
      .uc_rd_pair(uc_rd_pair),
      .uc_rd_pair_way(uc_rd_pair_way),
      .ic_rd_ways(ic_rd_ways)
  );

  assign ic_rd_valid = if1_fetch;

  // fetch buffer, way prediction, IF2 and the output queue
  hf_fetch_track #(
      .FB_DEPTH(FB_DEPTH),
      .FB_W(FB_W),
      .EPOCH_W(EPOCH_W)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .fence_hold(fence_hold),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .ovr_pending(ovr_pending),
      .ovr_ptr(ovr_ptr),
      .ovr_end(ovr_end),
      .ovr_taken(ovr_taken),
      .ovr_target(ovr_target),
      .fq_ptr(fq_ptr),
      .fq_start_pc(fq_start_pc),
      .fq_va_bad(fq_va_bad),
      .fq_end(fq_end),
      .fq_taken(fq_taken),
      .fq_target(fq_target),
      .fq_way_valid(fq_way_valid),
      .fq_way(fq_way),
      .bad_cause(bad_cause),
      .new_alloc(new_alloc),
      .issue_fb(issue_fb),
      .issue_new(issue_new),
      .replay_now(replay_now),
      .if1_advance(if1_advance),
      .if1_kill(if1_kill),
      .if1_slot_reg(if1_slot_reg),
      .if1_epoch_reg(if1_epoch_reg),
      .if1_ptr_reg(if1_ptr_reg),
      .if1_va_reg(if1_va_reg),
      .if1_fault_reg(if1_fault_reg),
      .if1_cause_reg(if1_cause_reg),
      .if1_uc(if1_uc),
      .fb_full(fb_full),
      .fb_candidate(fb_candidate),
      .issue_slot(issue_slot),
      .issue_epoch(issue_epoch),
      .issue_ptr(issue_ptr),
      .issue_va(issue_va),
      .issue_end(issue_end),
      .issue_taken(issue_taken),
      .issue_way_valid(issue_way_valid),
      .issue_way_known(issue_way_known),
      .issue_way(issue_way),
      .issue_inherit(issue_inherit),
      .issue_fault(issue_fault),
      .issue_cause(issue_cause),
      .issue_uc_ok(issue_uc_ok),
      .new_way_valid(new_way_valid),
      .new_way(new_way),
      .new_way_inherit(new_way_inherit),
      .new_protect(new_protect),
      .if2_valid_reg(if2_valid_reg),
      .if2_slot_reg(if2_slot_reg),
      .if2_epoch_reg(if2_epoch_reg),
      .if2_ptr_reg(if2_ptr_reg),
      .if2_va_reg(if2_va_reg),
      .if2_cause_reg(if2_cause_reg),
      .if2_end(if2_end),
      .if2_taken(if2_taken),
      .if2_way_miss(if2_way_miss),
      .if2_hit(if2_hit),
      .deliver(deliver),
      .head_fail(head_fail),
      .way_replay(way_replay),
      .head_wait_miss(head_wait_miss),
      .out_count(out_count),
      .tlb_hit(tlb_hit),
      .tlb_fault(tlb_fault),
      .tlb_cause(tlb_cause),
      .tlb_wait(tlb_wait),
      .tlb_walk_id(tlb_walk_id),
      .wk_done(wk_done),
      .wk_done_id(wk_done_id),
      .wk_done_fault(wk_done_fault),
      .wk_done_cause(wk_done_cause),
      .ic_cmp_hit(ic_cmp_hit),
      .ic_cmp_way(ic_cmp_way),
      .ic_cmp_way_read(ic_cmp_way_read),
      .ic_cmp_reread(ic_cmp_reread),
      .ic_cmp_data(ic_cmp_data),
      .ic_cmp_wait(ic_cmp_wait),
      .ic_cmp_id(ic_cmp_id),
      .ic_fl_valid(ic_fl_valid),
      .ic_fl_id(ic_fl_id),
      .ic_fl_install(ic_fl_install),
      .ic_fl_way(ic_fl_way),
      .ic_fl_error(ic_fl_error),
      .ic_cmp_valid(ic_cmp_valid),
      .reread_ok(reread_ok),
      .reread(reread),
      .ic_hold(ic_hold),
      .uc_busy(uc_busy),
      .uc_wait(uc_wait),
      .uc_behind(uc_behind),
      .if1_after_head(if1_after_head),
      .if1_behind_uc(if1_behind_uc),
      .if1_behind_dangle(if1_behind_dangle),
      .uc_pop(uc_pop),
      .uc_pop_known(uc_pop_known),
      .uc_cmp_dangle(uc_cmp_dangle),
      .uc_take_open(uc_take_open),
      .uc_fail(uc_fail),
      .uc_dangle(uc_dangle),
      .uc_cmp_ok(uc_cmp_ok),
      .uc_if2_va(uc_if2_va),
      .uc_take(uc_take),
      .uc_take_ptr(uc_take_ptr),
      .uc_take_end(uc_take_end),
      .uc_head_skip(uc_head_skip),
      .outq_busy(outq_busy),
      .fp_valid(fp_valid),
      .fp_ready(fp_ready),
      .fp_ptr(fp_ptr),
      .fp_pc(fp_pc),
      .fp_data(fp_data),
      .fp_fault(fp_fault),
      .fp_cause(fp_cause),
      .fp_end(fp_end),
      .fp_taken(fp_taken),
      .fp_target(fp_target),
      .fp_skip(fp_skip),
      .hw_valid(hw_valid),
      .hw_ptr(hw_ptr),
      .hw_way(hw_way)
  );

  // prefetch probes use the lookup and tag port in cycles without a demand read
  wire pf_probe_valid;
  wire [VA_W-1:0] pf_probe_va;
  wire pf_cmp_probe;
  wire ic_pf_room;
  wire ic_ev_pf_issue;
  wire ic_ev_pf_used;
  wire ic_ev_pf_evict;
  wire ic_ev_pf_drop;
  // The lookup address and the free port are decided without the redirect's kill,
  // so a block that a redirect kills in IF1 still holds the port in that cycle. A
  // reread holds the port too, because the icache takes no read beside it.
  wire [VA_W-1:0] tlb_lk_va = if1_icache ? if1_va_reg : pf_probe_va;
  wire pf_port_free = !if1_icache && ic_rd_ready && !reread;
  wire pf_read = pf_probe_valid && pf_port_free && ic_pf_room;
  wire pf_stop = rd_valid || fence_hold;
  wire pf_active = cfg_ctrl[`HF_CTRL_PREFETCH_EN] && !pf_stop;

  hf_prefetch u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cfg_ctrl[`HF_CTRL_PREFETCH_EN]),
      .stop(pf_stop),
      .fq_valid(pf_valid),
      .fq_start_pc(pf_start_pc),
      .fq_ready(pf_ready),
      .port_free(pf_port_free),
      .room(ic_pf_room),
      .lk_hit(tlb_hit),
      .lk_fault(tlb_fault),
      .wk_done(wk_done),
      .probe_valid(pf_probe_valid),
      .probe_va(pf_probe_va),
      .cmp_probe(pf_cmp_probe)
  );

  // a probe compares only a translated page
  wire pf_cmp_valid = pf_cmp_probe && tlb_hit && !tlb_fault;

  // The answer registers load once for each icache block in IF1 and with a probe read, and
  // hold through a reread, whose second compare needs the same tag. A block that a redirect
  // kills may still load, which keeps the late drop off the enable.
  wire tlb_load = if1_answer_load || pf_read;

  hf_itlb u_itlb (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .lk_valid(if1_lookup),
      .lk_load(tlb_load),
      .lk_va(tlb_lk_va),
      .lk_hit(tlb_hit),
      .lk_fault(tlb_fault),
      .lk_cause(tlb_cause),
      .lk_ppn(tlb_ppn),
      .lk_wait(tlb_wait),
      .lk_walk_id(tlb_walk_id),
      .wk_done(wk_done),
      .wk_done_id(wk_done_id),
      .wk_done_fault(wk_done_fault),
      .wk_done_cause(wk_done_cause),
      .flush_valid(tlb_flush_valid),
      .flush_addr_valid(tlb_flush_addr_valid),
      .flush_addr(tlb_flush_addr),
      .flush_asid_valid(tlb_flush_asid_valid),
      .flush_asid(tlb_flush_asid),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(s_ptw_rsp_valid),
      .s_ptw_rsp_id(s_ptw_rsp_id),
      .s_ptw_rsp_status(s_ptw_rsp_status),
      .s_ptw_rsp_level(s_ptw_rsp_level),
      .s_ptw_rsp_pte(s_ptw_rsp_pte),
      .ev_miss(tlb_ev_miss)
  );

  // protected blocks dequeued into the fetch buffer and not yet issued
  always @(posedge clk) begin
    if (!rst_n) begin
      protect_slot_reg <= {FB_DEPTH{1'b0}};
    end else begin
      if (issue_fb) begin
        protect_slot_reg[issue_slot] <= 1'b0;
      end
      if (new_alloc) begin
        protect_slot_reg[fq_ptr[FB_W-1:0]] <= new_protect && !issue_new;
      end
    end
  end

  // Protected IF1 block, loaded and cleared with the IF1 registers of hf_fetch_issue. The
  // register drives rd_protect with no gate after it, because the icache turns the input into
  // rd_ready and fl_valid in the same cycle (a timing exception like cmp_tag).
  always @(posedge clk) begin
    if (!rst_n) begin
      if1_protect_reg <= 1'b0;
    end else if (replay_now) begin
      if1_protect_reg <= 1'b0;
    end else if (issue_fb) begin
      if1_protect_reg <= protect_slot_reg[issue_slot];
    end else if (issue_new) begin
      if1_protect_reg <= new_protect;
    end else if (if1_advance) begin
      if1_protect_reg <= 1'b0;
    end
  end

  hf_icache u_icache (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(ic_rd_valid || (pf_probe_valid && ic_pf_room && !if1_icache)),
      .rd_ready(ic_rd_ready),
      .rd_set(tlb_lk_va[`HF_IC_SET_W+5:6]),
      .rd_half(tlb_lk_va[5:`HF_WIN_OFF_W]),
      .rd_ways(ic_rd_ways),
      .rd_probe(!ic_rd_valid),
      .rd_protect(if1_protect_reg),
      .pf_room(ic_pf_room),
      .cmp_valid(pf_cmp_probe ? pf_cmp_valid && pf_active : ic_cmp_valid),
      .cmp_tag(tlb_ppn),
      .cmp_hit(ic_cmp_hit),
      .cmp_way(ic_cmp_way),
      .cmp_way_read(ic_cmp_way_read),
      .cmp_reread_ok(reread_ok),
      .cmp_reread(ic_cmp_reread),
      .cmp_data(ic_cmp_data),
      .cmp_wait(ic_cmp_wait),
      .cmp_id(ic_cmp_id),
      .ev_miss(ic_ev_miss),
      .fl_valid(ic_fl_valid),
      .fl_id(ic_fl_id),
      .fl_install(ic_fl_install),
      .fl_way(ic_fl_way),
      .fl_error(ic_fl_error),
      .hold(ic_hold),
      .ev_pf_issue(ic_ev_pf_issue),
      .ev_pf_used(ic_ev_pf_used),
      .ev_pf_evict(ic_ev_pf_evict),
      .ev_pf_drop(ic_ev_pf_drop),
      .inv_all(ic_inv_all),
      .nofill_all(ic_nofill_all),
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
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // events
  wire ic_read = ic_rd_valid && ic_rd_ready && !reread;
  reg [`HF_EV_W-1:0] ev;
  reg [`HF_EV_W-1:0] events_reg;

  always @(*) begin
    ev = {`HF_EV_W{1'b0}};
    ev[`HF_EVF_BLOCK] = new_alloc;
    ev[`HF_EVF_IC_ACCESS] = ic_read;
    ev[`HF_EVF_IC_MISS] = ic_ev_miss;
    ev[`HF_EVF_WAY1] = (ic_read && if1_one_way_reg) || reread;
    ev[`HF_EVF_WAY4] = ic_read && !if1_one_way_reg;
    ev[`HF_EVF_TLB_MISS] = tlb_ev_miss;
    ev[`HF_EVF_WAY_REPLAY] = (head_fail && if2_way_miss) || reread;
    ev[`HF_EVF_UC_MISS] = deliver && cfg_ctrl[`HF_CTRL_UC_EN];
    ev[`HF_EVF_PF_ISSUE] = ic_ev_pf_issue;
    ev[`HF_EVF_PF_USED] = ic_ev_pf_used;
    ev[`HF_EVF_PF_EVICT] = ic_ev_pf_evict;
    ev[`HF_EVF_PF_DROP] = ic_ev_pf_drop;
    ev[`HF_EVF_MISS_STALL] = head_wait_miss;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`HF_EV_W{1'b0}};
    end else begin
      events_reg <= ev;
    end
  end

  assign events = events_reg;

  wire unused_ok = &{1'b0, cfg_ctrl, satp[59:0]};

endmodule
