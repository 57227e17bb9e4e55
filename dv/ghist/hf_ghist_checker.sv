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
    input wire ovr_valid,
    input wire [1:0] ovr_cnt,
    input wire rec_valid,
    input wire [1:0] rec_src,
    input wire [1:0] rec_cnt,
    input wire cm_valid,
    input wire [1:0] cm_cnt
);

  localparam TABLES = `HF_TAGE_TABLES + `HF_ITTAGE_TABLES;

  function automatic int table_len(int num);
    int lens[8] = '{4, 8, 17, 35, 72, 150, 310, 640};
    return num < 8 ? lens[num] : 8 << (num - 8);
  endfunction

  function automatic int fold_width(int num, int kind);
    int tags[8] = '{8, 9, 9, 10, 11, 11, 12, 13};
    if (num < 8) return kind == 0 ? 9 : (kind == 1 ? tags[num] : tags[num] - 1);
    return kind == 1 ? 9 : 8;
  endfunction

  // every fold recomputed from the buffer, newest bit just below the head
  function automatic bit [FOLD_W-1:0] reference(bit [`HF_GHIST_LEN-1:0] hist,
                                                bit [`HF_GHIST_PTR_W-1:0] head);
    bit [FOLD_W-1:0] folds = '0;
    int lsb = 0;
    for (int t = 0; t < TABLES; t++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int width = fold_width(t, kind);
        for (int k = 0; k < table_len(t); k++) begin
          bit [`HF_GHIST_PTR_W-1:0] pos = head - `HF_GHIST_PTR_W'(k + 1);
          if (hist[pos]) folds[lsb+(k%width)] ^= 1'b1;
        end
        lsb += width;
      end
    end
    return folds;
  endfunction

  wire spec_match = fold_reg == reference(hist_reg, head_reg);
  wire commit_match = cm_fold_reg == reference(cm_hist_reg, cm_head_reg);

  a_spec_folds :
  assert property (@(posedge clk) disable iff (!rst_n) spec_match);
  a_commit_folds :
  assert property (@(posedge clk) disable iff (!rst_n) commit_match);

  // port rules
  a_spec_count :
  assert property (@(posedge clk) disable iff (!rst_n) spec_valid |-> spec_cnt != 2'd3);
  a_ovr_count :
  assert property (@(posedge clk) disable iff (!rst_n) ovr_valid |-> ovr_cnt != 2'd3);
  a_rec_count :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_cnt != 2'd3);
  a_cm_count :
  assert property (@(posedge clk) disable iff (!rst_n) cm_valid |-> cm_cnt != 2'd3);
  a_rec_source :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_src != 2'd3);
  a_ovr_not_after_rec :
  assert property (@(posedge clk) disable iff (!rst_n) ovr_valid |-> !rec_pend_reg);
  a_ovr_has_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ovr_valid |-> $past(f2_valid_reg));

endmodule

bind hf_ghist hf_ghist_checker #(.FOLD_W(FOLD_W)) u_ghist_checker (.*);
