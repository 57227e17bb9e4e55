`include "hf_defs.vh"

module hf_uopc_fill (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fence_hold,
    input wire inv_all,
    input wire [`HF_DEC_W-1:0] lane_valid,
    input wire [`HF_DEC_W*`HF_UOP_W-1:0] lane_uop,
    input wire [`HF_DEC_W-1:0] lane_last,
    input wire [`HF_DEC_W*`HF_OFF_W-1:0] lane_start,
    output wire fill_valid,
    output wire [`HF_VA_W-1:0] fill_va,
    output wire [`HF_UC_BLOCK_UOPS-1:0] fill_mask,
    output wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] fill_uops,
    output wire [`HF_OFF_W-1:0] fill_end,
    output wire fill_skip,
    output wire fill_dangle,
    output wire [`HF_PARCELS-1:0] fill_cfi_end,
    output wire fill_jal_valid,
    output wire [`HF_OFF_W-1:0] fill_jal_end
);

  // the micro-op cache is not enabled in this build step
  assign fill_valid = '0;
  assign fill_va = '0;
  assign fill_mask = '0;
  assign fill_uops = '0;
  assign fill_end = '0;
  assign fill_skip = '0;
  assign fill_dangle = '0;
  assign fill_cfi_end = '0;
  assign fill_jal_valid = '0;
  assign fill_jal_end = '0;

  wire unused_inputs = ^{clk, rst_n, enable, rd_valid, rd_all, rd_keep, rd_flush_self, rd_ptr, fence_hold, inv_all, lane_valid, lane_uop, lane_last, lane_start};

endmodule
