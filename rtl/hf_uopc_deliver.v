`include "hf_defs.vh"

module hf_uopc_deliver (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fence_hold,
    input wire take,
    input wire [`HF_FTQ_PTR_W-1:0] take_ptr,
    input wire [`HF_VA_W-1:0] take_va,
    input wire [`HF_OFF_W-1:0] take_end,
    input wire [`HF_UC_BLOCK_UOPS-1:0] line_mask,
    input wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] line_uops,
    input wire [`HF_OFF_W-1:0] line_end,
    input wire line_skip,
    input wire line_dangle,
    input wire [`HF_PARCELS-1:0] line_cfi_end,
    input wire line_jal_valid,
    input wire [`HF_OFF_W-1:0] line_jal_end,
    input wire head_skip,
    input wire head_forbid,
    output wire [`HF_FTQ_PTR_W-1:0] ue_ptr,
    input wire ue_final,
    input wire [`HF_OFF_W-1:0] ue_end,
    input wire ue_taken,
    input wire [`HF_VA_W-1:0] ue_target,
    input wire f2_valid,
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input wire [`HF_OFF_W-1:0] f2_end,
    input wire f2_taken,
    input wire [`HF_VA_W-1:0] f2_target,
    input wire decode_busy,
    input wire [5:0] queue_count,
    output wire busy,
    output wire pop,
    output wire fail,
    output wire dangle,
    output wire [`HF_UC_BLOCK_UOPS-1:0] out_valid,
    output wire [`HF_UC_BLOCK_UOPS*`HF_UOP_W-1:0] out_uop,
    output wire [`HF_UC_CNT_W-1:0] out_count,
    output wire uw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] uw_ptr,
    output wire [`HF_BTB_SLOTS-1:0] uw_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] uw_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] uw_slot_cfi,
    output wire [`HF_BTB_SLOTS-1:0] uw_slot_rvc,
    output wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] uw_slot_target
);

  // the micro-op cache is not enabled in this build step
  assign ue_ptr = '0;
  assign busy = '0;
  assign pop = '0;
  assign fail = '0;
  assign dangle = '0;
  assign out_valid = '0;
  assign out_uop = '0;
  assign out_count = '0;
  assign uw_valid = '0;
  assign uw_ptr = '0;
  assign uw_slot_valid = '0;
  assign uw_slot_off = '0;
  assign uw_slot_cfi = '0;
  assign uw_slot_rvc = '0;
  assign uw_slot_target = '0;

  wire unused_inputs = ^{clk, rst_n, rd_valid, rd_all, rd_keep, rd_flush_self, rd_ptr, fence_hold, take, take_ptr, take_va, take_end, line_mask, line_uops, line_end, line_skip, line_dangle, line_cfi_end, line_jal_valid, line_jal_end, head_skip, head_forbid, ue_final, ue_end, ue_taken, ue_target, f2_valid, f2_ptr, f2_end, f2_taken, f2_target, decode_busy, queue_count};

endmodule
