`include "hf_defs.vh"

// test doubles for the units around hf_bpu; they only keep the port timing

module hf_tage (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire [9:0] sweep_idx,
    input wire req_valid,
    input wire [`HF_VA_W-1:0] req_pc,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] req_fold_idx,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] req_fold_tag1,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] req_fold_tag2,
    input wire [`HF_PHIST_W-1:0] req_phist,
    output wire [`HF_BTB_SLOTS-1:0] resp_taken,
    output wire [`HF_BTB_SLOTS-1:0] resp_provided,
    output wire [`HF_BTB_SLOTS-1:0] resp_final,
    output wire [`HF_TAGE_META_W-1:0] resp_meta,
    input wire f2_keep,
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input wire [`HF_BTB_SLOTS-1:0] f2_hist_mask,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] f2_slot_off,
    input wire rep_valid,
    input wire rep_clear,
    input wire [`HF_FTQ_PTR_W-1:0] rep_ptr,
    input wire [1:0] rep_cnt,
    input wire [1:0] rep_bits,
    input wire upd_valid,
    input wire [`HF_BTB_SLOTS-1:0] upd_mask,
    input wire [`HF_BTB_SLOTS-1:0] upd_taken,
    input wire [`HF_TAGE_META_W-1:0] upd_meta
);
  logic [1:0] read_q;
  always_ff @(posedge clk) read_q <= {read_q[0], req_valid && rst_n};
  assign resp_taken = '0;
  assign resp_provided = '0;
  assign resp_final = '0;
  assign resp_meta = {{(`HF_TAGE_META_W - 1) {1'b0}}, read_q[1]};
endmodule

module hf_ittage (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire [9:0] sweep_idx,
    input wire req_valid,
    input wire [`HF_VA_W-1:0] req_pc,
    input wire [`HF_ITTAGE_FOLDS_BUS_W-1:0] req_folds,
    output wire resp_hit,
    output wire resp_alt_hit,
    output wire [`HF_VA_W-1:0] resp_target,
    output wire [`HF_ITTAGE_META_W-1:0] resp_meta,
    input wire upd_valid,
    input wire [`HF_VA_W-1:0] upd_target,
    input wire [`HF_ITTAGE_META_W-1:0] upd_meta
);
  logic [1:0] read_q;
  always_ff @(posedge clk) read_q <= {read_q[0], req_valid && rst_n};
  assign resp_hit = 1'b0;
  assign resp_alt_hit = 1'b0;
  assign resp_target = '0;
  assign resp_meta = {{(`HF_ITTAGE_META_W - 1) {1'b0}}, read_q[1]};
endmodule

module hf_ghist (
    input wire clk,
    input wire rst_n,
    output wire [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] fold_idx,
    output wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag1,
    output wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag2,
    output wire [`HF_PHIST_W-1:0] phist,
    output wire [`HF_ITTAGE_FOLDS_BUS_W-1:0] spec_itt_folds,
    input wire spec_valid,
    input wire [`HF_FTQ_PTR_W-1:0] spec_ptr,
    input wire [1:0] spec_cnt,
    input wire [1:0] spec_bits,
    input wire spec_taken,
    input wire spec_pathbit,
    input wire ovr_fire,
    input wire [1:0] ovr_cnt,
    input wire [1:0] ovr_bits,
    input wire ovr_taken,
    input wire ovr_pathbit,
    input wire rec_valid,
    input wire [1:0] rec_src,
    input wire [`HF_FTQ_PTR_W-1:0] rec_ptr,
    input wire [1:0] rec_cnt,
    input wire [1:0] rec_bits,
    input wire rec_taken,
    input wire rec_pathbit,
    input wire cm_valid,
    input wire [1:0] cm_cnt,
    input wire [1:0] cm_bits,
    input wire cm_taken,
    input wire cm_pathbit
);
  assign fold_idx = '0;
  assign fold_tag1 = '0;
  assign fold_tag2 = '0;
  assign phist = '0;
  assign spec_itt_folds = '0;
endmodule

module hf_ras (
    input wire clk,
    input wire rst_n,
    output wire [`HF_VA_W-1:0] top_addr,
    output wire top_live,
    input wire op_valid,
    input wire [`HF_FTQ_PTR_W-1:0] op_ptr,
    input wire op_push,
    input wire op_pop,
    input wire [`HF_VA_W-1:0] op_push_addr,
    input wire rep_valid,
    input wire rep_clear,
    input wire [`HF_FTQ_PTR_W-1:0] rep_ptr,
    input wire rep_push,
    input wire rep_pop,
    input wire [`HF_VA_W-1:0] rep_push_addr,
    input wire cm_valid,
    input wire cm_clear,
    input wire cm_push,
    input wire cm_pop,
    input wire [`HF_VA_W-1:0] cm_push_addr
);
  // one entry that holds the last push, live from reset
  logic [`HF_VA_W-1:0] top_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) top_reg <= '0;
    else if (op_valid && op_push) top_reg <= op_push_addr;
  end
  assign top_addr = top_reg;
  assign top_live = 1'b1;
endmodule
