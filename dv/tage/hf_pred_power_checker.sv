`include "hf_defs.vh"

module hf_pred_power_checker #(
    parameter REC_W = 8,
    parameter R_PTR = 0,
    parameter PTR_W = 1,
    parameter R_BAD = 0,
    parameter R_HIT = 1,
    parameter R_HAS_BR = 2,
    parameter R_HAS_IND = 3
) (
    input wire clk,
    input wire rst_n,
    input wire alloc_fire,
    input wire [PTR_W-1:0] alloc_ptr,
    input wire lookup_hit,
    input wire lookup_has_br,
    input wire lookup_has_ind,
    input wire issue_valid,
    input wire [REC_W-1:0] issue_rec,
    input wire tage_req,
    input wire itt_req
);

  wire free_of_br = issue_rec[R_HIT] && !issue_rec[R_HAS_BR];
  wire free_of_ind = issue_rec[R_HIT] && !issue_rec[R_HAS_IND];

  // no bimodal, tagged, corrector or ITTAGE read without an issued block
  a_tage_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n) tage_req |-> issue_valid);

  // blocks the micro-BTB marks free of a kind skip that kind's tables
  a_no_tage_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && free_of_br |-> !tage_req);

  // The same rule against the micro-BTB lookup itself, so that a wrong flag in the block record
  // is caught. A block issues its reads in its allocation cycle.
  wire [PTR_W-1:0] issue_ptr = issue_rec[R_PTR+:PTR_W];
  wire lookup_free_of_br = lookup_hit && !lookup_has_br;
  wire lookup_free_of_ind = lookup_hit && !lookup_has_ind;

  a_issue_at_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> alloc_fire && alloc_ptr == issue_ptr);

  a_no_tage_read_lookup_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && !issue_rec[R_BAD] && lookup_free_of_br |-> !tage_req);

  c_tage_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && free_of_br);

  // the ITTAGE rules, in the builds that have ITTAGE
  generate
    if (`HF_ITTAGE_TABLES > 0) begin : g_ittage
      a_itt_read_issued :
      assert property (@(posedge clk) disable iff (!rst_n) itt_req |-> issue_valid);
      a_no_itt_read_free :
      assert property (@(posedge clk) disable iff (!rst_n) issue_valid && free_of_ind |-> !itt_req);
      a_no_itt_read_lookup_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue_valid && !issue_rec[R_BAD] && lookup_free_of_ind |-> !itt_req);

      c_itt_skipped :
      cover property (@(posedge clk) disable iff (!rst_n) issue_valid && free_of_ind);
      c_itt_read :
      cover property (@(posedge clk) disable iff (!rst_n) itt_req);
      c_itt_skipped_lookup :
      cover property (@(posedge clk) disable iff (!rst_n)
          issue_valid && !issue_rec[R_BAD] && lookup_free_of_ind);
    end
  endgenerate

endmodule

bind hf_bpu hf_pred_power_checker #(
    .REC_W(REC_W),
    .R_PTR(R_PTR),
    .PTR_W(PTR_W),
    .R_BAD(R_BAD),
    .R_HIT(R_HIT),
    .R_HAS_BR(R_HAS_BR),
    .R_HAS_IND(R_HAS_IND)
) u_power_checker (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_fire(alloc_valid && alloc_ready),
    .alloc_ptr(alloc_ptr),
    .lookup_hit(ub_hit_raw),
    .lookup_has_br(ub_has_br),
    .lookup_has_ind(ub_has_ind),
    .issue_valid(s1_in_valid),
    .issue_rec(s1_in_rec),
    .tage_req(u_pred.u_tage.req_valid),
`ifdef HF_BUILD_E
    .itt_req(1'b0)
`else
    .itt_req(u_pred.g_ittage.u_ittage.req_valid)
`endif
);
