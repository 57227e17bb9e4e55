`include "hf_defs.vh"

module hf_ifu (
    input wire clk,
    input wire rst_n,

    // bits 63:48 repeat bit 47, so only the low bits are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] reset_pc,
    /* verilator lint_on UNUSEDSIGNAL */

    // rename port
    output wire [`HF_DEC_W-1:0] m_uop_valid,
    input wire m_uop_ready,
    output wire [`HF_DEC_W*`HF_UOP_W-1:0] m_uop_data,

    // backend redirect
    input wire s_redirect_valid,
    input wire [`HF_RDK_W-1:0] s_redirect_kind,
    input wire [`HF_FTQ_PTR_W-1:0] s_redirect_ptr,
    input wire [`HF_OFF_W-1:0] s_redirect_offset,
    input wire s_redirect_rvc,
    input wire s_redirect_first,
    input wire [`HF_CFI_W-1:0] s_redirect_cfi,
    input wire s_redirect_taken,
    input wire [63:0] s_redirect_target,

    // backend block commit
    input wire s_commit_valid,
    input wire [`HF_FTQ_PTR_W-1:0] s_commit_ptr,

    // fences
    input wire s_fence_valid,
    output wire s_fence_ready,
    input wire s_fence_kind,
    input wire s_fence_addr_valid,
    // sfence.vma matches on the translated bits 47:12
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] s_fence_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire s_fence_asid_valid,
    input wire [`HF_ASID_W-1:0] s_fence_asid,

    // privilege and translation state
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire context_switch,

    // page-table walker
    output wire m_ptw_req_valid,
    input wire m_ptw_req_ready,
    output wire m_ptw_req_id,
    output wire [`HF_VPN_W-1:0] m_ptw_req_vpn,
    input wire s_ptw_rsp_valid,
    input wire s_ptw_rsp_id,
    input wire [1:0] s_ptw_rsp_status,
    input wire [1:0] s_ptw_rsp_level,
    input wire [63:0] s_ptw_rsp_pte,

    // AXI4 read master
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

    // APB slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam META_W = `HF_BPU_META_W;
  localparam IDX_W = `HF_FTQ_IDX_W;
  localparam DEPTH = `HF_FTQ_DEPTH;

  // ftq allocation (F0)
  wire alloc_valid;
  wire alloc_ready;
  wire [PTR_W-1:0] alloc_ptr;
  wire [VA_W-1:0] alloc_start_pc;
  wire alloc_va_bad;
  wire alloc_va_ovf;
  wire [OFF_W-1:0] alloc_end;
  wire alloc_taken;
  wire [VA_W-1:0] alloc_target;
  wire alloc_way_valid;
  wire [1:0] alloc_way;

  // ftq final prediction (F2)
  wire f2_valid;
  wire f1_live;
  wire [PTR_W-1:0] f1_ptr;
  wire [PTR_W-1:0] f2_ptr;
  wire [OFF_W-1:0] f2_end;
  wire f2_taken;
  wire [VA_W-1:0] f2_target;
  wire [CFI_W-1:0] f2_cfi;
  wire [1:0] f2_hcnt;
  wire [1:0] f2_hbits;
  wire [SLOTS-1:0] f2_slot_valid;
  wire [SLOTS*OFF_W-1:0] f2_slot_off;
  wire [SLOTS*CFI_W-1:0] f2_slot_cfi;
  wire [META_W-1:0] f2_meta;

  // redirect broadcast
  wire rd_valid;
  wire rd_all;
  wire rd_keep;
  wire rd_flush_self;
  wire [PTR_W-1:0] rd_ptr;
  wire [OFF_W-1:0] rd_end;
  wire rd_taken;
  wire [VA_W-1:0] rd_target;
  wire [CFI_W-1:0] rd_cfi;
  wire [1:0] rd_hcnt;
  wire [1:0] rd_hbits;
  wire rd_mispred;
  wire rd_exit_next;

  // fetch and decode drop on a redirect
  wire drop_valid;
  wire drop_all;
  wire drop_keep;
  wire drop_self;
  wire [PTR_W-1:0] drop_ptr;
  wire ovr_pending;
  wire ovr_shape;
  wire [PTR_W-1:0] ovr_ptr;
  wire [OFF_W-1:0] ovr_end;
  wire ovr_taken;
  wire [VA_W-1:0] ovr_target;
  wire cm_hold_valid;
  wire [PTR_W-1:0] cm_hold_ptr;

  // ftq lookups for redirect repair
  wire [PTR_W-1:0] lk_ptr;
  wire lk_final;
  wire [VA_W-1:0] lk_start_pc;
  wire [SLOTS-1:0] lk_slot_valid;
  wire [SLOTS*OFF_W-1:0] lk_slot_off;
  wire [SLOTS*CFI_W-1:0] lk_slot_cfi;
  wire [PTR_W-1:0] bl_ptr;
  wire [VA_W-1:0] bl_start_pc;
  wire [SLOTS-1:0] bl_slot_valid;
  wire [SLOTS*OFF_W-1:0] bl_slot_off;
  wire [SLOTS*CFI_W-1:0] bl_slot_cfi;
  wire bl_next_alloc;

  // ftq commit side
  wire cm_valid;
  wire [PTR_W-1:0] cm_ptr;
  wire [1:0] cm_hcnt;
  wire [1:0] cm_hbits;
  wire cm_taken;
  wire [CFI_W-1:0] cm_cfi;
  wire [VA_W-1:0] cm_exit_pc;
  wire [VA_W-1:0] cm_ret_addr;
  // kept on the ftq port for a later corrector; nothing reads it yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire cm_mispred;
  /* verilator lint_on UNUSEDSIGNAL */

  // ftq training
  wire tr_valid;
  wire tr_ready;
  wire [PTR_W-1:0] tr_ptr;
  wire [VA_W-1:0] tr_start_pc;
  wire [OFF_W-1:0] tr_end;
  wire tr_taken;
  wire [VA_W-1:0] tr_target;
  wire [CFI_W-1:0] tr_cfi;
  wire tr_mispred;
  wire [SLOTS-1:0] tr_slot_valid;
  wire [SLOTS*OFF_W-1:0] tr_slot_off;
  wire [SLOTS*CFI_W-1:0] tr_slot_cfi;
  wire [SLOTS-1:0] tr_pd_valid;
  wire [SLOTS*OFF_W-1:0] tr_pd_off;
  wire [SLOTS*CFI_W-1:0] tr_pd_cfi;
  wire [SLOTS-1:0] tr_pd_rvc;
  wire [SLOTS*VA_W-1:0] tr_pd_target;
  wire tr_way_valid;
  wire [1:0] tr_way;
  wire tr_next_way_valid;
  wire [1:0] tr_next_way;
  wire [META_W-1:0] tr_meta;

  // fetch queue head
  wire fq_valid;
  wire fq_ready;
  wire [PTR_W-1:0] fq_ptr;
  wire [VA_W-1:0] fq_start_pc;
  wire fq_va_bad;
  wire [OFF_W-1:0] fq_end;
  wire fq_taken;
  wire [VA_W-1:0] fq_target;
  wire fq_way_valid;
  wire pf_valid;
  wire [VA_W-1:0] pf_start_pc;
  wire pf_ready;
  wire [1:0] fq_way;
  wire fq_final;
  wire fq_in_f2;
  wire ftq_rd_ahead;

  // final block end reads
  wire [PTR_W-1:0] pe_ptr;
  wire pe_final;
  wire [OFF_W-1:0] pe_end;
  wire pe_taken;
  wire [VA_W-1:0] pe_target;
  wire [CFI_W-1:0] pe_cfi;
  wire pe_va_bad;
  wire [`HF_FTQ_DEPTH-1:0] ftq_va_ovf;
  // decode takes the final end with each block from predecode, so this read is unused
  wire [PTR_W-1:0] de_ptr = {PTR_W{1'b0}};
  wire de_final;
  wire [OFF_W-1:0] de_end;
  wire de_taken;
  wire [VA_W-1:0] de_target;
  wire [CFI_W-1:0] de_cfi;
  wire unused_decode_read = ^{de_final, de_end, de_taken, de_target, de_cfi};

  // micro-op cache path
  wire fp_skip;
  wire [VA_W-1:0] uc_lk_va;
  wire [OFF_W-1:0] uc_lk_end;
  wire uc_lk_taken;
  wire [VA_W-1:0] uc_lk_target;
  wire [PTR_W-1:0] uc_lk_ptr;
  wire uc_lk_issue;
  wire uc_lk_issue_lb;
  wire uc_lk_convert;
  wire uc_lk_rejoin;
  wire uc_lk_keep;
  wire uc_lk_drop;
  wire uc_lk_hit;
  wire uc_lk_start;
  wire [OFF_W-1:0] uc_lk_rec_end;
  wire uc_lk_rec_taken;
  wire [VA_W-1:0] uc_lk_rec_target;
  wire [`HF_UC_WAY_W-1:0] uc_lk_way;
  wire uc_lk_pair;
  wire [`HF_UC_WAY_W-1:0] uc_lk_pair_way;
  wire uc_supply;
  wire uc_rd_valid;
  wire [`HF_UC_SET_W-1:0] uc_rd_set;
  wire [`HF_UC_WAY_W-1:0] uc_rd_way;
  wire uc_rd_pair;
  wire [`HF_UC_WAY_W-1:0] uc_rd_pair_way;
  wire [VA_W-1:0] uc_if2_va;
  wire uc_cmp_ok;
  wire uc_take;
  wire [PTR_W-1:0] uc_take_ptr;
  wire [OFF_W-1:0] uc_take_end;
  wire uc_head_skip;
  wire outq_busy;
  wire pdec_busy;
  wire pdec_wait;
  wire pdec_hold_valid;
  wire [PTR_W-1:0] pdec_hold_ptr;
  wire uc_busy;
  wire uc_wait;
  wire uc_pop;
  wire uc_pop_known;
  wire uc_cmp_dangle;
  wire uc_take_open;
  wire uc_fail;
  wire uc_dangle;
  wire [PTR_W-1:0] ue_ptr;
  wire ue_final;
  wire [OFF_W-1:0] ue_end;
  wire ue_taken;
  wire [VA_W-1:0] ue_target;
  wire [CFI_W-1:0] ue_cfi;
  wire un_final;
  wire [OFF_W-1:0] un_end;
  wire un_taken;
  wire [VA_W-1:0] un_target;
  wire [CFI_W-1:0] un_cfi;
  wire uc_straddle_valid;
  wire [PTR_W-1:0] uc_straddle_ptr;
  wire [CFI_W-1:0] uc_straddle_cfi;
  wire [VA_W-1:0] uc_straddle_target;
  wire sw_valid;
  wire [PTR_W-1:0] sw_ptr;
  wire [`HF_UC_CNT_W-1:0] uc_delivered;
  wire [3:0] dec_delivered;

  // branch positions from predecode or from a micro-op cache line, never in one cycle
  wire pd_pw_valid;
  wire [PTR_W-1:0] pd_pw_ptr;
  wire [SLOTS-1:0] pd_pw_slot_valid;
  wire [SLOTS*OFF_W-1:0] pd_pw_slot_off;
  wire [SLOTS*CFI_W-1:0] pd_pw_slot_cfi;
  wire [SLOTS-1:0] pd_pw_slot_rvc;
  wire [SLOTS*VA_W-1:0] pd_pw_slot_target;
  wire uw_valid;
  wire [PTR_W-1:0] uw_ptr;
  wire [SLOTS-1:0] uw_slot_valid;
  wire [SLOTS*OFF_W-1:0] uw_slot_off;
  wire [SLOTS*CFI_W-1:0] uw_slot_cfi;
  wire [SLOTS-1:0] uw_slot_rvc;
  wire [SLOTS*VA_W-1:0] uw_slot_target;

  // predecode write-back
  wire pw_valid;
  wire [PTR_W-1:0] pw_ptr;
  wire [SLOTS-1:0] pw_slot_valid;
  wire [SLOTS*OFF_W-1:0] pw_slot_off;
  wire [SLOTS*CFI_W-1:0] pw_slot_cfi;
  wire [SLOTS-1:0] pw_slot_rvc;
  wire [SLOTS*VA_W-1:0] pw_slot_target;

  assign pw_ptr = uw_valid ? uw_ptr : pd_pw_ptr;
  assign pw_slot_valid = uw_valid ? uw_slot_valid : pd_pw_slot_valid;
  assign pw_slot_off = uw_valid ? uw_slot_off : pd_pw_slot_off;
  assign pw_slot_cfi = uw_valid ? uw_slot_cfi : pd_pw_slot_cfi;
  assign pw_slot_rvc = uw_valid ? uw_slot_rvc : pd_pw_slot_rvc;
  assign pw_slot_target = uw_valid ? uw_slot_target : pd_pw_slot_target;

  wire hw_valid;
  wire [PTR_W-1:0] hw_ptr;
  wire [1:0] hw_way;
  wire fetch_hw_valid;

  // Write-backs that come after their block's commit are dropped. Only a block that holds no
  // micro-op after a straddling transfer can be committed before predecode or the delivery
  // stage has written it back, and its one transfer is already in its entry from the straddle
  // write. Such a write would land on an entry waiting for training, or on a later block.
  `include "hf_ftq_lap.vh"

  wire [IDX_W:0] commit_distance = lap_distance(cm_ptr, tr_ptr);
  wire [IDX_W:0] pw_distance = lap_distance(pw_ptr, tr_ptr);
  wire [IDX_W:0] hw_distance = lap_distance(hw_ptr, tr_ptr);
  wire pw_open = pw_distance < DEPTH[IDX_W:0] && (pw_distance > commit_distance ||
      (pw_distance == commit_distance && !cm_valid));
  wire hw_open = hw_distance < DEPTH[IDX_W:0] && (hw_distance > commit_distance ||
      (hw_distance == commit_distance && !cm_valid));

  assign pw_valid = (pd_pw_valid || uw_valid) && pw_open;
  assign hw_valid = fetch_hw_valid && hw_open;

  // early redirect
  wire pd_er_valid;
  wire [PTR_W-1:0] pd_er_ptr;
  wire [OFF_W-1:0] pd_er_end;
  wire pd_er_taken;
  wire [VA_W-1:0] pd_er_target;
  wire [CFI_W-1:0] pd_er_cfi;
  wire uc_er_valid;
  wire [PTR_W-1:0] uc_er_ptr;
  wire [OFF_W-1:0] uc_er_end;
  wire uc_er_taken;
  wire [VA_W-1:0] uc_er_target;
  wire [CFI_W-1:0] uc_er_cfi;
  wire er_valid;
  wire [PTR_W-1:0] er_ptr;
  wire [OFF_W-1:0] er_end;
  wire er_taken;
  wire [VA_W-1:0] er_target;
  wire [CFI_W-1:0] er_cfi;

  // predecode and the delivery stage never raise one in the same cycle
  assign er_valid = pd_er_valid || uc_er_valid;
  assign er_ptr = uc_er_valid ? uc_er_ptr : pd_er_ptr;
  assign er_end = uc_er_valid ? uc_er_end : pd_er_end;
  assign er_taken = uc_er_valid ? uc_er_taken : pd_er_taken;
  assign er_target = uc_er_valid ? uc_er_target : pd_er_target;
  assign er_cfi = uc_er_valid ? uc_er_cfi : pd_er_cfi;

  // fetch to predecode
  wire fp_valid;
  wire fp_ready;
  wire [PTR_W-1:0] fp_ptr;
  wire [VA_W-1:0] fp_pc;
  wire [`HF_WIN_BYTES*8-1:0] fp_data;
  wire fp_fault;
  wire [`HF_XC_W-1:0] fp_cause;
  wire [OFF_W-1:0] fp_end;
  wire fp_taken;
  wire [VA_W-1:0] fp_target;

  // predecode to decode
  wire pd_valid;
  wire pd_ready;
  wire [PTR_W-1:0] pd_ptr;
  wire [VA_W-1:0] pd_pc;
  wire [`HF_PARCELS-1:0] pd_start;
  wire [`HF_PARCELS*OFF_W-1:0] pd_rank;
  wire [`HF_PARCELS*`HF_INSN_W-1:0] pd_insn;
  wire [`HF_PARCELS-1:0] pd_fault;
  wire [`HF_PARCELS*`HF_XC_W-1:0] pd_cause;
  wire [`HF_PARCELS-1:0] pd_tval_next;
  wire pd_straddle_taken;
  wire [OFF_W-1:0] pd_end;
  wire pd_taken;

  // control
  wire fence_hold;
  wire ic_inv_all;
  wire ic_nofill_all;
  wire tlb_flush_valid;
  wire tlb_flush_addr_valid;
  wire [VA_W-1:0] tlb_flush_addr;
  wire tlb_flush_asid_valid;
  wire [`HF_ASID_W-1:0] tlb_flush_asid;
  wire uc_inv_all;
  wire pred_flush_req;
  wire pred_flush_cmd;
  wire pred_flush_busy;
  wire bpu_init_busy;
  wire [31:0] cfg_ctrl;

  // events
  wire [`HF_EV_W-1:0] events_bpu;
  wire [`HF_EV_W-1:0] events_ftq;
  wire [`HF_EV_W-1:0] events_fetch;
  wire [`HF_EV_W-1:0] events_dec;

  hf_bpu u_bpu (
      .clk(clk),
      .rst_n(rst_n),
      .reset_pc(reset_pc),
      .priv(priv),
      .satp(satp),
      .be_rd_valid(s_redirect_valid),
      .be_rd_kind(s_redirect_kind),
      .be_rd_ptr(s_redirect_ptr),
      .be_rd_offset(s_redirect_offset),
      .be_rd_rvc(s_redirect_rvc),
      .be_rd_first(s_redirect_first),
      .be_rd_cfi(s_redirect_cfi),
      .be_rd_taken(s_redirect_taken),
      .be_rd_target(s_redirect_target),
      .er_valid(er_valid),
      .er_ptr(er_ptr),
      .er_end(er_end),
      .er_taken(er_taken),
      .er_target(er_target),
      .er_cfi(er_cfi),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_ptr(alloc_ptr),
      .alloc_start_pc(alloc_start_pc),
      .alloc_va_bad(alloc_va_bad),
      .alloc_va_ovf(alloc_va_ovf),
      .alloc_end(alloc_end),
      .alloc_taken(alloc_taken),
      .alloc_target(alloc_target),
      .alloc_way_valid(alloc_way_valid),
      .alloc_way(alloc_way),
      .f2_valid(f2_valid),
      .f1_live(f1_live),
      .f1_ptr(f1_ptr),
      .f2_ptr(f2_ptr),
      .f2_end(f2_end),
      .f2_taken(f2_taken),
      .f2_target(f2_target),
      .f2_cfi(f2_cfi),
      .f2_hcnt(f2_hcnt),
      .f2_hbits(f2_hbits),
      .f2_slot_valid(f2_slot_valid),
      .f2_slot_off(f2_slot_off),
      .f2_slot_cfi(f2_slot_cfi),
      .f2_meta(f2_meta),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .rd_end(rd_end),
      .rd_taken(rd_taken),
      .rd_target(rd_target),
      .rd_cfi(rd_cfi),
      .rd_hcnt(rd_hcnt),
      .rd_hbits(rd_hbits),
      .rd_mispred(rd_mispred),
      .rd_exit_next(rd_exit_next),
      .drop_valid(drop_valid),
      .drop_all(drop_all),
      .drop_keep(drop_keep),
      .drop_self(drop_self),
      .drop_ptr(drop_ptr),
      .ovr_pending(ovr_pending),
      .ovr_shape(ovr_shape),
      .ovr_ptr(ovr_ptr),
      .ovr_end(ovr_end),
      .ovr_taken(ovr_taken),
      .ovr_target(ovr_target),
      .cm_hold_valid(cm_hold_valid),
      .cm_hold_ptr(cm_hold_ptr),
      .lk_ptr(lk_ptr),
      .lk_final(lk_final),
      .lk_start_pc(lk_start_pc),
      .lk_slot_valid(lk_slot_valid),
      .lk_slot_off(lk_slot_off),
      .lk_slot_cfi(lk_slot_cfi),
      .bl_ptr(bl_ptr),
      .bl_start_pc(bl_start_pc),
      .bl_slot_valid(bl_slot_valid),
      .bl_slot_off(bl_slot_off),
      .bl_slot_cfi(bl_slot_cfi),
      .bl_next_alloc(bl_next_alloc),
      .cm_valid(cm_valid),
      .cm_ptr(cm_ptr),
      .cm_hcnt(cm_hcnt),
      .cm_hbits(cm_hbits),
      .cm_taken(cm_taken),
      .cm_cfi(cm_cfi),
      .cm_exit_pc(cm_exit_pc),
      .cm_ret_addr(cm_ret_addr),
      .tr_valid(tr_valid),
      .tr_ready(tr_ready),
      .tr_ptr(tr_ptr),
      .tr_start_pc(tr_start_pc),
      .tr_end(tr_end),
      .tr_taken(tr_taken),
      .tr_target(tr_target),
      .tr_cfi(tr_cfi),
      .tr_mispred(tr_mispred),
      .tr_slot_valid(tr_slot_valid),
      .tr_slot_off(tr_slot_off),
      .tr_slot_cfi(tr_slot_cfi),
      .tr_pd_valid(tr_pd_valid),
      .tr_pd_off(tr_pd_off),
      .tr_pd_cfi(tr_pd_cfi),
      .tr_pd_rvc(tr_pd_rvc),
      .tr_pd_target(tr_pd_target),
      .tr_way_valid(tr_way_valid),
      .tr_way(tr_way),
      .tr_next_way_valid(tr_next_way_valid),
      .tr_next_way(tr_next_way),
      .tr_meta(tr_meta),
      .pred_flush_cmd(pred_flush_cmd),
      .context_switch(context_switch),
      .pred_flush_busy(pred_flush_busy),
      .init_busy(bpu_init_busy),
      .cfg_ctrl(cfg_ctrl),
      .events(events_bpu)
  );

  hf_ftq u_ftq (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_ptr(alloc_ptr),
      .alloc_start_pc(alloc_start_pc),
      .alloc_va_bad(alloc_va_bad),
      .alloc_va_ovf(alloc_va_ovf),
      .alloc_end(alloc_end),
      .alloc_taken(alloc_taken),
      .alloc_target(alloc_target),
      .alloc_way_valid(alloc_way_valid),
      .alloc_way(alloc_way),
      .f2_valid(f2_valid),
      .f1_live(f1_live),
      .f1_ptr(f1_ptr),
      .f2_ptr(f2_ptr),
      .f2_end(f2_end),
      .f2_taken(f2_taken),
      .f2_target(f2_target),
      .f2_cfi(f2_cfi),
      .f2_hcnt(f2_hcnt),
      .f2_hbits(f2_hbits),
      .f2_slot_valid(f2_slot_valid),
      .f2_slot_off(f2_slot_off),
      .f2_slot_cfi(f2_slot_cfi),
      .f2_meta(f2_meta),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .rd_end(rd_end),
      .rd_taken(rd_taken),
      .rd_target(rd_target),
      .rd_cfi(rd_cfi),
      .rd_hcnt(rd_hcnt),
      .rd_hbits(rd_hbits),
      .rd_mispred(rd_mispred),
      .rd_exit_next(rd_exit_next),
      .lk_ptr(lk_ptr),
      .lk_final(lk_final),
      .lk_start_pc(lk_start_pc),
      .lk_slot_valid(lk_slot_valid),
      .lk_slot_off(lk_slot_off),
      .lk_slot_cfi(lk_slot_cfi),
      .bl_ptr(bl_ptr),
      .bl_start_pc(bl_start_pc),
      .bl_slot_valid(bl_slot_valid),
      .bl_slot_off(bl_slot_off),
      .bl_slot_cfi(bl_slot_cfi),
      .bl_next_alloc(bl_next_alloc),
      .cm_hold_valid(cm_hold_valid),
      .cm_hold_ptr(cm_hold_ptr),
      .fq_valid(fq_valid),
      .fq_ready(fq_ready),
      .fq_ptr(fq_ptr),
      .fq_start_pc(fq_start_pc),
      .fq_va_bad(fq_va_bad),
      .fq_end(fq_end),
      .fq_taken(fq_taken),
      .fq_target(fq_target),
      .fq_way_valid(fq_way_valid),
      .fq_way(fq_way),
      .fq_final(fq_final),
      .fq_in_f2(fq_in_f2),
      .rd_ahead(ftq_rd_ahead),
      .pf_valid(pf_valid),
      .pf_start_pc(pf_start_pc),
      .pf_ready(pf_ready),
      .pe_ptr(pe_ptr),
      .pe_final(pe_final),
      .pe_end(pe_end),
      .pe_taken(pe_taken),
      .pe_target(pe_target),
      .pe_cfi(pe_cfi),
      .pe_va_bad(pe_va_bad),
      .va_ovf(ftq_va_ovf),
      .de_ptr(de_ptr),
      .de_final(de_final),
      .de_end(de_end),
      .de_taken(de_taken),
      .de_target(de_target),
      .de_cfi(de_cfi),
      .ue_ptr(ue_ptr),
      .ue_final(ue_final),
      .ue_end(ue_end),
      .ue_taken(ue_taken),
      .ue_target(ue_target),
      .ue_cfi(ue_cfi),
      .un_final(un_final),
      .un_end(un_end),
      .un_taken(un_taken),
      .un_target(un_target),
      .un_cfi(un_cfi),
      .pw_valid(pw_valid),
      .pw_ptr(pw_ptr),
      .pw_slot_valid(pw_slot_valid),
      .pw_slot_off(pw_slot_off),
      .pw_slot_cfi(pw_slot_cfi),
      .pw_slot_rvc(pw_slot_rvc),
      .pw_slot_target(pw_slot_target),
      .sw_valid(sw_valid),
      .sw_ptr(sw_ptr),
      .sw_cfi(uc_straddle_cfi),
      .sw_target(uc_straddle_target),
      .hw_valid(hw_valid),
      .hw_ptr(hw_ptr),
      .hw_way(hw_way),
      .be_rd_valid(s_redirect_valid),
      .be_commit_valid(s_commit_valid),
      .be_commit_ptr(s_commit_ptr),
      .cm_valid(cm_valid),
      .cm_ptr(cm_ptr),
      .cm_hcnt(cm_hcnt),
      .cm_hbits(cm_hbits),
      .cm_taken(cm_taken),
      .cm_cfi(cm_cfi),
      .cm_exit_pc(cm_exit_pc),
      .cm_ret_addr(cm_ret_addr),
      .cm_mispred(cm_mispred),
      .tr_valid(tr_valid),
      .tr_ready(tr_ready),
      .tr_ptr(tr_ptr),
      .tr_start_pc(tr_start_pc),
      .tr_end(tr_end),
      .tr_taken(tr_taken),
      .tr_target(tr_target),
      .tr_cfi(tr_cfi),
      .tr_mispred(tr_mispred),
      .tr_slot_valid(tr_slot_valid),
      .tr_slot_off(tr_slot_off),
      .tr_slot_cfi(tr_slot_cfi),
      .tr_pd_valid(tr_pd_valid),
      .tr_pd_off(tr_pd_off),
      .tr_pd_cfi(tr_pd_cfi),
      .tr_pd_rvc(tr_pd_rvc),
      .tr_pd_target(tr_pd_target),
      .tr_way_valid(tr_way_valid),
      .tr_way(tr_way),
      .tr_next_way_valid(tr_next_way_valid),
      .tr_next_way(tr_next_way),
      .tr_meta(tr_meta),
      .pred_flush(pred_flush_busy),
      .events(events_ftq)
  );

  hf_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .fq_valid(fq_valid),
      .fq_ready(fq_ready),
      .fq_ptr(fq_ptr),
      .fq_start_pc(fq_start_pc),
      .fq_va_bad(fq_va_bad),
      .fq_end(fq_end),
      .fq_taken(fq_taken),
      .fq_target(fq_target),
      .fq_way_valid(fq_way_valid),
      .fq_way(fq_way),
      .fq_final(fq_final),
      .fq_in_f2(fq_in_f2),
      .pf_valid(pf_valid),
      .pf_start_pc(pf_start_pc),
      .pf_ready(pf_ready),
      .rd_valid(drop_valid),
      .rd_all(drop_all),
      .rd_keep(drop_keep),
      .rd_flush_self(drop_self),
      .rd_ptr(drop_ptr),
      .ovr_pending(ovr_pending),
      .ovr_shape(ovr_shape),
      .ovr_ptr(ovr_ptr),
      .ovr_end(ovr_end),
      .ovr_taken(ovr_taken),
      .ovr_target(ovr_target),
      .hw_valid(fetch_hw_valid),
      .hw_ptr(hw_ptr),
      .hw_way(hw_way),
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
      .uc_lk_hit(uc_lk_hit),
      .uc_lk_start(uc_lk_start),
      .uc_lk_rec_end(uc_lk_rec_end),
      .uc_lk_rec_taken(uc_lk_rec_taken),
      .uc_lk_rec_target(uc_lk_rec_target),
      .uc_lk_way(uc_lk_way),
      .uc_lk_pair(uc_lk_pair),
      .uc_lk_pair_way(uc_lk_pair_way),
      .uc_supply(uc_supply),
      .uc_rd_valid(uc_rd_valid),
      .uc_rd_set(uc_rd_set),
      .uc_rd_way(uc_rd_way),
      .uc_rd_pair(uc_rd_pair),
      .uc_rd_pair_way(uc_rd_pair_way),
      .uc_if2_va(uc_if2_va),
      .uc_cmp_ok(uc_cmp_ok),
      .uc_cmp_dangle(uc_cmp_dangle),
      .uc_take(uc_take),
      .uc_take_ptr(uc_take_ptr),
      .uc_take_end(uc_take_end),
      .uc_head_skip(uc_head_skip),
      .outq_busy(outq_busy),
      .uc_busy(uc_busy),
      .uc_wait(uc_wait),
      .uc_pop(uc_pop),
      .uc_pop_known(uc_pop_known),
      .uc_take_open(uc_take_open),
      .uc_fail(uc_fail),
      .uc_dangle(uc_dangle),
      .fence_hold(fence_hold),
      .ic_inv_all(ic_inv_all),
      .ic_nofill_all(ic_nofill_all),
      .tlb_flush_valid(tlb_flush_valid),
      .tlb_flush_addr_valid(tlb_flush_addr_valid),
      .tlb_flush_addr(tlb_flush_addr),
      .tlb_flush_asid_valid(tlb_flush_asid_valid),
      .tlb_flush_asid(tlb_flush_asid),
      .cfg_ctrl(cfg_ctrl),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(s_ptw_rsp_valid),
      .s_ptw_rsp_id(s_ptw_rsp_id),
      .s_ptw_rsp_status(s_ptw_rsp_status),
      .s_ptw_rsp_level(s_ptw_rsp_level),
      .s_ptw_rsp_pte(s_ptw_rsp_pte),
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
      .m_axi_rlast(m_axi_rlast),
      .events(events_fetch)
  );

  hf_pdec u_pdec (
      .clk(clk),
      .rst_n(rst_n),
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
      .uc_straddle_valid(uc_straddle_valid),
      .uc_straddle_ptr(uc_straddle_ptr),
      .uc_straddle_cfi(uc_straddle_cfi),
      .uc_straddle_target(uc_straddle_target),
      .rd_valid(drop_valid),
      .rd_all(drop_all),
      .rd_keep(drop_keep),
      .rd_flush_self(drop_self),
      .rd_ptr(drop_ptr),
      .fence_hold(fence_hold),
      .pe_ptr(pe_ptr),
      .pe_final(pe_final),
      .pe_end(pe_end),
      .pe_taken(pe_taken),
      .pe_target(pe_target),
      .pe_cfi(pe_cfi),
      .pe_va_bad(pe_va_bad),
      .er_valid(pd_er_valid),
      .er_ptr(pd_er_ptr),
      .er_end(pd_er_end),
      .er_taken(pd_er_taken),
      .er_target(pd_er_target),
      .er_cfi(pd_er_cfi),
      .pw_valid(pd_pw_valid),
      .pw_ptr(pd_pw_ptr),
      .pw_slot_valid(pd_pw_slot_valid),
      .pw_slot_off(pd_pw_slot_off),
      .pw_slot_cfi(pd_pw_slot_cfi),
      .pw_slot_rvc(pd_pw_slot_rvc),
      .pw_slot_target(pd_pw_slot_target),
      .pd_valid(pd_valid),
      .pd_ready(pd_ready),
      .pd_ptr(pd_ptr),
      .pd_pc(pd_pc),
      .pd_start(pd_start),
      .pd_rank(pd_rank),
      .pd_insn(pd_insn),
      .pd_fault(pd_fault),
      .pd_cause(pd_cause),
      .pd_tval_next(pd_tval_next),
      .pd_straddle_taken(pd_straddle_taken),
      .pd_end(pd_end),
      .pd_taken(pd_taken),
      .busy(pdec_busy),
      .straddle_wait(pdec_wait),
      .hold_valid(pdec_hold_valid),
      .hold_ptr(pdec_hold_ptr)
  );

  hf_uopc u_uopc (
      .clk(clk),
      .rst_n(rst_n),
      .pd_valid(pd_valid),
      .pd_ready(pd_ready),
      .pd_ptr(pd_ptr),
      .pd_pc(pd_pc),
      .pd_start(pd_start),
      .pd_rank(pd_rank),
      .pd_insn(pd_insn),
      .pd_fault(pd_fault),
      .pd_cause(pd_cause),
      .pd_tval_next(pd_tval_next),
      .pd_straddle_taken(pd_straddle_taken),
      .pd_end(pd_end),
      .pd_taken(pd_taken),
      .ftq_va_ovf(ftq_va_ovf),
      .rd_valid(drop_valid),
      .rd_all(drop_all),
      .rd_keep(drop_keep),
      .rd_flush_self(drop_self),
      .rd_ptr(drop_ptr),
      .lb_rd_ahead(ftq_rd_ahead),
      .bp_rd_valid(rd_valid),
      .bp_rd_all(rd_all),
      .bp_rd_keep(rd_keep),
      .bp_rd_flush_self(rd_flush_self),
      .bp_rd_ptr(rd_ptr),
      .bp_rd_mispred(rd_mispred),
      .fence_hold(fence_hold),
      .uc_inv_all(uc_inv_all),
      .priv(priv),
      .satp(satp),
      .cfg_ctrl(cfg_ctrl),
      .uc_lk_va(uc_lk_va),
      .uc_lk_end(uc_lk_end),
      .uc_lk_taken(uc_lk_taken),
      .uc_lk_target(uc_lk_target),
      .uc_lk_ptr(uc_lk_ptr),
      .uc_lk_issue(uc_lk_issue),
      .uc_lk_issue_lb(uc_lk_issue_lb),
      .uc_lk_convert(uc_lk_convert),
      .uc_lk_rejoin(uc_lk_rejoin),
      .uc_lk_convert_target(ovr_target),
      .uc_lk_keep(uc_lk_keep),
      .uc_lk_drop(uc_lk_drop),
      .pred_flush(pred_flush_req),
      .be_rd_valid(s_redirect_valid),
      .be_rd_kind(s_redirect_kind),
      .be_rd_ptr(s_redirect_ptr),
      .be_rd_offset(s_redirect_offset),
      .be_commit_valid(s_commit_valid),
      .be_commit_ptr(s_commit_ptr),
      .uc_lk_hit(uc_lk_hit),
      .uc_lk_start(uc_lk_start),
      .uc_lk_rec_end(uc_lk_rec_end),
      .uc_lk_rec_taken(uc_lk_rec_taken),
      .uc_lk_rec_target(uc_lk_rec_target),
      .uc_lk_way(uc_lk_way),
      .uc_lk_pair(uc_lk_pair),
      .uc_lk_pair_way(uc_lk_pair_way),
      .uc_supply(uc_supply),
      .uc_rd_valid(uc_rd_valid),
      .uc_rd_set(uc_rd_set),
      .uc_rd_way(uc_rd_way),
      .uc_rd_pair(uc_rd_pair),
      .uc_rd_pair_way(uc_rd_pair_way),
      .uc_if2_va(uc_if2_va),
      .uc_cmp_ok(uc_cmp_ok),
      .uc_cmp_dangle(uc_cmp_dangle),
      .uc_take(uc_take),
      .uc_take_ptr(uc_take_ptr),
      .uc_take_end(uc_take_end),
      .uc_head_skip(uc_head_skip),
      .outq_busy(outq_busy),
      .pdec_busy(pdec_busy),
      .pdec_wait(pdec_wait),
      .pdec_hold_valid(pdec_hold_valid),
      .pdec_hold_ptr(pdec_hold_ptr),
      .uc_busy(uc_busy),
      .uc_wait(uc_wait),
      .uc_pop(uc_pop),
      .uc_pop_known(uc_pop_known),
      .uc_take_open(uc_take_open),
      .uc_fail(uc_fail),
      .uc_dangle(uc_dangle),
      .uc_straddle_valid(uc_straddle_valid),
      .uc_straddle_ptr(uc_straddle_ptr),
      .uc_straddle_cfi(uc_straddle_cfi),
      .uc_straddle_target(uc_straddle_target),
      .sw_valid(sw_valid),
      .sw_ptr(sw_ptr),
      .uc_er_valid(uc_er_valid),
      .uc_er_ptr(uc_er_ptr),
      .uc_er_end(uc_er_end),
      .uc_er_taken(uc_er_taken),
      .uc_er_target(uc_er_target),
      .uc_er_cfi(uc_er_cfi),
      .ue_ptr(ue_ptr),
      .ue_final(ue_final),
      .ue_end(ue_end),
      .ue_taken(ue_taken),
      .ue_target(ue_target),
      .ue_cfi(ue_cfi),
      .un_final(un_final),
      .un_end(un_end),
      .un_taken(un_taken),
      .un_target(un_target),
      .un_cfi(un_cfi),
      .f2_valid(f2_valid),
      .f2_ptr(f2_ptr),
      .f2_end(f2_end),
      .f2_taken(f2_taken),
      .f2_target(f2_target),
      .f2_cfi(f2_cfi),
      .uw_valid(uw_valid),
      .uw_ptr(uw_ptr),
      .uw_slot_valid(uw_slot_valid),
      .uw_slot_off(uw_slot_off),
      .uw_slot_cfi(uw_slot_cfi),
      .uw_slot_rvc(uw_slot_rvc),
      .uw_slot_target(uw_slot_target),
      .uc_delivered(uc_delivered),
      .dec_delivered(dec_delivered),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(m_uop_ready),
      .m_uop_data(m_uop_data),
      .events(events_dec)
  );

  hf_ctl u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .s_fence_valid(s_fence_valid),
      .s_fence_ready(s_fence_ready),
      .s_fence_kind(s_fence_kind),
      .s_fence_addr_valid(s_fence_addr_valid),
      .s_fence_addr(s_fence_addr[VA_W-1:0]),
      .s_fence_asid_valid(s_fence_asid_valid),
      .s_fence_asid(s_fence_asid),
      .be_rd_valid(s_redirect_valid),
      .context_switch(context_switch),
      .fence_hold(fence_hold),
      .ic_inv_all(ic_inv_all),
      .ic_nofill_all(ic_nofill_all),
      .tlb_flush_valid(tlb_flush_valid),
      .tlb_flush_addr_valid(tlb_flush_addr_valid),
      .tlb_flush_addr(tlb_flush_addr),
      .tlb_flush_asid_valid(tlb_flush_asid_valid),
      .tlb_flush_asid(tlb_flush_asid),
      .uc_inv_all(uc_inv_all),
      .pred_flush_req(pred_flush_req),
      .pred_flush_cmd(pred_flush_cmd),
      .pred_flush_busy(pred_flush_busy),
      .init_busy(bpu_init_busy),
      .cfg_ctrl(cfg_ctrl),
      .events_bpu(events_bpu),
      .events_ftq(events_ftq),
      .events_fetch(events_fetch),
      .events_dec(events_dec),
      .uc_delivered(uc_delivered),
      .dec_delivered(dec_delivered)
  );

endmodule
