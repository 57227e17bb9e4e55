`include "hf_defs.vh"

module hf_tage (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire [9:0] sweep_idx,
    input wire req_valid,
    // only the bits of the index and tag hashes are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_VA_W-1:0] req_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] req_fold_idx,
    // tag folds narrower than the field leave its upper bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] req_fold_tag1,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] req_fold_tag2,
    /* verilator lint_on UNUSEDSIGNAL */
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
    // the spare bits between and above the fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_TAGE_META_W-1:0] upd_meta
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam TABLES = `HF_TAGE_TABLES;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam IDX_W = `HF_TAGE_ROW_W;
  localparam TAG_MAX = `HF_TAGE_TAG_MAX;
  localparam ENTRY_MAX = TAG_MAX + `HF_TAGE_CTR_W + `HF_TAGE_U_W;
  localparam ROW_MAX = 2 * ENTRY_MAX;
  localparam BIM_W = `HF_BIM_ROW_W;
  localparam META_W = `HF_TAGE_META_W;
  localparam OFF_W = `HF_OFF_W;
  localparam OFFS = 1 << OFF_W;

  localparam META_READ = 0;
  localparam META_SLOT_LSB = 1;
  localparam META_SLOT_W = 10;
  localparam META_PROV_HIT = 0;
  localparam META_PROV_TABLE = 1;
  localparam META_ALT_HIT = 4;
  localparam META_ALT_TABLE = 5;
  localparam META_PRED = 8;
  localparam META_ALT_PRED = 9;
  localparam META_BIM_IDX = 21;
  localparam META_BIM_ROW = 33;
  localparam META_T1 = 37;
  localparam META_NEW = 438;
  localparam META_ALT_USED = 440;
  localparam FWD_DEPTH = 8;
  localparam META_SC = `HF_TAGE_META_SC;
  localparam META_LOOP = `HF_TAGE_META_LOOP;
  localparam SC_META_W = `HF_SC_META_W;
  localparam LOOP_META_W = `HF_LOOP_META_W;
  localparam META_END = META_LOOP + LOOP_META_W;
  localparam SC_META_FLIP = SC_META_W - 2 * `HF_BTB_SLOTS;
  localparam META_TABLE_IDX = 0;
  localparam META_TABLE_TAG = 9;

  localparam [11*TABLES-1:0] HIST_LIST = `HF_TAGE_HIST_LIST;
  localparam [4*TABLES-1:0] TAG_LIST = `HF_TAGE_TAG_LIST;
  localparam WIN_W = `HF_WIN_OFF_W;

  function integer table_len(input integer num);
    begin
      table_len = {21'd0, HIST_LIST[11*num+:11]};
    end
  endfunction

  function integer table_tag_w(input integer num);
    begin
      table_tag_w = {28'd0, TAG_LIST[4*num+:4]};
    end
  endfunction

  // each table's field holds its index, its tag and the two entries of the row read
  function integer meta_table_lsb(input integer num);
    integer k;
    begin
      meta_table_lsb = META_T1;
      for (k = 0; k < num; k = k + 1) begin
        meta_table_lsb = meta_table_lsb + META_TABLE_TAG + 3 * table_tag_w(k) +
            2 * (`HF_TAGE_CTR_W + `HF_TAGE_U_W);
      end
    end
  endfunction

  localparam META_TABLES_END = meta_table_lsb(TABLES);

  function [1:0] two_bit_step(input [1:0] value, input up);
    begin
      if (up) begin
        two_bit_step = (value == 2'd3) ? value : value + 2'd1;
      end else begin
        two_bit_step = (value == 2'd0) ? value : value - 2'd1;
      end
    end
  endfunction

  // F0: hashes and array reads
  wire [2*IDX_W-1:0] block = req_pc[WIN_W+:2*IDX_W];
  wire [BIM_W-1:0] f0_bim_idx = req_pc[WIN_W+:BIM_W];
  wire [TABLES*IDX_W-1:0] f0_idx;
  wire [TABLES*TAG_MAX-1:0] f0_tag;

  // F1 rows as read, F2 pipeline
  wire [TABLES*ROW_MAX-1:0] f1_row;
  wire [3:0] f1_bim_row;
  reg f1_valid_reg;
  reg [TABLES*IDX_W-1:0] f1_idx_reg;
  reg [TABLES*TAG_MAX-1:0] f1_tag_reg;
  reg [BIM_W-1:0] f1_bim_idx_reg;
  reg f2_valid_reg;
  reg [TABLES*IDX_W-1:0] f2_idx_reg;
  reg [BIM_W-1:0] f2_bim_idx_reg;
  reg [3:0] f2_bim_row_reg;

  // per-table fields are padded to the widest table and the padding is never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TABLES*TAG_MAX-1:0] f2_tag_reg;
  reg [TABLES*ROW_MAX-1:0] f2_row_reg;
  wire [TABLES*ROW_MAX-1:0] upd_row;
  /* verilator lint_on UNUSEDSIGNAL */

  // update writes
  wire [TABLES-1:0] upd_write;
  wire [TABLES*IDX_W-1:0] upd_idx;
  wire upd_bim_write;
  wire [3:0] upd_bim_row;
  wire [BIM_W-1:0] upd_bim_idx = upd_meta[META_BIM_IDX+:BIM_W];
  reg decay;
  reg decay_low_reg;

  wire init_tables = sweep_valid && sweep_idx[9:IDX_W] == {(10 - IDX_W) {1'b0}};

  // every update is accepted in its cycle; one without a table read trains nothing
  wire upd_go = upd_valid && upd_meta[META_READ];

  // F1 compare results, slot-major
  wire [SLOTS*TABLES-1:0] hit;
  wire [SLOTS*TABLES-1:0] ctr_taken;
  wire [SLOTS*TABLES-1:0] entry_new;

  // update decode, slot-major
  wire [SLOTS-1:0] upd_active;
  wire [SLOTS*TABLES-1:0] upd_cand;
  wire [SLOTS*TABLES-1:0] upd_free;
  wire [SLOTS*TABLES-1:0] upd_alloc;
  wire [SLOTS-1:0] upd_alloc_ok;
  wire [SLOTS-1:0] upd_fail;
  wire [TABLES*SLOTS-1:0] upd_cand_table;
  wire [TABLES*SLOTS-1:0] upd_free_table;
  wire [TABLES*SLOTS-1:0] upd_alloc_table;

  // training fields per slot
  wire [SLOTS-1:0] upd_prov_hit;
  wire [SLOTS*3-1:0] upd_prov_table;
  wire [SLOTS-1:0] upd_tage_pred;
  wire [SLOTS-1:0] upd_alt_pred;
  wire [SLOTS-1:0] upd_pred;

  genvar t;
  genvar s;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_table
      localparam LEN = table_len(t);
      localparam TAG_W = table_tag_w(t);
      localparam ENTRY_W = TAG_W + `HF_TAGE_CTR_W + `HF_TAGE_U_W;
      localparam ROW_BITS = 2 * ENTRY_W;
      localparam META_LSB = meta_table_lsb(t);
      localparam META_ROW = META_LSB + META_TABLE_TAG + TAG_W;

      // index and tag hashes
      wire [`HF_PHIST_W-1:0] path;
      if (LEN < `HF_PHIST_W) begin : g_short_path
        assign path = {{(`HF_PHIST_W - LEN) {1'b0}}, req_phist[LEN-1:0]};
      end else begin : g_full_path
        assign path = req_phist;
      end
      // the upper bits of the shifted path are zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`HF_PHIST_W-1:0] path_high = path >> IDX_W;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [IDX_W-1:0] path_fold = path[IDX_W-1:0] ^ path_high[IDX_W-1:0];
      assign f0_idx[IDX_W*t+:IDX_W] = block[IDX_W-1:0] ^ block[2*IDX_W-1:IDX_W] ^
          req_fold_idx[IDX_W*t+:IDX_W] ^ path_fold;
      wire [TAG_W-1:0] tag = block[TAG_W-1:0] ^ req_fold_tag1[TAG_MAX*t+:TAG_W] ^
          {req_fold_tag2[TAG_MAX*t+:TAG_W-1], 1'b0};
      if (TAG_W < TAG_MAX) begin : g_tag_pad
        assign f0_tag[TAG_MAX*t+:TAG_MAX] = {{(TAG_MAX - TAG_W) {1'b0}}, tag};
        assign f1_row[ROW_MAX*t+ROW_BITS+:ROW_MAX-ROW_BITS] = {(ROW_MAX - ROW_BITS) {1'b0}};
      end else begin : g_tag_full
        assign f0_tag[TAG_MAX*t+:TAG_MAX] = tag;
      end

      hf_tage_table #(
          .TAG_W(TAG_W)
      ) u_table (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (sweep_valid),
          .init_valid (init_tables),
          .init_addr  (sweep_idx[IDX_W-1:0]),
          .rd_valid   (req_valid),
          .rd_idx     (f0_idx[IDX_W*t+:IDX_W]),
          .rd_row     (f1_row[ROW_MAX*t+:ROW_BITS]),
          .wr_valid   (upd_write[t]),
          .wr_idx     (upd_idx[IDX_W*t+:IDX_W]),
          .wr_row     (upd_row[ROW_MAX*t+:ROW_BITS]),
          .decay_valid(decay),
          .decay_low  (decay_low_reg)
      );

      // F2 metadata fields of this table
      assign resp_meta[META_LSB+META_TABLE_IDX+:IDX_W] = f2_idx_reg[IDX_W*t+:IDX_W];
      if (IDX_W < META_TABLE_TAG) begin : g_idx_pad
        assign resp_meta[META_LSB+IDX_W+:META_TABLE_TAG-IDX_W] = {(META_TABLE_TAG - IDX_W) {1'b0}};
      end
      assign resp_meta[META_LSB+META_TABLE_TAG+:TAG_W] = f2_tag_reg[TAG_MAX*t+:TAG_W];
      assign resp_meta[META_ROW+:ROW_BITS] = f2_row_reg[ROW_MAX*t+:ROW_BITS];

      // training of this table
      hf_tage_train #(
          .TABLE(t),
          .TAG_W(TAG_W)
      ) u_train (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (sweep_valid),
          .upd_active    (upd_active),
          .upd_taken     (upd_taken),
          .upd_prov_hit  (upd_prov_hit),
          .upd_prov_table(upd_prov_table),
          .upd_pred      (upd_tage_pred),
          .upd_alt_pred  (upd_alt_pred),
          .upd_dir       (upd_pred),
          .upd_idx       (upd_idx[IDX_W*t+:IDX_W]),
          .upd_tag       (upd_meta[META_LSB+META_TABLE_TAG+:TAG_W]),
          .upd_row_read  (upd_meta[META_ROW+:ROW_BITS]),
          .cand          (upd_cand_table[SLOTS*t+:SLOTS]),
          .free          (upd_free_table[SLOTS*t+:SLOTS]),
          .alloc         (upd_alloc_table[SLOTS*t+:SLOTS]),
          .fail          (upd_fail),
          .decay         (decay),
          .decay_low     (decay_low_reg),
          .wr_valid      (upd_write[t]),
          .wr_row        (upd_row[ROW_MAX*t+:ROW_BITS])
      );

      assign upd_idx[IDX_W*t+:IDX_W] = upd_meta[META_LSB+META_TABLE_IDX+:IDX_W];

      // slot-major views of the allocation vectors
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        wire [ENTRY_W-1:0] entry = f1_row[ROW_MAX*t+ENTRY_W*s+:ENTRY_W];
        assign hit[TABLES*s+t] = entry[ENTRY_W-1:5] == f1_tag_reg[TAG_MAX*t+:TAG_W];
        assign ctr_taken[TABLES*s+t] = entry[4];
        assign entry_new[TABLES*s+t] = (entry[4:2] == 3'd3 || entry[4:2] == 3'd4) &&
            entry[1:0] == 2'd0;
        assign upd_cand[TABLES*s+t] = upd_cand_table[SLOTS*t+s];
        assign upd_free[TABLES*s+t] = upd_free_table[SLOTS*t+s];
        assign upd_alloc_table[SLOTS*t+s] = upd_alloc[TABLES*s+t];
      end

      if (ROW_BITS < ROW_MAX) begin : g_row_pad
        assign upd_row[ROW_MAX*t+ROW_BITS+:ROW_MAX-ROW_BITS] = {(ROW_MAX - ROW_BITS) {1'b0}};
      end
    end
  endgenerate

  hf_tage_bim u_bim (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (sweep_valid),
      .init_valid(sweep_valid),
      .init_addr (sweep_idx),
      .rd_valid  (req_valid),
      .rd_idx    (f0_bim_idx),
      .rd_row    (f1_bim_row),
      .wr_valid  (upd_bim_write),
      .wr_idx    (upd_bim_idx),
      .wr_row    (upd_bim_row)
  );

  // F1 and F2 registers
  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= req_valid;
      f2_valid_reg <= f1_valid_reg;
    end
  end

  // use-alt-on-new-alloc counter, read with the tables
  reg [3:0] use_alt_reg;
  reg f1_use_alt_reg;

  always @(posedge clk) begin
    if (req_valid) begin
      f1_idx_reg <= f0_idx;
      f1_tag_reg <= f0_tag;
      f1_bim_idx_reg <= f0_bim_idx;
      f1_use_alt_reg <= use_alt_reg[3];
    end
    if (f1_valid_reg) begin
      f2_idx_reg <= f1_idx_reg;
      f2_tag_reg <= f1_tag_reg;
      f2_bim_idx_reg <= f1_bim_idx_reg;
      f2_row_reg <= f1_row;
      f2_bim_row_reg <= f1_bim_row;
    end
  end

  // Provider, alternate and direction are found in F1 on the rows as read and held for F2,
  // so that the F2 outputs leave flops.
  wire [SLOTS-1:0] f1_prov_hit;
  wire [SLOTS*3-1:0] f1_prov_table;
  wire [SLOTS-1:0] f1_alt_hit;
  wire [SLOTS*3-1:0] f1_alt_table;
  wire [SLOTS-1:0] f1_pred;
  wire [SLOTS-1:0] f1_alt_pred;
  wire [SLOTS-1:0] f1_prov_new;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_select
      hf_tage_select #(
          .TABLES(TABLES)
      ) u_select (
          .hit       (hit[TABLES*s+:TABLES]),
          .ctr_taken (ctr_taken[TABLES*s+:TABLES]),
          .entry_new (entry_new[TABLES*s+:TABLES]),
          .bim_pred  (f1_bim_row[2*s+1]),
          .prov_hit  (f1_prov_hit[s]),
          .prov_table(f1_prov_table[3*s+:3]),
          .prov_pred (f1_pred[s]),
          .prov_new  (f1_prov_new[s]),
          .alt_hit   (f1_alt_hit[s]),
          .alt_table (f1_alt_table[3*s+:3]),
          .alt_pred  (f1_alt_pred[s])
      );
    end
  endgenerate

  // a weak provider with no usefulness may give way to the alternate
  wire [SLOTS-1:0] f1_alt_used = f1_prov_new & {SLOTS{f1_use_alt_reg}};
  wire [SLOTS-1:0] f1_tage_dir = (f1_alt_used & f1_alt_pred) | (~f1_alt_used & f1_pred);

  reg [SLOTS-1:0] f2_prov_hit_reg;
  reg [SLOTS*3-1:0] f2_prov_table_reg;
  reg [SLOTS-1:0] f2_alt_hit_reg;
  reg [SLOTS*3-1:0] f2_alt_table_reg;
  reg [SLOTS-1:0] f2_pred_reg;
  reg [SLOTS-1:0] f2_alt_pred_reg;
  reg [SLOTS-1:0] f2_prov_new_reg;
  reg [SLOTS-1:0] f2_alt_used_reg;
  reg [SLOTS-1:0] f2_tage_dir_reg;

  always @(posedge clk) begin
    if (f1_valid_reg) begin
      f2_prov_hit_reg <= f1_prov_hit;
      f2_prov_table_reg <= f1_prov_table;
      f2_alt_hit_reg <= f1_alt_hit;
      f2_alt_table_reg <= f1_alt_table;
      f2_pred_reg <= f1_pred;
      f2_alt_pred_reg <= f1_alt_pred;
      f2_prov_new_reg <= f1_prov_new;
      f2_alt_used_reg <= f1_alt_used;
      f2_tage_dir_reg <= f1_tage_dir;
    end
  end

  assign resp_taken = f2_tage_dir_reg;
  assign resp_provided = f2_prov_hit_reg;

  // statistical corrector on the T1 to T3 index folds
  wire [2*SLOTS-1:0] sc_flip;
  wire [SC_META_W-1:0] sc_meta;
  // the sums are seen by the monitors only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS*2*9-1:0] sc_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOTS-1:0] upd_sc_dir;

  hf_tage_sc u_sc (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweep_valid),
      .sweep_idx(sweep_idx),
      .req_valid(req_valid),
      .req_pc(req_pc),
      .req_fold(req_fold_idx[0+:3*IDX_W]),
      .resp_sum(sc_sum),
      .resp_flip(sc_flip),
      .resp_meta(sc_meta),
      .upd_valid(upd_go),
      .upd_mask(upd_mask),
      .upd_taken(upd_taken),
      .upd_pred(upd_pred),
      .upd_meta(upd_meta[META_SC+:SC_META_W])
  );

  // loop predictor on the block start carried down the pipeline, its tags compared at F1
  wire [`HF_VA_W-1:0] parcel_fold = {{(`HF_VA_W - 13 - OFF_W) {1'b0}}, req_pc[OFF_W:1], 13'd0};
  reg [`HF_VA_W-1:0] f1_start_reg;
  reg [`HF_VA_W-1:0] f2_start_reg;
  always @(posedge clk) begin
    if (req_valid) begin
      f1_start_reg <= req_pc ^ parcel_fold;
    end
    if (f1_valid_reg) begin
      f2_start_reg <= f1_start_reg;
    end
  end

  wire [SLOTS-1:0] sc_dir;
  wire [OFFS-1:0] loop_off_used;
  wire [OFFS-1:0] loop_off_taken;
  wire [LOOP_META_W-1:0] loop_meta;
  // the per-slot results are seen by the monitors only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOTS-1:0] loop_hit;
  wire [SLOTS-1:0] loop_used;
  wire [SLOTS-1:0] loop_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  hf_tage_loop u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweep_valid),
      .req_valid(f2_valid_reg),
      .req_pc(f2_start_reg),
      .req_slot_off(f2_slot_off),
      .f1_valid(f1_valid_reg),
      .f1_pc(f1_start_reg),
      .resp_hit(loop_hit),
      .resp_used(loop_used),
      .resp_taken(loop_taken),
      .resp_meta(loop_meta),
      .resp_off_used(loop_off_used),
      .resp_off_taken(loop_off_taken),
      .spec_valid(f2_valid_reg && f2_keep),
      .spec_ptr(f2_ptr),
      .spec_mask(f2_hist_mask),
      .spec_taken(resp_final),
      .rep_valid(rep_valid),
      .rep_clear(rep_clear),
      .rep_ptr(rep_ptr),
      .rep_cnt(rep_cnt),
      .rep_bits(rep_bits),
      .upd_valid(upd_go),
      .upd_mask(upd_mask),
      .upd_taken(upd_taken),
      .upd_final(upd_sc_dir),
      .upd_meta(upd_meta[META_LOOP+:LOOP_META_W])
  );

  // TAGE-SC and TAGE-SC-L directions
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_final
      assign sc_dir[s] = f2_tage_dir_reg[s] ^ sc_flip[2*s+f2_tage_dir_reg[s]];
      assign upd_pred[s] = upd_meta[META_ALT_USED+s] ?
          upd_meta[META_SLOT_LSB+META_SLOT_W*s+META_ALT_PRED] :
          upd_meta[META_SLOT_LSB+META_SLOT_W*s+META_PRED];
      assign upd_sc_dir[s] = upd_pred[s] ^ upd_meta[META_SC+SC_META_FLIP+2*s+upd_pred[s]];
    end
  endgenerate

  // The final direction is formed for every offset a slot can have, and the BTB slot offset,
  // which arrives late, selects it.
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_resp_final
      wire [OFFS-1:0] final_by_offset = (loop_off_used & loop_off_taken) |
          (~loop_off_used & {OFFS{sc_dir[s]}});
      assign resp_final[s] = final_by_offset[f2_slot_off[OFF_W*s+:OFF_W]];
    end
  endgenerate

  assign resp_meta[META_READ] = f2_valid_reg;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot_meta
      localparam SLOT_LSB = META_SLOT_LSB + META_SLOT_W * s;
      assign resp_meta[SLOT_LSB+META_PROV_HIT] = f2_prov_hit_reg[s];
      assign resp_meta[SLOT_LSB+META_PROV_TABLE+:3] = f2_prov_table_reg[3*s+:3];
      assign resp_meta[SLOT_LSB+META_ALT_HIT] = f2_alt_hit_reg[s];
      assign resp_meta[SLOT_LSB+META_ALT_TABLE+:3] = f2_alt_table_reg[3*s+:3];
      assign resp_meta[SLOT_LSB+META_PRED] = f2_pred_reg[s];
      assign resp_meta[SLOT_LSB+META_ALT_PRED] = f2_alt_pred_reg[s];
    end
  endgenerate
  assign resp_meta[META_BIM_IDX+:BIM_W] = f2_bim_idx_reg;
  assign resp_meta[META_BIM_ROW+:4] = f2_bim_row_reg;
  generate
    if (META_TABLES_END < META_NEW) begin : g_table_meta_pad
      assign resp_meta[META_TABLES_END+:META_NEW-META_TABLES_END] =
          {(META_NEW - META_TABLES_END) {1'b0}};
    end
  endgenerate
  assign resp_meta[META_NEW+:SLOTS] = f2_prov_new_reg;
  assign resp_meta[META_ALT_USED+:SLOTS] = f2_alt_used_reg;
  assign resp_meta[META_SC+:SC_META_W] = sc_meta;
  assign resp_meta[META_LOOP+:LOOP_META_W] = loop_meta;
  assign resp_meta[META_W-1:META_END] = {(META_W - META_END) {1'b0}};

  // update: allocation choice and bimodal per slot
  wire [SLOTS-1:0] bim_touch;
  wire bim_fwd_hit;
  wire [3:0] bim_fwd_row;
  wire [3:0] bim_old = bim_fwd_hit ? bim_fwd_row : upd_meta[META_BIM_ROW+:4];

  hf_tage_fwd #(
      .IDX_W (BIM_W),
      .DATA_W(4),
      .DEPTH (FWD_DEPTH)
  ) u_bim_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (sweep_valid),
      .push_valid (upd_bim_write),
      .push_idx   (upd_bim_idx),
      .push_data  (upd_bim_row),
      .clear_valid(1'b0),
      .clear_mask (4'b0000),
      .look_idx   (upd_bim_idx),
      .look_hit   (bim_fwd_hit),
      .look_data  (bim_fwd_row)
  );

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot_update
      wire [TABLES-1:0] cand = upd_cand[TABLES*s+:TABLES];
      wire [TABLES-1:0] free = upd_free[TABLES*s+:TABLES];
      assign upd_active[s] = upd_go && upd_mask[s];
      localparam SLOT_LSB = META_SLOT_LSB + META_SLOT_W * s;
      assign upd_prov_hit[s] = upd_meta[SLOT_LSB+META_PROV_HIT];
      assign upd_prov_table[3*s+:3] = upd_meta[SLOT_LSB+META_PROV_TABLE+:3];
      assign upd_tage_pred[s] = upd_meta[SLOT_LSB+META_PRED];
      assign upd_alt_pred[s] = upd_meta[SLOT_LSB+META_ALT_PRED];
      assign upd_alloc[TABLES*s+:TABLES] = free & (~free + 1'b1);
      assign upd_alloc_ok[s] = |free;
      assign upd_fail[s] = |cand && !(|free);
      assign bim_touch[s] = upd_active[s] && !upd_prov_hit[s];
      assign upd_bim_row[2*s+:2] = bim_touch[s] ? two_bit_step(
          bim_old[2*s+:2], upd_taken[s]
      ) : bim_old[2*s+:2];
    end
  endgenerate

  assign upd_bim_write = |bim_touch;

  // allocation-failure counter, slot 0 first
  // A decay is applied after the row writes of its own update, so those rows lose the plane too.
  reg [7:0] fail_count_reg;
  reg [7:0] fail_count;
  integer step_slot;
  always @* begin
    fail_count = fail_count_reg;
    decay = 1'b0;
    for (step_slot = 0; step_slot < SLOTS; step_slot = step_slot + 1) begin
      if (upd_active[step_slot] && upd_alloc_ok[step_slot]) begin
        fail_count = (fail_count == 8'd0) ? fail_count : fail_count - 8'd1;
      end else if (upd_active[step_slot] && upd_fail[step_slot]) begin
        if (fail_count == 8'd254) begin
          fail_count = 8'd0;
          decay = 1'b1;
        end else begin
          fail_count = fail_count + 8'd1;
        end
      end
    end
  end

  // use-alt counter, slot 0 first
  reg [3:0] use_alt_next;
  always @* begin : use_alt_update
    integer slot;
    reg [META_SLOT_W-1:0] fields;
    use_alt_next = use_alt_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      fields = upd_meta[META_SLOT_LSB+META_SLOT_W*slot+:META_SLOT_W];
      if (upd_active[slot] && upd_meta[META_NEW+slot] && fields[META_ALT_PRED] != fields[META_PRED]) begin
        if (fields[META_ALT_PRED] == upd_taken[slot]) begin
          use_alt_next = (use_alt_next == 4'd15) ? use_alt_next : use_alt_next + 4'd1;
        end else begin
          use_alt_next = (use_alt_next == 4'd0) ? use_alt_next : use_alt_next - 4'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      use_alt_reg <= 4'd8;
    end else begin
      use_alt_reg <= use_alt_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      fail_count_reg <= 8'd0;
      decay_low_reg  <= 1'b0;
    end else begin
      fail_count_reg <= fail_count;
      if (decay) begin
        decay_low_reg <= !decay_low_reg;
      end
    end
  end

endmodule
