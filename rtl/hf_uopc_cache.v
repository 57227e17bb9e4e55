`include "hf_defs.vh"

module hf_uopc_cache (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire [`HF_VA_W-1:0] lk_va,
    input wire [`HF_OFF_W-1:0] lk_end,
    output wire lk_hit,
    output wire [`HF_UC_WAY_W-1:0] lk_way,
    output wire lk_pair,
    output wire [`HF_UC_WAY_W-1:0] lk_pair_way,
    input wire rd_valid,
    input wire [`HF_UC_SET_W-1:0] rd_set,
    input wire [`HF_UC_WAY_W-1:0] rd_way,
    input wire rd_pair,
    input wire [`HF_UC_WAY_W-1:0] rd_pair_way,
    input wire [`HF_VA_W-1:0] cmp_va,
    output wire cmp_ok,
    output wire [`HF_UC_BLOCK_UOPS-1:0] cmp_mask,
    output wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] cmp_uops,
    output wire [`HF_OFF_W-1:0] cmp_end,
    output wire cmp_skip,
    output wire cmp_dangle,
    output wire [`HF_PARCELS-1:0] cmp_cfi_end,
    output wire cmp_jal_valid,
    output wire [`HF_OFF_W-1:0] cmp_jal_end,
    input wire fill_valid,
    input wire [`HF_VA_W-1:0] fill_va,
    input wire [`HF_UC_BLOCK_UOPS-1:0] fill_mask,
    input wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] fill_uops,
    input wire [`HF_OFF_W-1:0] fill_end,
    input wire fill_skip,
    input wire fill_dangle,
    input wire [`HF_PARCELS-1:0] fill_cfi_end,
    input wire fill_jal_valid,
    input wire [`HF_OFF_W-1:0] fill_jal_end,
    input wire inv_all,
    output wire ev_fill
);

  // the micro-op cache is not enabled in this build step
  assign lk_hit = '0;
  assign lk_way = '0;
  assign lk_pair = '0;
  assign lk_pair_way = '0;
  assign cmp_ok = '0;
  assign cmp_mask = '0;
  assign cmp_uops = '0;
  assign cmp_end = '0;
  assign cmp_skip = '0;
  assign cmp_dangle = '0;
  assign cmp_cfi_end = '0;
  assign cmp_jal_valid = '0;
  assign cmp_jal_end = '0;
  assign ev_fill = '0;

  wire unused_inputs = ^{clk, rst_n, enable, priv, satp, lk_va, lk_end, rd_valid, rd_set, rd_way, rd_pair, rd_pair_way, cmp_va, fill_valid, fill_va, fill_mask, fill_uops, fill_end, fill_skip, fill_dangle, fill_cfi_end, fill_jal_valid, fill_jal_end, inv_all};

endmodule
