`include "hf_defs.vh"

module hf_fetch_if2 #(
    parameter FB_W = 2,
    parameter EPOCH_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire fence_hold,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire if2_load,
    input wire if2_enter,
    input wire [FB_W-1:0] if1_slot,
    input wire [EPOCH_W-1:0] if1_epoch,
    input wire [`HF_FTQ_PTR_W-1:0] if1_ptr,
    input wire [`HF_VA_W-1:0] if1_va,
    input wire if1_fault,
    input wire [`HF_XC_W-1:0] if1_cause,
    input wire if1_uc,
    input wire tlb_hit,
    input wire tlb_fault,
    input wire [`HF_XC_W-1:0] tlb_cause,
    input wire slot_ok,
    input wire at_head,
    input wire after_head,
    input wire slot_no_uc,
    input wire ic_cmp_hit,
    input wire ic_cmp_way_read,
    input wire ic_cmp_reread,
    input wire uc_busy,
    input wire uc_hold,
    input wire uc_pop,
    input wire uc_pop_known,
    input wire uc_fail,
    input wire uc_cmp_ok,
    output reg if2_valid_reg,
    output reg [FB_W-1:0] if2_slot_reg,
    output reg [EPOCH_W-1:0] if2_epoch_reg,
    output reg [`HF_FTQ_PTR_W-1:0] if2_ptr_reg,
    output reg [`HF_VA_W-1:0] if2_va_reg,
    output reg [`HF_XC_W-1:0] if2_cause_reg,
    output reg if2_uc_reg,
    output wire live,
    output wire fault,
    output wire [`HF_XC_W-1:0] fault_cause,
    output wire way_miss,
    output wire hit,
    output wire deliver,
    output wire cmp_valid,
    output wire reread_ok,
    output wire uc_take,
    output wire head_fail,
    output wire way_replay,
    output wire head_held,
    output wire pop,
    output wire pop_second
);

  // redirect kill by ftq age
  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  reg if2_fault_reg;

  // IF1 to IF2
  wire uc_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      if2_valid_reg <= 1'b0;
    end else if (!ic_cmp_reread && !uc_held) begin
      if2_valid_reg <= if2_enter;
    end
  end

  always @(posedge clk) begin
    if (if2_load) begin
      if2_slot_reg <= if1_slot;
      if2_epoch_reg <= if1_epoch;
      if2_ptr_reg <= if1_ptr;
      if2_va_reg <= if1_va;
      if2_fault_reg <= if1_fault;
      if2_cause_reg <= if1_cause;
      if2_uc_reg <= if1_uc;
    end
  end

  // IF2 outcome
  // A slot's epoch changes on every allocation, so a copy of an older block that
  // is still in IF1 or IF2 after its slot was reused is ignored.
  wire present = if2_valid_reg && slot_ok;
  assign live = present && !dropped(if2_ptr_reg) && !fence_hold;
  wire ic = !if2_uc_reg;
  // the translation comes from the answer registers of the ITLB
  wire tlb_ok = tlb_hit && !tlb_fault;
  assign fault = ic && (if2_fault_reg || (tlb_hit && tlb_fault));
  assign fault_cause = if2_fault_reg ? if2_cause_reg : tlb_cause;
  wire data_ok = ic && !fault && tlb_ok && ic_cmp_hit && ic_cmp_way_read;
  assign way_miss = ic && !fault && tlb_ok && ic_cmp_hit && !ic_cmp_way_read;
  assign hit = live && ic && !fault && tlb_ok && ic_cmp_hit;
  assign cmp_valid = live && ic && !if2_fault_reg && tlb_ok;

  // While the micro-op cache delivery stage holds the head, the block behind it may
  // only follow it into that stage, in the cycle the head leaves. In E an icache block
  // right behind a loop-buffer head is delivered in that cycle too, when the stage knows
  // from registers that its block leaves, and both blocks leave the fetch buffer. A
  // redirect that drops the head drops this block as well.
  wire turn = uc_busy ? uc_pop && after_head : at_head;
  wire deliver_turn;

  generate
    if (`HF_LB_UOPS != 0) begin : g_follow
      assign deliver_turn = uc_busy ? uc_pop_known && after_head : at_head;
    end else begin : g_no_follow
      wire unused_known = uc_pop_known;
      assign deliver_turn = turn && !uc_busy;
    end
  endgenerate

  assign deliver = live && deliver_turn && (fault || data_ok);
  assign pop_second = deliver && uc_busy;

  // A head block that hit in a way it did not read has that way read in the
  // compare cycle and stays in IF2 for one more cycle, while IF1 holds.
  assign reread_ok = live && ic && turn && !uc_busy;
  // A copy issued before the delivery stage failed this block must not enter it
  // again. The delivery stage applies the redirect and the fence to the hand-over
  // itself, so the late drop broadcast reaches no output here.
  assign uc_take   = present && if2_uc_reg && turn && uc_cmp_ok && !slot_no_uc;
  // A block behind a head that waits stays here while its line is read again, and fails only
  // when the head waits for something the registers did not show or the compare failed.
  assign uc_held   = uc_hold && live && uc_cmp_ok;
  wire behind_wait = live && uc_busy && !uc_pop && !uc_fail && after_head;
  wire turn_fail = live && turn && !deliver && !uc_take && !ic_cmp_reread;
  assign head_fail = turn_fail || (behind_wait && !uc_held);
  // an icache block that missed its way is never held, so its replay leaves out the late hold
  assign way_replay = (turn_fail || behind_wait) && way_miss;
  assign pop = deliver || uc_pop;
  assign head_held = uc_busy && !uc_pop && !uc_fail;

endmodule
