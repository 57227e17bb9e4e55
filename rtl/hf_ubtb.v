`include "hf_defs.vh"

module hf_ubtb (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire lk_valid,
    // the tag uses pc bits 24:1 only
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] lk_pc,
    // verilator lint_on UNUSEDSIGNAL
    output wire lk_hit,
    output wire [`HF_OFF_W-1:0] lk_end,
    output wire lk_taken,
    output wire [`HF_VA_W-1:0] lk_target,
    output wire [`HF_CFI_W-1:0] lk_cfi,
    output wire [1:0] lk_hcnt,
    output wire [1:0] lk_hbits,
    output wire lk_way_valid,
    output wire [1:0] lk_way,
    output wire lk_has_br,
    output wire lk_has_ind,
    output wire lk_has_ret,
    input wire wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] wr_pc,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_OFF_W-1:0] wr_end,
    input wire wr_taken,
    input wire [`HF_VA_W-1:0] wr_target,
    input wire [`HF_CFI_W-1:0] wr_cfi,
    input wire [1:0] wr_hcnt,
    input wire [1:0] wr_hbits,
    input wire wr_way_valid,
    input wire [1:0] wr_way,
    input wire wr_has_br,
    input wire wr_has_ind,
    input wire wr_has_ret,
    input wire wt_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] wt_pc,
    // verilator lint_on UNUSEDSIGNAL
    input wire [1:0] wt_way
);

  localparam ENTRIES = `HF_UBTB_ENTRIES;
  localparam IDX_W = 6;
  localparam TAG_LSB = 1;
  localparam TAG_W = 24;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;

  // entry payload, lsb first
  localparam F_END = 0;
  localparam F_TAKEN = F_END + OFF_W;
  localparam F_TARGET = F_TAKEN + 1;
  localparam F_CFI = F_TARGET + VA_W;
  localparam F_HCNT = F_CFI + CFI_W;
  localparam F_HBITS = F_HCNT + 2;
  localparam F_HAS_BR = F_HBITS + 2;
  localparam F_HAS_IND = F_HAS_BR + 1;
  localparam F_HAS_RET = F_HAS_IND + 1;
  localparam DATA_W = F_HAS_RET + 1;

  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] way_valid_reg;
  reg [1:0] way_reg[0:ENTRIES-1];
  reg [TAG_W-1:0] tag_reg[0:ENTRIES-1];
  reg [DATA_W-1:0] data_reg[0:ENTRIES-1];
  reg [IDX_W-1:0] rr_reg;

  wire [TAG_W-1:0] lk_tag = lk_pc[TAG_LSB+:TAG_W];
  wire [TAG_W-1:0] wr_tag = wr_pc[TAG_LSB+:TAG_W];
  wire [TAG_W-1:0] wt_tag = wt_pc[TAG_LSB+:TAG_W];

  reg [ENTRIES-1:0] lk_match;
  reg [ENTRIES-1:0] wr_match;
  reg [ENTRIES-1:0] wt_match;
  reg [DATA_W-1:0] lk_data;
  reg [1:0] lk_way_sel;
  reg lk_way_valid_sel;

  // tag match and one-hot read, quiet without a lookup
  always @* begin : match
    integer i;
    lk_data = {DATA_W{1'b0}};
    lk_way_sel = 2'd0;
    lk_way_valid_sel = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      lk_match[i] = lk_valid && valid_reg[i] && tag_reg[i] == lk_tag;
      wr_match[i] = valid_reg[i] && tag_reg[i] == wr_tag;
      wt_match[i] = wt_valid && valid_reg[i] && tag_reg[i] == wt_tag;
      if (lk_match[i]) begin
        lk_data = lk_data | data_reg[i];
        lk_way_sel = lk_way_sel | way_reg[i];
        lk_way_valid_sel = lk_way_valid_sel | way_valid_reg[i];
      end
    end
  end

  assign lk_hit = |lk_match;
  assign lk_end = lk_data[F_END+:OFF_W];
  assign lk_taken = lk_data[F_TAKEN];
  assign lk_target = lk_data[F_TARGET+:VA_W];
  assign lk_cfi = lk_data[F_CFI+:CFI_W];
  assign lk_hcnt = lk_data[F_HCNT+:2];
  assign lk_hbits = lk_data[F_HBITS+:2];
  assign lk_has_br = lk_data[F_HAS_BR];
  assign lk_has_ind = lk_data[F_HAS_IND];
  assign lk_has_ret = lk_data[F_HAS_RET];
  assign lk_way_valid = lk_way_valid_sel;
  assign lk_way = lk_way_sel;

  // victim selection
  reg [IDX_W-1:0] free_idx;
  reg free_found;
  always @* begin : free_entry
    integer i;
    free_idx   = {IDX_W{1'b0}};
    free_found = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_idx   = i[IDX_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  wire wr_hit = |wr_match;
  wire wr_alloc = wr_valid && !wr_hit;
  wire [IDX_W-1:0] victim_idx = free_found ? free_idx : rr_reg;

  reg [ENTRIES-1:0] wr_sel;
  always @* begin : write_select
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      wr_sel[i] = wr_valid && (wr_hit ? wr_match[i] : victim_idx == i[IDX_W-1:0]);
    end
  end

  wire [DATA_W-1:0] wr_data = {
    wr_has_ret, wr_has_ind, wr_has_br, wr_hbits, wr_hcnt, wr_cfi, wr_target, wr_taken, wr_end
  };

  // control state
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= {ENTRIES{1'b0}};
      rr_reg <= {IDX_W{1'b0}};
    end else begin
      valid_reg <= valid_reg | wr_sel;
      if (wr_alloc) begin
        rr_reg <= rr_reg + 1'b1;
      end
    end
  end

  // payload
  // A full write wins over way training of the same entry.
  always @(posedge clk) begin : payload
    integer i;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (wr_sel[i]) begin
        tag_reg[i] <= wr_tag;
        data_reg[i] <= wr_data;
        way_valid_reg[i] <= wr_way_valid;
        way_reg[i] <= wr_way;
      end else if (wt_match[i]) begin
        way_valid_reg[i] <= 1'b1;
        way_reg[i] <= wt_way;
      end
    end
  end

endmodule
