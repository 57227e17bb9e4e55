`include "hf_defs.vh"

module hf_ghist_checker #(
    parameter FOLD_W = 355
) (
    input wire clk,
    input wire rst_n,
    input wire [`HF_GHIST_LEN-1:0] hist_reg,
    input wire [`HF_GHIST_PTR_W-1:0] head_reg,
    input wire [FOLD_W-1:0] fold_reg,
    input wire [`HF_GHIST_LEN-1:0] cm_hist_reg,
    input wire [`HF_GHIST_PTR_W-1:0] cm_head_reg,
    input wire [FOLD_W-1:0] cm_fold_reg,
    input wire rec_pend_reg,
    input wire f2_valid_reg,
    input wire spec_valid,
    input wire [1:0] spec_cnt,
    input wire ovr_fire,
    input wire [1:0] ovr_cnt,
    input wire rec_valid,
    input wire [1:0] rec_src,
    input wire [1:0] rec_cnt,
    input wire cm_valid,
    input wire [1:0] cm_cnt,
    input wire use_ram,
    input wire rec_from_cm,
    input wire rec_from_zero,
    input wire [1:0] first_cnt,
    input wire [`HF_TAGE_TABLES+`HF_ITTAGE_TABLES:0] sel_ram_reg,
    input wire [`HF_TAGE_TABLES+`HF_ITTAGE_TABLES:0] sel_cm_reg,
    input wire [`HF_TAGE_TABLES+`HF_ITTAGE_TABLES:0] sel_keep_reg,
    input wire [`HF_TAGE_TABLES+`HF_ITTAGE_TABLES-1:0] sel_one_reg,
    input wire [`HF_TAGE_TABLES+`HF_ITTAGE_TABLES-1:0] sel_two_reg,
    input wire [1:0] first_bits,
    input wire [1:0] sel_bits_reg
);

  localparam TABLES = `HF_TAGE_TABLES + `HF_ITTAGE_TABLES;

  localparam TAGE_TABLES = `HF_TAGE_TABLES;
  localparam IDX_W = `HF_TAGE_ROW_W;

  function automatic int table_len(int num);
`ifdef HF_BUILD_E
    int lens[TAGE_TABLES] = '{4, 13, 40, 128};
`else
    int lens[TAGE_TABLES] = '{4, 8, 17, 35, 72, 150, 310, 640};
`endif
    return num < TAGE_TABLES ? lens[num] : 8 << (num - TAGE_TABLES);
  endfunction

  function automatic int fold_width(int num, int kind);
`ifdef HF_BUILD_E
    int tags[TAGE_TABLES] = '{8, 9, 10, 11};
`else
    int tags[TAGE_TABLES] = '{8, 9, 9, 10, 11, 11, 12, 13};
`endif
    if (num < TAGE_TABLES) return kind == 0 ? IDX_W : (kind == 1 ? tags[num] : tags[num] - 1);
    return kind == 1 ? 9 : 8;
  endfunction

  // every fold recomputed from the buffer, newest bit just below the head; a fold is the xor of
  // w-bit slices of the buffer taken downward from the head, bit-reversed once at the end
  function automatic bit [FOLD_W-1:0] reference(bit [`HF_GHIST_LEN-1:0] hist,
                                                bit [`HF_GHIST_PTR_W-1:0] head);
    bit [FOLD_W-1:0] folds = '0;
    bit [2*`HF_GHIST_LEN-1:0] doubled = {hist, hist};
    int lsb = 0;
    for (int t = 0; t < TABLES; t++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int width = fold_width(t, kind);
        int len = table_len(t);
        bit [15:0] mask = (16'h1 << width) - 16'h1;
        bit [15:0] value = '0;
        for (int base = 0; base < len; base += width) begin
          bit [15:0] slice = doubled[int'(head)+`HF_GHIST_LEN-base-width+:16] & mask;
          if (len - base < width) slice &= mask & ~((16'h1 << (base + width - len)) - 16'h1);
          value ^= slice;
        end
        for (int b = 0; b < width; b++) folds[lsb+b] = value[width-1-b];
        lsb += width;
      end
    end
    return folds;
  endfunction

  // the folds are registers, so one evaluation per cycle on the falling edge is exact, and a
  // history that did not change keeps its reference folds
  bit spec_match;
  bit commit_match;
  bit [`HF_GHIST_LEN-1:0] spec_hist_seen;
  bit [`HF_GHIST_PTR_W-1:0] spec_head_seen;
  bit [FOLD_W-1:0] spec_ref;
  bit [`HF_GHIST_LEN-1:0] cm_hist_seen;
  bit [`HF_GHIST_PTR_W-1:0] cm_head_seen;
  bit [FOLD_W-1:0] cm_ref;
  bit refs_valid = 1'b0;
  always @(negedge clk) begin
    if (!refs_valid || hist_reg !== spec_hist_seen || head_reg !== spec_head_seen) begin
      spec_hist_seen = hist_reg;
      spec_head_seen = head_reg;
      spec_ref = reference(hist_reg, head_reg);
    end
    if (!refs_valid || cm_hist_reg !== cm_hist_seen || cm_head_reg !== cm_head_seen) begin
      cm_hist_seen = cm_hist_reg;
      cm_head_seen = cm_head_reg;
      cm_ref = reference(cm_hist_reg, cm_head_reg);
    end
    refs_valid = 1'b1;
    spec_match = fold_reg == spec_ref;
    commit_match = cm_fold_reg == cm_ref;
  end

  a_spec_folds :
  assert property (@(posedge clk) disable iff (!rst_n) spec_match);
  a_commit_folds :
  assert property (@(posedge clk) disable iff (!rst_n) commit_match);

  // port rules
  a_spec_count :
  assert property (@(posedge clk) disable iff (!rst_n) spec_valid |-> spec_cnt != 2'd3);
  a_ovr_count :
  assert property (@(posedge clk) disable iff (!rst_n) ovr_fire |-> ovr_cnt != 2'd3);
  a_rec_count :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_cnt != 2'd3);
  a_cm_count :
  assert property (@(posedge clk) disable iff (!rst_n) cm_valid |-> cm_cnt != 2'd3);
  a_rec_source :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_src != 2'd3);
  // the per-table select copies follow the shift chosen for the head and the buffer
  a_sel_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_ram_reg == {(TABLES + 1) {use_ram}} && sel_cm_reg == {(TABLES + 1) {rec_from_cm}} &&
      sel_keep_reg == {(TABLES + 1) {!use_ram && !rec_from_cm && !rec_from_zero}} &&
      sel_one_reg == {TABLES{first_cnt == 2'd1}} && sel_two_reg == {TABLES{first_cnt == 2'd2}} &&
      (first_cnt == 2'd0 || sel_bits_reg == first_bits));
  a_ovr_has_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) ovr_fire |-> f2_valid_reg);

endmodule

bind hf_ghist hf_ghist_checker #(.FOLD_W(FOLD_W)) u_ghist_checker (.*);
