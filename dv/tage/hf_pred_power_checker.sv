`include "hf_defs.vh"

module hf_pred_power_checker #(
    parameter REC_W = 8,
    parameter R_BAD = 0,
    parameter R_HIT = 1,
    parameter R_HAS_BR = 2,
    parameter R_HAS_IND = 3
) (
    input wire clk,
    input wire rst_n,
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
  a_itt_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n) itt_req |-> issue_valid);

  // blocks the micro-BTB marks free of a kind skip that kind's tables
  a_no_tage_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && free_of_br |-> !tage_req);
  a_no_itt_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && free_of_ind |-> !itt_req);

  c_tage_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && free_of_br);
  c_itt_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && free_of_ind);

endmodule

bind hf_bpu_pred hf_pred_power_checker #(
    .REC_W(REC_W),
    .R_BAD(R_BAD),
    .R_HIT(R_HIT),
    .R_HAS_BR(R_HAS_BR),
    .R_HAS_IND(R_HAS_IND)
) u_power_checker (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue_valid),
    .issue_rec(issue_rec),
    .tage_req(u_tage.req_valid),
    .itt_req(u_ittage.req_valid)
);
