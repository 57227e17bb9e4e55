`include "hf_defs.vh"

module hf_pdec_checker (
    input logic clk,
    input logic rst_n,
    input logic fp_valid,
    input logic fp_ready,
    input logic [`HF_VA_W-1:0] fp_pc,
    input logic rd_valid,
    input logic rd_all,
    input logic rd_keep,
    input logic rd_flush_self,
    input logic [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input logic [`HF_FTQ_PTR_W-1:0] fp_ptr,
    input logic hold_valid_reg,
    input logic [`HF_FTQ_PTR_W-1:0] hold_ptr_reg,
    input logic fence_hold,
    input logic er_valid,
    input logic [`HF_FTQ_PTR_W-1:0] er_ptr,
    input logic pd_valid,
    input logic pd_ready,
    input logic [`HF_FTQ_PTR_W-1:0] pd_ptr,
    input logic [`HF_PARCELS-1:0] pd_start,
    input logic [`HF_PARCELS-1:0] pd_fault,
    input logic [`HF_PARCELS-1:0] pd_tval_next,
    input logic stitch,
    input logic accept,
    input logic record_load,
    input logic [`HF_FTQ_PTR_W-1:0] record_ptr,
    input logic [`HF_VA_W-1:0] hold_pc_reg
);

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // lowest fault and everything above it
  logic [`HF_PARCELS-1:0] fault_low;
  logic [`HF_PARCELS-1:0] after_fault;
  assign fault_low   = pd_fault & (~pd_fault + 1'b1);
  assign after_fault = ~((fault_low << 1) - 1'b1) & {`HF_PARCELS{pd_fault != 0}};

  // a redirect stops the stage only if it drops a block here or names the held one
  logic hold_named;
  assign hold_named = hold_valid_reg && rd_valid && !rd_all && rd_keep && !rd_flush_self &&
      hold_ptr_reg == rd_ptr;

  // block transfer through the record register
  a_record_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_load |-> !fence_hold && !dropped(record_ptr) && !hold_named);
  a_pd_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pd_valid |-> pd_start != 0);
  a_pd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_valid && !pd_ready && !rd_valid && !fence_hold |=> pd_valid && $stable(
      pd_ptr
  ));
  a_pd_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_valid && (fence_hold || dropped(pd_ptr)) |=> !pd_valid || pd_ptr != $past(pd_ptr));

  // a record loaded in the cycle of a redirect that names and keeps its block stays
  logic kept_load;
  int kept_loads;
  assign kept_load = record_load && rd_valid && !rd_all && rd_keep && !rd_flush_self &&
      record_ptr == rd_ptr;
  a_kept_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_load |=> pd_valid && pd_ptr == $past(record_ptr));

  initial kept_loads = 0;
  always @(posedge clk) begin
    if (rst_n && kept_load) kept_loads <= kept_loads + 1;
  end
  final $display("hf_pdec_checker %m: %0d records loaded in a redirect cycle that keeps them",
                 kept_loads);

  // fault flags
  a_fault_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) pd_valid |-> (pd_fault & ~pd_start) == 0);
  a_fault_ends_block :
  assert property (@(posedge clk) disable iff (!rst_n) pd_valid |-> (pd_start & after_fault) == 0);
  a_tval_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n) pd_valid |-> (pd_tval_next & ~pd_fault) == 0);

  // a straddle is completed only by the next window, from its first parcel
  a_stitch_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      stitch && accept |-> fp_pc == {hold_pc_reg[`HF_VA_W-1:`HF_WIN_OFF_W] + 1'b1, `HF_WIN_OFF_W'd0});

  // one early redirect per block
  a_early_once :
  assert property (@(posedge clk) disable iff (!rst_n) er_valid |=> !er_valid || er_ptr != $past(
      er_ptr
  ));

  a_fp_held_by_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !fence_hold && fp_valid && (dropped(fp_ptr) || hold_named) |-> !fp_ready);

endmodule
