`include "hf_defs.vh"

module hf_ctl_checker (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic s_fence_valid,
    input logic s_fence_ready,
    input logic be_rd_valid,
    input logic fence_hold,
    input logic ic_inv_all,
    input logic ic_nofill_all,
    input logic tlb_flush_valid,
    input logic uc_inv_all,
    input logic pred_flush_cmd,
    input logic pred_flush_req
);

  // nothing is accepted in reset
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !s_fence_ready);

  // apb responses only in the access phase, without wait states
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable |-> s_apb_pready);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_apb_psel && s_apb_penable) |-> !s_apb_pslverr && s_apb_prdata == '0);

  // a CMD[0] write is seen by the predictor in its access phase and by the request a cycle later
  assert property (@(posedge clk) disable iff (!rst_n)
      pred_flush_cmd == (s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_paddr == 12'h00C &&
                         s_apb_pwdata[0]));
  assert property (@(posedge clk) disable iff (!rst_n) pred_flush_cmd |=> pred_flush_req);

  // fence: hold, then one invalidate cycle, then ready
  assert property (@(posedge clk) disable iff (!rst_n) uc_inv_all |-> fence_hold && $past(
      fence_hold
  ));
  assert property (@(posedge clk) disable iff (!rst_n) uc_inv_all |=> s_fence_ready);
  assert property (@(posedge clk) disable iff (!rst_n) s_fence_ready |-> $past(
      uc_inv_all
  ) && fence_hold && s_fence_valid);
  assert property (@(posedge clk) disable iff (!rst_n) uc_inv_all |=> !uc_inv_all);
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_inv_all == ic_nofill_all && (!(ic_inv_all || tlb_flush_valid) || uc_inv_all) &&
      !(ic_inv_all && tlb_flush_valid));

  // the hold is taken only for a fence and released by a redirect
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fence_hold) |-> $past(s_fence_valid));
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fence_hold
  ) |-> !$past(
      rst_n
  ) || $past(
      be_rd_valid
  ) || $past(
      be_rd_valid, 2
  ) || $past(
      be_rd_valid, 3
  ));

endmodule

bind hf_ctl hf_ctl_checker u_ctl_checker (.*);
