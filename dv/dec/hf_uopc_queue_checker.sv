`include "hf_defs.vh"

module hf_uopc_queue_checker (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic rd_all,
    input logic rd_flush_self,
    input logic [`HF_UOPQ_DEPTH-1:0] valid_reg,
    input logic [`HF_UOPQ_DEPTH-1:0] written,
    input logic [`HF_UOPQ_DEPTH-1:0] taken,
    input logic [`HF_UOPQ_DEPTH-1:0] kill,
    input logic [`HF_UC_BLOCK_UOPS-1:0] in_valid,
    input logic [`HF_UC_BLOCK_UOPS-1:0] in_live,
    input logic [`HF_UC_BLOCK_UOPS*`HF_UOP_W-1:0] in_uop,
    input logic [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input logic [`HF_UOPQ_POS_W-1:0] head_reg,
    input logic [5:0] occupied,
    input logic [5:0] count_reg,
    input logic take,
    input logic [3:0] group
);

  logic [`HF_UOPQ_DEPTH-1:0] from_head;
  assign from_head = {valid_reg, valid_reg} >> head_reg;

  // Early redirects and overrides name blocks that have not reached the queue. A block
  // written in the redirect's cycle can be the named one, and in E the write queue's second
  // entry can follow it in the same write. Its lanes are then cleared by their own pointers.
  logic named_in;
  always_comb begin
    named_in = 1'b0;
    for (int i = 0; i < `HF_UC_BLOCK_UOPS; i++) begin
      if (in_live[i] && in_uop[`HF_UOP_W*i+`HF_UOP_FTQ_LSB+:`HF_FTQ_PTR_W] == rd_ptr) begin
        named_in = 1'b1;
      end
    end
  end

  a_soft_redirect_spares_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_all && !rd_flush_self |-> (kill & valid_reg) == 0);
  a_soft_redirect_clears_behind_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_all && !rd_flush_self && (in_valid & ~in_live) != 0 |-> named_in);
  a_take_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> group <= occupied);

  // entries run from the head without a gap, and a write never lands on one
  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (from_head & (from_head + 1'b1)) == 0);
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) (written & valid_reg & ~taken) == 0);

  // registered credit: exact, except for one cycle after a redirect clears entries
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg >= occupied);
  a_credit_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_valid |=> count_reg == occupied);

endmodule
