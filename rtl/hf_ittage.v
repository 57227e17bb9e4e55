`include "hf_defs.vh"

module hf_ittage (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire [9:0] sweep_idx,
    input wire req_valid,
    // the hashes use window address bits 20:5
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_VA_W-1:0] req_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`HF_ITTAGE_TABLES*`HF_ITTAGE_FOLDS_W-1:0] req_folds,
    output wire resp_hit,
    output wire resp_alt_hit,
    output wire [`HF_VA_W-1:0] resp_target,
    output wire [`HF_ITTAGE_META_W-1:0] resp_meta,
    input wire upd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_VA_W-1:0] upd_target,
    input wire [`HF_ITTAGE_META_W-1:0] upd_meta
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam TABLES = `HF_ITTAGE_TABLES;
  localparam IDX_W = `HF_ITTAGE_ROW_W;
  localparam TAG_W = `HF_ITTAGE_TAG_W;
  localparam FOLD_W = `HF_ITTAGE_FOLDS_W;
  localparam ROWS = `HF_ITTAGE_ROWS;
  localparam TGT_W = `HF_VA_W - 1;
  localparam META_W = `HF_ITTAGE_META_W;

  // entry fields, lsb first
  localparam E_TARGET = 0;
  localparam E_CONF = TGT_W;
  localparam E_TAG = E_CONF + 2;
  localparam E_VALID = E_TAG + TAG_W;
  localparam ENTRY_W = E_VALID + 1;

  // metadata fields
  localparam META_READ = 0;
  localparam META_IDX = 1;
  localparam META_TAG = META_IDX + TABLES * IDX_W;
  localparam META_PROV_HIT = META_TAG + TABLES * TAG_W;
  localparam META_PROV_TABLE = META_PROV_HIT + 1;
  localparam META_CONF = META_PROV_TABLE + 3;
  localparam META_ALT_SAME = `HF_ITTAGE_META_ALT_SAME;
  localparam META_U = META_ALT_SAME + 1;
  localparam META_TARGET = `HF_ITTAGE_META_TARGET;
  localparam META_USED = META_TARGET + TGT_W;

  // F0: hashes
  wire [15:0] block = req_pc[20:5];
  wire [TABLES*IDX_W-1:0] f0_idx;
  wire [TABLES*TAG_W-1:0] f0_tag;

  // F1 and F2 registers
  reg f1_valid_reg;
  reg [TABLES*IDX_W-1:0] f1_idx_reg;
  reg [TABLES*TAG_W-1:0] f1_tag_reg;
  reg [TABLES-1:0] f1_u_reg;
  reg f2_valid_reg;
  reg [TABLES*IDX_W-1:0] f2_idx_reg;
  reg [TABLES*TAG_W-1:0] f2_tag_reg;
  reg [TABLES-1:0] f2_u_reg;
  reg f2_prov_hit_reg;
  reg [2:0] f2_prov_table_reg;
  reg [1:0] f2_prov_conf_reg;
  reg [TGT_W-1:0] f2_prov_target_reg;
  reg f2_alt_hit_reg;
  reg f2_alt_same_reg;
  wire [TABLES*ENTRY_W-1:0] f1_entry;

  // usefulness bits in flops, so that a failed allocation clears them without a row write
  reg [ROWS-1:0] u_reg[0:TABLES-1];

  // update decode
  wire upd_go = upd_valid && upd_meta[META_READ];
  wire [TABLES*IDX_W-1:0] upd_idx = upd_meta[META_IDX+:TABLES*IDX_W];
  wire [TABLES*TAG_W-1:0] upd_tag = upd_meta[META_TAG+:TABLES*TAG_W];
  wire upd_prov_hit = upd_meta[META_PROV_HIT];
  wire [2:0] upd_prov_table = upd_meta[META_PROV_TABLE+:3];
  wire [1:0] upd_conf = upd_meta[META_CONF+:2];
  wire upd_alt_same = upd_meta[META_ALT_SAME];
  wire [TABLES-1:0] upd_u = upd_meta[META_U+:TABLES];
  wire [TGT_W-1:0] upd_pred = upd_meta[META_TARGET+:TGT_W];
  wire upd_correct = upd_pred == upd_target[`HF_VA_W-1:1];
  wire upd_alloc_allowed = !upd_correct && !(upd_prov_hit && upd_prov_table == TABLES - 1);

  wire [TABLES-1:0] upd_write;
  wire [TABLES*ENTRY_W-1:0] upd_entry;
  wire [TABLES-1:0] cand;
  wire [TABLES-1:0] free = cand & ~upd_u;
  wire [TABLES-1:0] alloc = free & (~free + 1'b1);
  wire alloc_fail = |cand && !(|free);

  wire init = sweep_valid && sweep_idx[9:IDX_W] == {(10 - IDX_W) {1'b0}};

  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_table
      wire [FOLD_W-1:0] fold = req_folds[FOLD_W*t+:FOLD_W];
      wire [7:0] idx_fold = fold[7:0];
      wire [8:0] tag_fold9 = fold[16:8];
      wire [7:0] tag_fold8 = fold[24:17];
      assign f0_idx[IDX_W*t+:IDX_W] = block[7:0] ^ block[15:8] ^ idx_fold;
      assign f0_tag[TAG_W*t+:TAG_W] = block[8:0] ^ tag_fold9 ^ {tag_fold8, 1'b0};

      hf_ittage_table #(
          .ENTRY_W(ENTRY_W)
      ) u_table (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (sweep_valid),
          .init_valid(init),
          .init_addr (sweep_idx[IDX_W-1:0]),
          .rd_valid  (req_valid),
          .rd_idx    (f0_idx[IDX_W*t+:IDX_W]),
          .rd_entry  (f1_entry[ENTRY_W*t+:ENTRY_W]),
          .wr_valid  (upd_write[t]),
          .wr_idx    (upd_idx[IDX_W*t+:IDX_W]),
          .wr_entry  (upd_entry[ENTRY_W*t+:ENTRY_W])
      );

      // training of this table
      wire provider = upd_prov_hit && upd_prov_table == t;
      if (t == 0) begin : g_first
        assign cand[t] = upd_alloc_allowed && !upd_prov_hit;
      end else begin : g_upper
        assign cand[t] = upd_alloc_allowed && (!upd_prov_hit || upd_prov_table < t);
      end

      reg [ENTRY_W-1:0] new_entry;
      always @* begin
        new_entry = {1'b1, upd_tag[TAG_W*t+:TAG_W], 2'd0, upd_target[`HF_VA_W-1:1]};
        if (provider) begin
          if (upd_correct) begin
            new_entry[E_CONF+:2] = (upd_conf == 2'd3) ? upd_conf : upd_conf + 2'd1;
            new_entry[E_TARGET+:TGT_W] = upd_pred;
          end else if (upd_conf != 2'd0) begin
            new_entry[E_CONF+:2] = upd_conf - 2'd1;
            new_entry[E_TARGET+:TGT_W] = upd_pred;
          end
        end
      end

      assign upd_write[t] = upd_go && (provider || alloc[t]);
      assign upd_entry[ENTRY_W*t+:ENTRY_W] = new_entry;
    end
  endgenerate

  // allocation-failure counter and decay
  reg [7:0] fail_count_reg;
  wire decay = upd_go && alloc_fail && fail_count_reg == 8'd254;

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      fail_count_reg <= 8'd0;
    end else if (upd_go && |alloc) begin
      fail_count_reg <= (fail_count_reg == 8'd0) ? fail_count_reg : fail_count_reg - 8'd1;
    end else if (upd_go && alloc_fail) begin
      fail_count_reg <= decay ? 8'd0 : fail_count_reg + 8'd1;
    end
  end

  // usefulness bits
  always @(posedge clk) begin : usefulness
    integer n;
    for (n = 0; n < TABLES; n = n + 1) begin
      if (!rst_n || sweep_valid || decay) begin
        u_reg[n] <= {ROWS{1'b0}};
      end else if (upd_go) begin
        if (upd_prov_hit && upd_prov_table == n[2:0] && !upd_alt_same) begin
          u_reg[n][upd_idx[IDX_W*n+:IDX_W]] <= upd_correct;
        end
        if (alloc[n] || (alloc_fail && cand[n])) begin
          u_reg[n][upd_idx[IDX_W*n+:IDX_W]] <= 1'b0;
        end
      end
    end
  end

  // pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= req_valid;
      f2_valid_reg <= f1_valid_reg;
    end
  end

  // F1: provider and alternate
  // The longest and second longest hits are selected from the rows as read and held for F2.
  // The BTB target arrives at F2, so the choice of it over a missing provider and its compare
  // with the provider are left to the F2 logic of the block prediction.
  wire [TABLES-1:0] hit;
  wire [TABLES-1:0] above_one;
  wire [TABLES-1:0] above_two;
  wire [TABLES*TGT_W-1:0] row_target;
  wire [TABLES*2-1:0] row_conf;

  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_hit
      wire [ENTRY_W-1:0] entry = f1_entry[ENTRY_W*t+:ENTRY_W];
      assign hit[t] = entry[E_VALID] && entry[E_TAG+:TAG_W] == f1_tag_reg[TAG_W*t+:TAG_W];
      assign row_target[TGT_W*t+:TGT_W] = entry[E_TARGET+:TGT_W];
      assign row_conf[2*t+:2] = entry[E_CONF+:2];
      if (t == TABLES - 1) begin : g_top
        assign above_one[t] = 1'b0;
        assign above_two[t] = 1'b0;
      end else begin : g_below
        assign above_one[t] = |hit[TABLES-1:t+1];
        assign above_two[t] = above_two[t+1] || (above_one[t+1] && hit[t+1]);
      end
    end
  endgenerate

  wire [TABLES-1:0] prov_sel = hit & ~above_one;
  wire [TABLES-1:0] alt_sel = hit & above_one & ~above_two;
  wire prov_hit = |hit;
  wire alt_hit = |alt_sel;

  reg [2:0] prov_table;
  reg [1:0] prov_conf;
  reg [TGT_W-1:0] prov_row_target;
  reg [TGT_W-1:0] alt_row_target;
  always @* begin : select
    integer n;
    prov_table = 3'd0;
    prov_conf = 2'd0;
    prov_row_target = {TGT_W{1'b0}};
    alt_row_target = {TGT_W{1'b0}};
    for (n = 0; n < TABLES; n = n + 1) begin
      prov_table = prov_table | ({3{prov_sel[n]}} & n[2:0]);
      prov_conf = prov_conf | ({2{prov_sel[n]}} & row_conf[2*n+:2]);
      prov_row_target = prov_row_target | ({TGT_W{prov_sel[n]}} & row_target[TGT_W*n+:TGT_W]);
      alt_row_target = alt_row_target | ({TGT_W{alt_sel[n]}} & row_target[TGT_W*n+:TGT_W]);
    end
  end

  always @(posedge clk) begin : stages
    integer n;
    if (req_valid) begin
      f1_idx_reg <= f0_idx;
      f1_tag_reg <= f0_tag;
      for (n = 0; n < TABLES; n = n + 1) begin
        f1_u_reg[n] <= u_reg[n][f0_idx[IDX_W*n+:IDX_W]];
      end
    end
    if (f1_valid_reg) begin
      f2_idx_reg <= f1_idx_reg;
      f2_tag_reg <= f1_tag_reg;
      f2_u_reg <= f1_u_reg;
      f2_prov_hit_reg <= prov_hit;
      f2_prov_table_reg <= prov_table;
      f2_prov_conf_reg <= prov_conf;
      f2_prov_target_reg <= prov_row_target;
      f2_alt_hit_reg <= alt_hit;
      f2_alt_same_reg <= alt_row_target == prov_row_target;
    end
  end

  // F2: outputs from flops
  assign resp_hit = f2_prov_hit_reg;
  assign resp_alt_hit = f2_alt_hit_reg;
  assign resp_target = {f2_prov_target_reg, 1'b0};

  assign resp_meta[META_READ] = f2_valid_reg;
  assign resp_meta[META_IDX+:TABLES*IDX_W] = f2_idx_reg;
  assign resp_meta[META_TAG+:TABLES*TAG_W] = f2_tag_reg;
  assign resp_meta[META_PROV_HIT] = f2_prov_hit_reg;
  assign resp_meta[META_PROV_TABLE+:3] = f2_prov_table_reg;
  assign resp_meta[META_CONF+:2] = f2_prov_conf_reg;
  assign resp_meta[META_ALT_SAME] = f2_prov_hit_reg && f2_alt_hit_reg && f2_alt_same_reg;
  assign resp_meta[META_U+:TABLES] = f2_u_reg;
  assign resp_meta[META_TARGET+:TGT_W] = f2_prov_target_reg;
  assign resp_meta[META_W-1:META_USED] = {(META_W - META_USED) {1'b0}};

endmodule
