`include "hf_defs.vh"

module hf_bpu (
    input wire clk,
    input wire rst_n,
    input wire [63:0] reset_pc,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire be_rd_valid,
    input wire [`HF_RDK_W-1:0] be_rd_kind,
    input wire [`HF_FTQ_PTR_W-1:0] be_rd_ptr,
    input wire [`HF_OFF_W-1:0] be_rd_offset,
    input wire be_rd_rvc,
    input wire be_rd_first,
    input wire [`HF_CFI_W-1:0] be_rd_cfi,
    input wire be_rd_taken,
    input wire [63:0] be_rd_target,
    input wire er_valid,
    input wire [`HF_FTQ_PTR_W-1:0] er_ptr,
    input wire [`HF_OFF_W-1:0] er_end,
    input wire er_taken,
    input wire [`HF_VA_W-1:0] er_target,
    input wire [`HF_CFI_W-1:0] er_cfi,
    output wire alloc_valid,
    input wire alloc_ready,
    input wire [`HF_FTQ_PTR_W-1:0] alloc_ptr,
    output wire [`HF_VA_W-1:0] alloc_start_pc,
    output wire alloc_va_bad,
    output wire alloc_va_ovf,
    output wire [`HF_OFF_W-1:0] alloc_end,
    output wire alloc_taken,
    output wire [`HF_VA_W-1:0] alloc_target,
    output wire alloc_way_valid,
    output wire [1:0] alloc_way,
    output wire f2_valid,
    output wire f1_live,
    output wire [`HF_FTQ_PTR_W-1:0] f1_ptr,
    output wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    output wire [`HF_OFF_W-1:0] f2_end,
    output wire f2_taken,
    output wire [`HF_VA_W-1:0] f2_target,
    output wire [`HF_CFI_W-1:0] f2_cfi,
    output wire [1:0] f2_hcnt,
    output wire [1:0] f2_hbits,
    output wire [`HF_BTB_SLOTS-1:0] f2_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] f2_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] f2_slot_cfi,
    output wire [`HF_BPU_META_W-1:0] f2_meta,
    output wire rd_valid,
    output wire rd_all,
    output wire rd_keep,
    output wire rd_flush_self,
    output wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    output wire [`HF_OFF_W-1:0] rd_end,
    output wire rd_taken,
    output wire [`HF_VA_W-1:0] rd_target,
    output wire [`HF_CFI_W-1:0] rd_cfi,
    output wire [1:0] rd_hcnt,
    output wire [1:0] rd_hbits,
    output wire rd_mispred,
    output wire rd_exit_next,
    output wire drop_valid,
    output wire drop_all,
    output wire drop_keep,
    output wire drop_self,
    output wire [`HF_FTQ_PTR_W-1:0] drop_ptr,
    output wire ovr_pending,
    output wire ovr_shape,
    output wire [`HF_FTQ_PTR_W-1:0] ovr_ptr,
    output wire [`HF_OFF_W-1:0] ovr_end,
    output wire ovr_taken,
    output wire [`HF_VA_W-1:0] ovr_target,
    output wire cm_hold_valid,
    output wire [`HF_FTQ_PTR_W-1:0] cm_hold_ptr,
    output wire [`HF_FTQ_PTR_W-1:0] lk_ptr,
    input wire lk_final,
    input wire [`HF_VA_W-1:0] lk_start_pc,
    input wire [`HF_BTB_SLOTS-1:0] lk_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] lk_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] lk_slot_cfi,
    output wire [`HF_FTQ_PTR_W-1:0] bl_ptr,
    input wire [`HF_VA_W-1:0] bl_start_pc,
    input wire [`HF_BTB_SLOTS-1:0] bl_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] bl_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] bl_slot_cfi,
    input wire bl_next_alloc,
    input wire cm_valid,
    input wire [`HF_FTQ_PTR_W-1:0] cm_ptr,
    input wire [1:0] cm_hcnt,
    input wire [1:0] cm_hbits,
    input wire cm_taken,
    input wire [`HF_CFI_W-1:0] cm_cfi,
    // the path bit takes exit address bits 1 and 5
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] cm_exit_pc,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] cm_ret_addr,
    input wire tr_valid,
    output wire tr_ready,
    // training needs neither the pointer, the mispredict flag nor the own hit way
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] tr_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] tr_start_pc,
    input wire [`HF_OFF_W-1:0] tr_end,
    input wire tr_taken,
    input wire [`HF_VA_W-1:0] tr_target,
    input wire [`HF_CFI_W-1:0] tr_cfi,
    // verilator lint_off UNUSEDSIGNAL
    input wire tr_mispred,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_BTB_SLOTS-1:0] tr_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_slot_cfi,
    input wire [`HF_BTB_SLOTS-1:0] tr_pd_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_pd_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_pd_cfi,
    input wire [`HF_BTB_SLOTS-1:0] tr_pd_rvc,
    input wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] tr_pd_target,
    // verilator lint_off UNUSEDSIGNAL
    input wire tr_way_valid,
    input wire [1:0] tr_way,
    // verilator lint_on UNUSEDSIGNAL
    input wire tr_next_way_valid,
    input wire [1:0] tr_next_way,
    input wire [`HF_BPU_META_W-1:0] tr_meta,
    input wire pred_flush_cmd,
    input wire context_switch,
    output wire pred_flush_busy,
    output wire init_busy,
    // only the context-switch flush enable is used here
    // verilator lint_off UNUSEDSIGNAL
    input wire [31:0] cfg_ctrl,
    // verilator lint_on UNUSEDSIGNAL
    output wire [`HF_EV_W-1:0] events
);

  localparam VA_W = `HF_VA_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;

  `include "hf_bpu_rec.vh"

  function is_call;
    input [CFI_W-1:0] cfi;
    begin
      is_call = cfi == `HF_CFI_CALL || cfi == `HF_CFI_ICALL;
    end
  endfunction

  // redirect arbitration and repair

  wire be_take;
  wire er_take;
  wire ovr_win;
  wire ovr_base_win;
  wire rd_base_valid;
  wire rd_base_all;
  wire rd_base_keep;
  wire [`HF_FTQ_PTR_W-1:0] rd_base_ptr;
  wire be_mispred;
  wire be_flush;
  wire be_restart;
  wire be_keep;
  wire be_target_bad;
  wire be_target_ovf;
  wire er_target_ovf;
  wire rec_valid;
  wire [1:0] rec_src;
  wire [PTR_W-1:0] rec_ptr;
  wire [1:0] rec_cnt;
  wire [1:0] rec_bits;
  wire rec_taken;
  wire rec_pathbit;
  wire rep_valid;
  wire rep_clear;
  wire [PTR_W-1:0] rep_ptr;
  wire [1:0] rep_cnt;
  wire [1:0] rep_bits;
  wire rep_push;
  wire rep_pop;
  wire [VA_W-1:0] rep_push_addr;

  wire ovr_ovf;
  wire [CFI_W-1:0] ovr_cfi;
  wire [1:0] ovr_hcnt;
  wire [1:0] ovr_hbits;
  wire ovr_fire;
  wire ovr_way_valid;
  wire [1:0] ovr_way;

  wire sweeping;
  wire clearing;

  hf_bpu_redirect u_redirect (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .clearing(clearing),
      .be_rd_valid(be_rd_valid),
      .be_rd_kind(be_rd_kind),
      .be_rd_ptr(be_rd_ptr),
      .be_rd_offset(be_rd_offset),
      .be_rd_rvc(be_rd_rvc),
      .be_rd_first(be_rd_first),
      .be_rd_cfi(be_rd_cfi),
      .be_rd_taken(be_rd_taken),
      .be_rd_target(be_rd_target),
      .er_valid(er_valid),
      .er_ptr(er_ptr),
      .er_end(er_end),
      .er_taken(er_taken),
      .er_target(er_target),
      .er_cfi(er_cfi),
      .ovr_pending(ovr_pending),
      .ovr_ptr(ovr_ptr),
      .ovr_end(ovr_end),
      .ovr_taken(ovr_taken),
      .ovr_target(ovr_target),
      .ovr_cfi(ovr_cfi),
      .ovr_hcnt(ovr_hcnt),
      .ovr_hbits(ovr_hbits),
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
      .be_take(be_take),
      .er_take(er_take),
      .ovr_win(ovr_win),
      .ovr_base_win(ovr_base_win),
      .be_mispred(be_mispred),
      .be_flush(be_flush),
      .be_restart(be_restart),
      .be_keep(be_keep),
      .be_target_bad(be_target_bad),
      .be_target_ovf(be_target_ovf),
      .er_target_ovf(er_target_ovf),
      .cm_hold_valid(cm_hold_valid),
      .cm_hold_ptr(cm_hold_ptr),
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
      .rd_base_valid(rd_base_valid),
      .rd_base_all(rd_base_all),
      .rd_base_keep(rd_base_keep),
      .rd_base_ptr(rd_base_ptr),
      .drop_valid(drop_valid),
      .drop_all(drop_all),
      .drop_keep(drop_keep),
      .drop_self(drop_self),
      .drop_ptr(drop_ptr),
      .rec_valid(rec_valid),
      .rec_src(rec_src),
      .rec_ptr(rec_ptr),
      .rec_cnt(rec_cnt),
      .rec_bits(rec_bits),
      .rec_taken(rec_taken),
      .rec_pathbit(rec_pathbit),
      .rep_valid(rep_valid),
      .rep_clear(rep_clear),
      .rep_ptr(rep_ptr),
      .rep_cnt(rep_cnt),
      .rep_bits(rep_bits),
      .rep_push(rep_push),
      .rep_pop(rep_pop),
      .rep_push_addr(rep_push_addr)
  );

  // initialization sweep and predictor flush

  wire sweep_done;
  wire [9:0] sweep_idx;
  wire f0_run;
  wire [VA_W-1:0] start_pc;
  wire start_bad;
  wire start_ovf;

  // reset_pc checked like a redirect target, apart from the translation mode
  wire reset_bad = !(&reset_pc[63:VA_W-1] || ~|reset_pc[63:VA_W-1]);
  wire reset_ovf = reset_pc[63] != reset_pc[VA_W-1];

  hf_bpu_sweep u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .reset_pc(reset_pc[VA_W-1:0]),
      .reset_bad(reset_bad),
      .reset_ovf(reset_ovf),
      .pred_flush_cmd(pred_flush_cmd),
      .context_switch(context_switch),
      .ctx_flush_en(cfg_ctrl[`HF_CTRL_CTXFLUSH_EN]),
      .be_take(be_take),
      .be_flush(be_flush),
      .be_restart(be_restart),
      .be_keep(be_keep),
      .be_rd_ptr(be_rd_ptr),
      .be_target(be_rd_target[VA_W-1:0]),
      .be_target_bad(be_target_bad),
      .be_target_ovf(be_target_ovf),
      .cm_valid(cm_valid),
      .cm_ptr(cm_ptr),
      .sweeping(sweeping),
      .clearing(clearing),
      .sweep_done(sweep_done),
      .sweep_idx(sweep_idx),
      .f0_run(f0_run),
      .start_pc(start_pc),
      .start_bad(start_bad),
      .start_ovf(start_ovf),
      .flush_busy(pred_flush_busy)
  );

  assign init_busy = sweeping;

  // next-address select and allocation

  wire s1_in_valid;
  wire [REC_W-1:0] s1_in_rec;
  wire f0_lookup;
  wire [VA_W-1:0] f0_pc;
  wire ub_hit_raw;
  wire [OFF_W-1:0] ub_end;
  wire ub_taken_raw;
  wire [VA_W-1:0] ub_target;
  wire [CFI_W-1:0] ub_cfi;
  wire [1:0] ub_hcnt;
  wire [1:0] ub_hbits;
  wire ub_way_valid;
  wire [1:0] ub_way;
  wire ub_has_br;
  wire ub_has_ind;
  wire ub_has_ret;
  wire [VA_W-1:0] ras_top;
  wire ras_live;

  hf_bpu_f0 u_f0 (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .f0_run(f0_run),
      .sweep_done(sweep_done),
      .start_pc(start_pc),
      .start_bad(start_bad),
      .start_ovf(start_ovf),
      .be_take(be_take),
      .be_restart(be_restart),
      .be_target(be_rd_target[VA_W-1:0]),
      .be_target_bad(be_target_bad),
      .be_target_ovf(be_target_ovf),
      .er_take(er_take),
      .rd_target(rd_target),
      .er_target_ovf(er_target_ovf),
      .ovr_win(ovr_win),
      .ovr_base_win(ovr_base_win),
      .ovr_target(ovr_target),
      .ovr_ovf(ovr_ovf),
      .ovr_way_valid(ovr_way_valid),
      .ovr_way(ovr_way),
      .lookup_valid(f0_lookup),
      .lookup_pc(f0_pc),
      .ub_hit_raw(ub_hit_raw),
      .ub_end(ub_end),
      .ub_taken_raw(ub_taken_raw),
      .ub_target(ub_target),
      .ub_cfi(ub_cfi),
      .ub_hcnt(ub_hcnt),
      .ub_hbits(ub_hbits),
      .ub_way_valid(ub_way_valid),
      .ub_way(ub_way),
      .ub_has_br(ub_has_br),
      .ub_has_ind(ub_has_ind),
      .ub_has_ret(ub_has_ret),
      .ras_top(ras_top),
      .ras_live(ras_live),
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
      .issue_valid(s1_in_valid),
      .issue_rec(s1_in_rec)
  );

  // F1 and F2 prediction and override

  wire [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] fold_idx;
  wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag1;
  wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag2;
  wire [`HF_PHIST_W-1:0] phist;
  wire [`HF_ITTAGE_FOLDS_BUS_W-1:0] spec_itt_folds;
  wire [VA_W-1:0] f2_pc;
  wire f2_btb_miss;
  wire ras_op_push;
  wire ras_op_pop;
  wire [VA_W-1:0] ras_op_push_addr;
  wire ub_wr_valid;
  wire ub_wr_way_valid;
  wire [1:0] ub_wr_way;
  wire ub_wr_has_br;
  wire ub_wr_has_ind;
  wire ub_wr_has_ret;

  hf_bpu_pred u_pred (
      .clk(clk),
      .rst_n(rst_n),
      .sweeping(sweeping),
      .sweep_idx(sweep_idx),
      .issue_valid(s1_in_valid),
      .issue_rec(s1_in_rec),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_ptr(rd_ptr),
      .rd_early(er_take),
      .rd_early_ptr(lk_ptr),
      .rd_base_valid(rd_base_valid),
      .rd_base_all(rd_base_all),
      .rd_base_keep(rd_base_keep),
      .rd_base_ptr(rd_base_ptr),
      .fold_idx(fold_idx),
      .fold_tag1(fold_tag1),
      .fold_tag2(fold_tag2),
      .phist(phist),
      .itt_folds(spec_itt_folds),
      .loop_rep_valid(rep_valid),
      .loop_rep_clear(rep_clear),
      .loop_rep_ptr(rep_ptr),
      .loop_rep_cnt(rep_cnt),
      .loop_rep_bits(rep_bits),
      .ras_top(ras_top),
      .ras_live(ras_live),
      .f2_valid(f2_valid),
      .f1_live(f1_live),
      .f1_ptr(f1_ptr),
      .f2_ptr(f2_ptr),
      .f2_pc(f2_pc),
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
      .f2_btb_miss(f2_btb_miss),
      .ras_op_push(ras_op_push),
      .ras_op_pop(ras_op_pop),
      .ras_op_push_addr(ras_op_push_addr),
      .ub_wr_valid(ub_wr_valid),
      .ub_wr_way_valid(ub_wr_way_valid),
      .ub_wr_way(ub_wr_way),
      .ub_wr_has_br(ub_wr_has_br),
      .ub_wr_has_ind(ub_wr_has_ind),
      .ub_wr_has_ret(ub_wr_has_ret),
      .ovr_pending(ovr_pending),
      .ovr_shape(ovr_shape),
      .ovr_ptr(ovr_ptr),
      .ovr_end(ovr_end),
      .ovr_taken(ovr_taken),
      .ovr_target(ovr_target),
      .ovr_ovf(ovr_ovf),
      .ovr_cfi(ovr_cfi),
      .ovr_hcnt(ovr_hcnt),
      .ovr_hbits(ovr_hbits),
      .ovr_fire(ovr_fire),
      .ovr_way_valid(ovr_way_valid),
      .ovr_way(ovr_way),
      .tr_valid(tr_valid),
      .tr_ready(tr_ready),
      .tr_start_pc(tr_start_pc),
      .tr_end(tr_end),
      .tr_taken(tr_taken),
      .tr_target(tr_target),
      .tr_cfi(tr_cfi),
      .tr_slot_valid(tr_slot_valid),
      .tr_slot_off(tr_slot_off),
      .tr_slot_cfi(tr_slot_cfi),
      .tr_pd_valid(tr_pd_valid),
      .tr_pd_off(tr_pd_off),
      .tr_pd_cfi(tr_pd_cfi),
      .tr_pd_rvc(tr_pd_rvc),
      .tr_pd_target(tr_pd_target),
      .tr_next_way_valid(tr_next_way_valid),
      .tr_next_way(tr_next_way),
      .tr_meta(tr_meta)
  );

  // micro-BTB

  hf_ubtb u_ubtb (
      .clk(clk),
      .rst_n(rst_n),
      .clear(sweeping || clearing),
      .lk_valid(f0_lookup),
      .lk_pc(f0_pc),
      .lk_hit(ub_hit_raw),
      .lk_end(ub_end),
      .lk_taken(ub_taken_raw),
      .lk_target(ub_target),
      .lk_cfi(ub_cfi),
      .lk_hcnt(ub_hcnt),
      .lk_hbits(ub_hbits),
      .lk_way_valid(ub_way_valid),
      .lk_way(ub_way),
      .lk_has_br(ub_has_br),
      .lk_has_ind(ub_has_ind),
      .lk_has_ret(ub_has_ret),
      .wr_valid(ub_wr_valid),
      .wr_pc(f2_pc),
      .wr_end(f2_end),
      .wr_taken(f2_taken),
      .wr_target(f2_target),
      .wr_cfi(f2_cfi),
      .wr_hcnt(f2_hcnt),
      .wr_hbits(f2_hbits),
      .wr_way_valid(ub_wr_way_valid),
      .wr_way(ub_wr_way),
      .wr_has_br(ub_wr_has_br),
      .wr_has_ind(ub_wr_has_ind),
      .wr_has_ret(ub_wr_has_ret),
      .wt_valid(tr_valid && tr_ready && tr_next_way_valid),
      .wt_pc(tr_start_pc),
      .wt_way(tr_next_way)
  );

  // history

  hf_ghist u_ghist (
      .clk(clk),
      .rst_n(rst_n),
      .fold_idx(fold_idx),
      .fold_tag1(fold_tag1),
      .fold_tag2(fold_tag2),
      .phist(phist),
      .spec_itt_folds(spec_itt_folds),
      .spec_valid(s1_in_valid),
      .spec_ptr(s1_in_rec[R_PTR+:PTR_W]),
      .spec_cnt(s1_in_rec[R_HCNT+:2]),
      .spec_bits(s1_in_rec[R_HBITS+:2]),
      .spec_taken(s1_in_rec[R_TAKEN]),
      .spec_pathbit(s1_in_rec[R_END] ^ s1_in_rec[R_PC+5]),
      .ovr_fire(ovr_fire),
      .ovr_cnt(f2_hcnt),
      .ovr_bits(f2_hbits),
      .ovr_taken(f2_taken),
      .ovr_pathbit(f2_end[0] ^ f2_pc[5]),
      .rec_valid(rec_valid),
      .rec_src(rec_src),
      .rec_ptr(rec_ptr),
      .rec_cnt(rec_cnt),
      .rec_bits(rec_bits),
      .rec_taken(rec_taken),
      .rec_pathbit(rec_pathbit),
      .cm_valid(cm_valid),
      .cm_cnt(cm_hcnt),
      .cm_bits(cm_hbits),
      .cm_taken(cm_taken),
      .cm_pathbit(cm_exit_pc[1] ^ cm_exit_pc[5])
  );

  // return stack

  hf_ras u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .top_addr(ras_top),
      .top_live(ras_live),
      .op_valid(f2_valid),
      .op_ptr(f2_ptr),
      .op_push(ras_op_push),
      .op_pop(ras_op_pop),
      .op_push_addr(ras_op_push_addr),
      .rep_valid(rep_valid),
      .rep_clear(rep_clear),
      .rep_ptr(rep_ptr),
      .rep_push(rep_push),
      .rep_pop(rep_pop),
      .rep_push_addr(rep_push_addr),
      .cm_valid(cm_valid && !rep_clear),
      .cm_clear(rep_clear),
      .cm_push(cm_taken && is_call(cm_cfi)),
      .cm_pop(cm_taken && cm_cfi == `HF_CFI_RET),
      .cm_push_addr(cm_ret_addr)
  );

  // events

  reg [`HF_EV_W-1:0] events_reg;
  reg [`HF_EV_W-1:0] events_next;
  always @* begin
    events_next = {`HF_EV_W{1'b0}};
    events_next[`HF_EVB_OVERRIDE] = ovr_win && !be_take;
    events_next[`HF_EVB_EARLY] = er_take && !be_take;
    events_next[`HF_EVB_BR_MISS] = be_take && be_mispred && be_rd_cfi == `HF_CFI_BR;
    events_next[`HF_EVB_RET_MISS] = be_take && be_mispred && be_rd_cfi == `HF_CFI_RET;
    events_next[`HF_EVB_IND_MISS] = be_take && be_mispred &&
        (be_rd_cfi == `HF_CFI_JALR || be_rd_cfi == `HF_CFI_ICALL);
    events_next[`HF_EVB_BTB_MISS] = f2_btb_miss;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`HF_EV_W{1'b0}};
    end else begin
      events_reg <= events_next;
    end
  end

  assign events = events_reg;

endmodule
