`include "hf_defs.vh"

module hf_bpu_checker (
    input wire clk,
    input wire rst_n,
    input wire be_take,
    input wire er_take,
    input wire ovr_win,
    input wire alloc_valid,
    input wire alloc_ready,
    input wire [`HF_VA_W-1:0] alloc_start_pc,
    input wire alloc_va_bad,
    input wire alloc_va_ovf,
    input wire alloc_taken,
    input wire [`HF_OFF_W-1:0] alloc_end,
    input wire s1_in_valid,
    input wire f2_valid,
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input wire [`HF_OFF_W-1:0] f2_end,
    input wire f2_taken,
    input wire [`HF_VA_W-1:0] f2_target,
    input wire [`HF_CFI_W-1:0] f2_cfi,
    input wire [1:0] f2_hcnt,
    input wire [1:0] f2_hbits,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire [`HF_OFF_W-1:0] rd_end,
    input wire rd_taken,
    input wire [`HF_VA_W-1:0] rd_target,
    input wire [`HF_CFI_W-1:0] rd_cfi,
    input wire [1:0] rd_hcnt,
    input wire [1:0] rd_hbits,
    input wire rd_mispred,
    input wire drop_valid,
    input wire drop_all,
    input wire drop_self,
    input wire tr_valid,
    input wire tr_ready,
    input wire [`HF_VA_W-1:0] tr_start_pc,
    input wire sweeping,
    input wire pred_flush_busy,
    input wire btb_hit,
    input wire btb_cut,
    input wire btb_slot1_valid,
    input wire [`HF_OFF_W-1:0] btb_slot1_off,
    input wire btb_slot1_rvc
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam IDX_W = `HF_FTQ_IDX_W;

  function automatic younger(input [PTR_W-1:0] a, input [PTR_W-1:0] b);
    return (a[PTR_W-1] != b[PTR_W-1]) ? a[IDX_W-1:0] < b[IDX_W-1:0] : a[IDX_W-1:0] > b[IDX_W-1:0];
  endfunction

  function automatic hist_ok(input [1:0] cnt, input [1:0] bits);
    return cnt != 2'd3 && (cnt != 2'd0 || bits == 2'd0) && (cnt != 2'd1 || !bits[1]);
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Redirect sources and broadcasts. A backend redirect drops fetch and decode in its arrival
  // cycle and reaches the predictor side from its register in the next.
  logic be_arrived;
  always_ff @(posedge clk) be_arrived <= rst_n && be_take;

  a_rd_source_onehot :
  assert property ($onehot0({rd_flush_self, er_take, ovr_win}));
  a_rd_backend_next :
  assert property (rd_flush_self == be_arrived);
  a_rd_backend_only :
  assert property (be_arrived |-> !er_take && !ovr_win);
  a_drop_on_port :
  assert property (be_take |-> drop_valid && drop_all && drop_self);
  a_drop_not_registered :
  assert property (drop_all |-> be_take);
  a_rd_all_form :
  assert property (rd_all |-> rd_flush_self && !rd_keep && !rd_mispred);
  a_rd_frontend_keeps :
  assert property (rd_valid && !rd_flush_self |-> rd_keep && !rd_mispred && !rd_all);
  a_rd_mispred_keeps :
  assert property (rd_mispred |-> rd_valid && rd_keep);
  a_rd_not_taken_cfi :
  assert property (rd_valid && !rd_all && !rd_taken |-> rd_cfi == `HF_CFI_NONE);
  a_rd_hist_form :
  assert property (rd_valid && rd_keep |-> hist_ok(rd_hcnt, rd_hbits));
  a_rd_cut_not_taken :
  assert property (rd_valid && rd_flush_self && rd_keep && !rd_mispred |-> !rd_taken);

  // an override repeats the F2 result of the previous cycle
  a_ovr_matches_f2 :
  assert property (ovr_win |-> $past(
      f2_valid
  ) && rd_ptr == $past(
      f2_ptr
  ) && rd_end == $past(
      f2_end
  ) && rd_taken == $past(
      f2_taken
  ) && rd_cfi == $past(
      f2_cfi
  ) && rd_hcnt == $past(
      f2_hcnt
  ) && rd_hbits == $past(
      f2_hbits
  ) && (!rd_taken || rd_target == $past(
      f2_target
  )));
  a_ovr_alloc_target :
  assert property (ovr_win && alloc_valid |-> alloc_start_pc == rd_target);
  a_ovr_reads_same_cycle :
  assert property (ovr_win && alloc_valid && alloc_ready |-> s1_in_valid);

  // F2 writes
  a_f2_hist_form :
  assert property (f2_valid |-> hist_ok(f2_hcnt, f2_hbits));
  // a not-taken block ends at parcel 15, or after slot 1 of a cut entry
  wire [`HF_OFF_W-1:0] slot1_last = btb_slot1_off + {{(`HF_OFF_W - 1) {1'b0}}, !btb_slot1_rvc};
  a_f2_not_taken_end :
  assert property (f2_valid && !f2_taken |-> f2_cfi == `HF_CFI_NONE &&
      (f2_end == {`HF_OFF_W{1'b1}} ||
       (btb_hit && btb_cut && btb_slot1_valid && f2_end == slot1_last)));
  a_f2_not_discarded :
  assert property (f2_valid && rd_valid |-> !rd_all && !younger(
      f2_ptr, rd_ptr
  ) && !(f2_ptr == rd_ptr && !rd_keep));

  // allocation and F0 timing
  a_alloc_not_on_redirect :
  assert property (be_take || er_take |-> !alloc_valid);
  a_alloc_hold :
  assert property (alloc_valid && !alloc_ready |=> rd_valid || be_take || (alloc_valid && $stable(
      alloc_start_pc
  ) && $stable(
      alloc_va_bad
  ) && $stable(
      alloc_va_ovf
  )));
  a_alloc_issues :
  assert property (alloc_valid && alloc_ready |-> s1_in_valid);
  a_no_reads_on_redirect :
  assert property (be_take || er_take |-> !s1_in_valid);
  a_overflow_is_bad :
  assert property (alloc_valid && alloc_va_ovf |-> alloc_va_bad);
  a_bad_block_sequential :
  assert property (alloc_valid && alloc_va_bad |-> !alloc_taken && alloc_end == {`HF_OFF_W{1'b1}});
  a_sweep_holds_prediction :
  assert property (sweeping |-> !alloc_valid && !s1_in_valid && !tr_ready);

  // training handshakes
  // a predictor flush request withdraws a pending update, which the flush drops anyway
  a_tr_valid_held :
  assert property (tr_valid && !tr_ready && !pred_flush_busy |=>
      (tr_valid && $stable(tr_start_pc)) || pred_flush_busy);
endmodule

bind hf_bpu hf_bpu_checker u_checker (
    .*,
    .btb_hit(u_pred.u_btb.resp_hit),
    .btb_cut(u_pred.u_btb.resp_cut),
    .btb_slot1_valid(u_pred.u_btb.resp_slot_valid[1]),
    .btb_slot1_off(u_pred.u_btb.resp_slot_off[2*`HF_OFF_W-1:`HF_OFF_W]),
    .btb_slot1_rvc(u_pred.u_btb.resp_slot_rvc[1])
);

module hf_bpu_train_checker (
    input wire clk,
    input wire rst_n,
    input wire tr_valid,
    input wire tr_ready,
    input wire btb_upd_valid,
    input wire tage_upd_valid,
    input wire [`HF_BTB_SLOTS-1:0] upd_mask
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // every training block reaches the BTB, and the TAGE when it trains a slot, in the cycle
  // training takes it
  a_btb_upd_with_fire :
  assert property (btb_upd_valid == (tr_valid && tr_ready));
  a_tage_upd_with_fire :
  assert property (tage_upd_valid |-> tr_valid && tr_ready && upd_mask != '0);

endmodule

bind hf_bpu hf_bpu_train_checker u_train_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tr_valid(tr_valid),
    .tr_ready(tr_ready),
    .btb_upd_valid(u_pred.btb_upd_valid),
    .tage_upd_valid(u_pred.tage_upd_valid),
    .upd_mask(u_pred.upd_mask)
);
