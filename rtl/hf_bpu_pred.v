`include "hf_defs.vh"

module hf_bpu_pred (
    input wire clk,
    input wire rst_n,
    input wire sweeping,
    input wire [9:0] sweep_idx,
    input wire issue_valid,
    input wire [`HF_BPU_REC_W-1:0] issue_rec,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire rd_early,
    input wire [`HF_FTQ_PTR_W-1:0] rd_early_ptr,
    input wire rd_base_valid,
    input wire rd_base_all,
    input wire rd_base_keep,
    input wire [`HF_FTQ_PTR_W-1:0] rd_base_ptr,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] fold_idx,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag1,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag2,
    input wire [`HF_PHIST_W-1:0] phist,
    // without ITTAGE the folds are a single bit that is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_ITTAGE_FOLDS_BUS_W-1:0] itt_folds,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire loop_rep_valid,
    input wire loop_rep_clear,
    input wire [`HF_FTQ_PTR_W-1:0] loop_rep_ptr,
    input wire [1:0] loop_rep_cnt,
    input wire [1:0] loop_rep_bits,
    input wire [`HF_VA_W-1:0] ras_top,
    input wire ras_live,
    output wire f2_valid,
    output wire f1_live,
    output wire [`HF_FTQ_PTR_W-1:0] f1_ptr,
    output wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    output wire [`HF_VA_W-1:0] f2_pc,
    output wire [`HF_OFF_W-1:0] f2_end,
    output wire f2_taken,
    output wire [`HF_VA_W-1:0] f2_target,
    output wire [`HF_CFI_W-1:0] f2_cfi,
    output wire [1:0] f2_hcnt,
    output wire [1:0] f2_hbits,
    output wire [`HF_BTB_SLOTS-1:0] f2_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] f2_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] f2_slot_cfi,
    output wire [`HF_BPU_META_W-1:0] f2_meta,
    output wire f2_btb_miss,
    output wire ras_op_push,
    output wire ras_op_pop,
    output wire [`HF_VA_W-1:0] ras_op_push_addr,
    output wire ub_wr_valid,
    output wire ub_wr_way_valid,
    output wire [1:0] ub_wr_way,
    output wire ub_wr_has_br,
    output wire ub_wr_has_ind,
    output wire ub_wr_has_ret,
    output wire ovr_pending,
    output wire ovr_shape,
    output wire [`HF_FTQ_PTR_W-1:0] ovr_ptr,
    output wire [`HF_OFF_W-1:0] ovr_end,
    output wire ovr_taken,
    output wire [`HF_VA_W-1:0] ovr_target,
    output wire ovr_ovf,
    output wire [`HF_CFI_W-1:0] ovr_cfi,
    output wire [1:0] ovr_hcnt,
    output wire [1:0] ovr_hbits,
    output wire ovr_fire,
    output wire ovr_way_valid,
    output wire [1:0] ovr_way,
    input wire tr_valid,
    output wire tr_ready,
    input wire [`HF_VA_W-1:0] tr_start_pc,
    input wire [`HF_OFF_W-1:0] tr_end,
    input wire tr_taken,
    input wire [`HF_VA_W-1:0] tr_target,
    input wire [`HF_CFI_W-1:0] tr_cfi,
    input wire [`HF_BTB_SLOTS-1:0] tr_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_slot_cfi,
    input wire [`HF_BTB_SLOTS-1:0] tr_pd_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_pd_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_pd_cfi,
    input wire [`HF_BTB_SLOTS-1:0] tr_pd_rvc,
    input wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] tr_pd_target,
    input wire tr_next_way_valid,
    input wire [1:0] tr_next_way,
    // the metadata is wider than what the tables return
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_BPU_META_W-1:0] tr_meta
    // verilator lint_on UNUSEDSIGNAL
);

  localparam VA_W = `HF_VA_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam OFF_W = `HF_OFF_W;
  localparam WIN_W = `HF_WIN_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam TAGE_META_W = `HF_TAGE_META_W;
  localparam BTB_META_W = `HF_BTB_META_W;
  localparam ITT_META_W = `HF_ITTAGE_META_W;
  localparam OWN_META_W = `HF_BPU_OWN_META_W;
  localparam ITT_ON = `HF_ITTAGE_TABLES != 0;
  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};

  `include "hf_ftq_ptr.vh"
  `include "hf_bpu_rec.vh"
  `include "hf_bpu_start.vh"

  function is_call;
    input [CFI_W-1:0] cfi;
    begin
      is_call = cfi == `HF_CFI_CALL || cfi == `HF_CFI_ICALL;
    end
  endfunction

  // The start parcel is folded into the block address that indexes the
  // direction and indirect tables, so the blocks of one window get their own
  // rows. A block starting at parcel 0 keeps its plain address.
  function [VA_W-1:0] block_addr;
    input [VA_W-1:0] pc;
    begin
      block_addr = pc ^ {{(VA_W - 13 - OFF_W) {1'b0}}, pc[OFF_W:1], 13'd0};
    end
  endfunction

  // address of the parcel after the one that ends a block
  function [VA_W-1:0] return_addr;
    input [VA_W-WIN_W-1:0] window;
    input [OFF_W-1:0] last;
    begin
      return_addr = {window, {WIN_W{1'b0}}} +
          {{(VA_W - OFF_W - 2) {1'b0}}, {1'b0, last} + {{OFF_W{1'b0}}, 1'b1}, 1'b0};
    end
  endfunction

  // discard test against this cycle's redirect
  function discarded;
    input [PTR_W-1:0] ptr;
    begin
      discarded = rd_valid && (rd_all || younger(ptr, rd_ptr) || (ptr == rd_ptr && !rd_keep));
    end
  endfunction

  // F1 and F2 stages

  reg s1_valid_reg;
  reg [REC_W-1:0] s1_rec_reg;
  reg s2_valid_reg;
  reg [REC_W-1:0] s2_rec_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue_valid;
      s2_valid_reg <= f1_live;
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      s1_rec_reg <= issue_rec;
    end
    if (s1_valid_reg) begin
      s2_rec_reg <= s1_rec_reg;
    end
  end

  assign f1_ptr  = s1_rec_reg[R_PTR+:PTR_W];
  assign f1_live = s1_valid_reg && !discarded(f1_ptr);
  wire [PTR_W-1:0] s2_ptr = s2_rec_reg[R_PTR+:PTR_W];
  wire [VA_W-1:0] s2_pc = s2_rec_reg[R_PC+:VA_W];
  wire s2_bad = s2_rec_reg[R_BAD];
  wire s2_tage = s2_rec_reg[R_TAGE];
  wire s2_hit = s2_rec_reg[R_HIT];
  wire s2_itt = ITT_ON && !s2_bad && !(s2_hit && !s2_rec_reg[R_HAS_IND]);
  wire [OFF_W-1:0] s2_start = s2_pc[1+:OFF_W];

  // The F2 block is tested against the early redirect and against the rest of the
  // broadcast apart, and the early redirect's take selects last, because it waits for
  // the FTQ read and f2_valid drives the FTQ write and the delivery stage.
  wire s2_drop_early = younger(s2_ptr, rd_early_ptr);
  wire s2_drop_base = rd_base_valid && (rd_base_all || younger(s2_ptr, rd_base_ptr) ||
      (s2_ptr == rd_base_ptr && !rd_base_keep));
  wire s2_live = s2_valid_reg && !(rd_early ? s2_drop_early : s2_drop_base);

  // table responses
  wire btb_hit;
  // the hit way and provider flags travel in the metadata
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] btb_way;
  // verilator lint_on UNUSEDSIGNAL
  wire [SLOTS-1:0] btb_slot_valid;
  wire [SLOTS*OFF_W-1:0] btb_slot_off;
  wire [SLOTS*CFI_W-1:0] btb_slot_cfi;
  wire [SLOTS-1:0] btb_slot_rvc;
  wire [SLOTS*VA_W-1:0] btb_slot_target;
  wire [SLOTS-1:0] btb_slot_tway_valid;
  wire [SLOTS*2-1:0] btb_slot_tway;
  wire btb_ft_way_valid;
  wire [1:0] btb_ft_way;
  wire btb_cut;
  wire [BTB_META_W-1:0] btb_meta;
  wire [SLOTS-1:0] tage_final;
  // the TAGE direction alone, the provider flags and the ITTAGE hit are seen by the monitors only
  // verilator lint_off UNUSEDSIGNAL
  wire [SLOTS-1:0] tage_taken;
  wire [SLOTS-1:0] tage_provided;
  // verilator lint_on UNUSEDSIGNAL
  wire [TAGE_META_W-1:0] tage_meta;
  wire itt_hit;
  wire itt_alt_hit;
  wire [VA_W-1:0] itt_row_target;
  wire [ITT_META_W-1:0] itt_row_meta;

  // final prediction
  reg [SLOTS-1:0] cons;
  reg [SLOTS-1:0] slot_br;
  reg [SLOTS-1:0] slot_ind;
  reg [SLOTS-1:0] slot_ret;
  reg [SLOTS-1:0] slot_taken;
  reg [OFF_W-1:0] slot_last[0:SLOTS-1];
  reg [CFI_W-1:0] kind;
  always @* begin : f2_slots
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      kind = btb_slot_cfi[i*CFI_W+:CFI_W];
      cons[i] = !s2_bad && btb_slot_valid[i] && btb_slot_off[i*OFF_W+:OFF_W] >= s2_start;
      slot_br[i] = kind == `HF_CFI_BR;
      slot_ind[i] = kind == `HF_CFI_JALR || kind == `HF_CFI_ICALL;
      slot_ret[i] = kind == `HF_CFI_RET;
      slot_taken[i] = cons[i] && (!slot_br[i] || (s2_tage && tage_final[i]));
      slot_last[i] = btb_slot_off[i*OFF_W+:OFF_W] + {{(OFF_W - 1) {1'b0}}, !btb_slot_rvc[i]};
    end
  end

  wire exit0 = slot_taken[0];
  wire exit1 = !slot_taken[0] && slot_taken[1];
  wire fin_taken = exit0 || exit1;
  wire exit_sel = exit1;

  // The not-taken end and fall-through depend on the BTB response alone, so
  // they are formed in parallel with the direction.
  wire nt_cut = !s2_bad && btb_cut && cons[1] && slot_last[1] != LAST_PARCEL;
  wire [OFF_W-1:0] nt_end = nt_cut ? slot_last[1] : LAST_PARCEL;
  wire [VA_W-1:0] next_win = next_window(s2_pc);
  wire [VA_W-1:0] fall_through = nt_cut ? {s2_pc[VA_W-1:WIN_W], slot_last[1] + 1'b1, 1'b0} :
      next_win;
  wire [OFF_W-1:0] fin_end = exit0 ? slot_last[0] : exit1 ? slot_last[1] : nt_end;
  wire [CFI_W-1:0] fin_cfi = exit0 ? btb_slot_cfi[0+:CFI_W] : exit1 ? btb_slot_cfi[CFI_W+:CFI_W] :
      `HF_CFI_NONE;
  wire fin_ret = fin_cfi == `HF_CFI_RET;
  // ITTAGE base: the first considered indirect slot, the exit whenever an indirect jump is
  wire itt_base_sel = !(cons[0] && slot_ind[0]);
  wire [VA_W-1:1] itt_base = btb_slot_target[itt_base_sel*VA_W+1+:VA_W-1];

  // The ITTAGE provider leaves flops, and the BTB target takes its place when no table hits.
  // The metadata keeps the predicted target and whether the alternate agrees with it.
  wire [VA_W-1:0] itt_target = itt_hit ? itt_row_target : {itt_base, 1'b0};
  wire itt_alt_same = itt_hit && (itt_alt_hit ? itt_row_meta[`HF_ITTAGE_META_ALT_SAME] :
      itt_base == itt_row_target[VA_W-1:1]);
  reg [ITT_META_W-1:0] itt_meta;
  always @* begin
    itt_meta = itt_row_meta;
    itt_meta[`HF_ITTAGE_META_ALT_SAME] = itt_alt_same;
    itt_meta[`HF_ITTAGE_META_TARGET+:VA_W-1] = itt_target[VA_W-1:1];
  end

  // The target of each slot is formed before the direction is known, which then selects
  // one of them or the fall-through. A return with no live stack entry keeps the target of
  // its BTB slot.
  wire [SLOTS*VA_W-1:0] slot_target;
  genvar gt;
  generate
    for (gt = 0; gt < SLOTS; gt = gt + 1) begin : g_slot_target
      assign slot_target[gt*VA_W+:VA_W] = (slot_ret[gt] && ras_live) ? ras_top :
          (slot_ind[gt] && s2_itt) ? itt_target : btb_slot_target[gt*VA_W+:VA_W];
    end
  endgenerate
  wire [VA_W-1:0] fin_target = ({VA_W{exit0}} & slot_target[0+:VA_W]) |
      ({VA_W{exit1}} & slot_target[VA_W+:VA_W]) | ({VA_W{!fin_taken}} & fall_through);

  // history bits of the branches up to the exit, in parcel order
  wire hist0 = cons[0] && slot_br[0];
  wire hist1 = cons[1] && slot_br[1] && !exit0;
  wire [1:0] fin_hcnt = {1'b0, hist0} + {1'b0, hist1};
  wire [1:0] fin_hbits = (hist0 && hist1) ? {slot_taken[1], slot_taken[0]} :
      hist0 ? {1'b0, slot_taken[0]} : hist1 ? {1'b0, slot_taken[1]} : 2'd0;

  wire fin_has_br = hist0 || hist1;
  // an indirect slot after a taken branch still marks the block, so its exit iteration reads ITTAGE
  wire fin_has_ind = (cons[0] && slot_ind[0]) || (cons[1] && slot_ind[1]);
  wire fin_has_ret = (cons[0] && slot_ret[0]) || (cons[1] && slot_ret[1] && !exit0);

  // return address after each possible end, selected with the end
  wire [VA_W-WIN_W-1:0] s2_window = s2_pc[VA_W-1:WIN_W];
  wire [VA_W-1:0] fin_ret_addr = exit0 ? return_addr(s2_window, slot_last[0]) :
      exit1 ? return_addr(s2_window, slot_last[1]) : return_addr(s2_window, nt_end);

  // icache way of the following block
  assign ub_wr_way_valid = fin_taken ? btb_slot_tway_valid[exit_sel] : btb_ft_way_valid;
  assign ub_wr_way = fin_taken ? btb_slot_tway[exit_sel*2+:2] : btb_ft_way;

  // 48-bit overflow of the next start, as F0 saw it and as F2 finds it
  wire [VA_W-1:0] rec_target = s2_rec_reg[R_TARGET+:VA_W];
  wire rec_relative = relative(s2_rec_reg[R_TAKEN], s2_rec_reg[R_CFI+:CFI_W]);
  wire rec_ovf = rec_relative && overflow48(s2_pc[VA_W-1], rec_target[VA_W-1-:2]);
  // formed per slot from the BTB response, so only the exit select follows the direction
  wire [SLOTS-1:0] slot_ovf;
  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot_ovf
      wire [1:0] target_top = btb_slot_target[(gs+1)*VA_W-1-:2];
      wire slot_relative = relative(1'b1, btb_slot_cfi[gs*CFI_W+:CFI_W]);
      assign slot_ovf[gs] = slot_relative && overflow48(s2_pc[VA_W-1], target_top);
    end
  endgenerate
  wire ft_ovf = overflow48(s2_pc[VA_W-1], fall_through[VA_W-1-:2]);
  wire fin_ovf = fin_taken ? slot_ovf[exit_sel] : ft_ovf;

  // override when F0 saw a different block, compared for each exit ahead of the direction
  wire [SLOTS-1:0] slot_differs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot_differs
      assign slot_differs[gs] = rec_ovf != slot_ovf[gs] || rec_target != slot_target[gs*VA_W+:VA_W];
    end
  endgenerate
  wire ft_differs = rec_ovf != ft_ovf || rec_target != fall_through;
  wire target_differs = exit0 ? slot_differs[0] : exit1 ? slot_differs[1] : ft_differs;
  // F0 keeps the stack operation of each issued block for the returns behind it, so a stale
  // exit kind (a jump patched into a call) is overridden as well.
  wire [CFI_W-1:0] rec_cfi = s2_rec_reg[R_CFI+:CFI_W];
  wire rec_push = s2_rec_reg[R_TAKEN] && (rec_cfi == `HF_CFI_CALL || rec_cfi == `HF_CFI_ICALL);
  wire rec_pop = s2_rec_reg[R_TAKEN] && rec_cfi == `HF_CFI_RET;
  wire fin_push = fin_taken && (fin_cfi == `HF_CFI_CALL || fin_cfi == `HF_CFI_ICALL);
  wire op_differs = rec_push != fin_push || rec_pop != (fin_taken && fin_ret);
  wire differs = s2_rec_reg[R_END+:OFF_W] != fin_end || s2_rec_reg[R_TAKEN] != fin_taken ||
      target_differs ||
      s2_rec_reg[R_HCNT+:2] != fin_hcnt || s2_rec_reg[R_HBITS+:2] != fin_hbits || op_differs;
  wire flags_differ = s2_rec_reg[R_HAS_BR] != fin_has_br ||
      s2_rec_reg[R_HAS_IND] != fin_has_ind || s2_rec_reg[R_HAS_RET] != fin_has_ret;
  wire override_fire = s2_live && !s2_bad && differs && !rd_valid;
  // the end, direction or taken target changes, which a loop-buffer record cannot follow
  wire shape_differs = s2_rec_reg[R_END+:OFF_W] != fin_end || s2_rec_reg[R_TAKEN] != fin_taken ||
      (fin_taken && target_differs);

  reg ovr_pending_reg;
  reg ovr_shape_reg;
  reg [PTR_W-1:0] ovr_ptr_reg;
  reg [OFF_W-1:0] ovr_end_reg;
  reg ovr_taken_reg;
  reg [VA_W-1:0] ovr_target_reg;
  reg ovr_ovf_reg;
  reg [CFI_W-1:0] ovr_cfi_reg;
  reg [1:0] ovr_hcnt_reg;
  reg [1:0] ovr_hbits_reg;
  reg ovr_way_valid_reg;
  reg [1:0] ovr_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ovr_pending_reg <= 1'b0;
    end else begin
      ovr_pending_reg <= override_fire;
    end
  end

  always @(posedge clk) begin
    if (override_fire) begin
      ovr_shape_reg <= shape_differs;
      ovr_ptr_reg <= s2_ptr;
      ovr_end_reg <= fin_end;
      ovr_taken_reg <= fin_taken;
      ovr_target_reg <= fin_target;
      ovr_ovf_reg <= fin_ovf;
      ovr_cfi_reg <= fin_cfi;
      ovr_hcnt_reg <= fin_hcnt;
      ovr_hbits_reg <= fin_hbits;
      ovr_way_valid_reg <= ub_wr_way_valid;
      ovr_way_reg <= ub_wr_way;
    end
  end

  assign ovr_pending = ovr_pending_reg;
  assign ovr_shape = ovr_shape_reg;
  assign ovr_ptr = ovr_ptr_reg;
  assign ovr_end = ovr_end_reg;
  assign ovr_taken = ovr_taken_reg;
  assign ovr_target = ovr_target_reg;
  assign ovr_ovf = ovr_ovf_reg;
  assign ovr_cfi = ovr_cfi_reg;
  assign ovr_hcnt = ovr_hcnt_reg;
  assign ovr_hbits = ovr_hbits_reg;
  assign ovr_fire = override_fire;
  assign ovr_way_valid = ovr_way_valid_reg;
  assign ovr_way = ovr_way_reg;

  // FTQ write
  assign f2_valid = s2_live;
  assign f2_ptr = s2_ptr;
  assign f2_pc = s2_pc;
  assign f2_end = fin_end;
  assign f2_taken = fin_taken;
  assign f2_target = fin_target;
  assign f2_cfi = fin_cfi;
  assign f2_hcnt = fin_hcnt;
  assign f2_hbits = fin_hbits;
  assign f2_slot_valid = cons;
  assign f2_slot_off = btb_slot_off;
  assign f2_slot_cfi = btb_slot_cfi;
  assign f2_meta = {
    {(OWN_META_W - BTB_META_W - ITT_META_W) {1'b0}},
    s2_itt ? itt_meta : {ITT_META_W{1'b0}},
    s2_bad ? {BTB_META_W{1'b0}} : btb_meta,
    s2_tage ? tage_meta : {TAGE_META_W{1'b0}}
  };
  assign f2_btb_miss = s2_live && !s2_bad && !btb_hit;

  // return stack and micro-BTB writes
  assign ras_op_push = fin_taken && is_call(fin_cfi);
  assign ras_op_pop = fin_taken && fin_ret;
  assign ras_op_push_addr = fin_ret_addr;

  assign ub_wr_valid = s2_live && !s2_bad &&
      (s2_hit ? (differs || flags_differ) : (fin_has_br || fin_taken));
  assign ub_wr_has_br = fin_has_br;
  assign ub_wr_has_ind = fin_has_ind;
  assign ub_wr_has_ret = fin_has_ret;

  // training

  wire [TAGE_META_W-1:0] tr_tage_meta = tr_meta[0+:TAGE_META_W];
  wire [BTB_META_W-1:0] tr_btb_meta = tr_meta[TAGE_META_W+:BTB_META_W];
  // not read in a build without ITTAGE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ITT_META_W-1:0] tr_itt_meta = tr_meta[TAGE_META_W+BTB_META_W+:ITT_META_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // The taken exit is the reported transfer that ends at the final end, and the slot at its
  // first parcel trains taken. A slot offset alone would take a compressed branch right before a
  // compressed exit for a 32-bit exit.
  reg [SLOTS-1:0] upd_mask;
  reg [SLOTS-1:0] at_exit;
  reg [SLOTS-1:0] pd_at_end;
  reg [OFF_W-1:0] tr_off;
  reg [OFF_W-1:0] pd_first;
  always @* begin : train_mask
    integer i;
    integer j;
    // the compares for both instruction sizes are formed apart and the size selects
    for (j = 0; j < SLOTS; j = j + 1) begin
      pd_first = tr_pd_off[j*OFF_W+:OFF_W];
      pd_at_end[j] = tr_pd_valid[j] && (tr_pd_rvc[j] ? pd_first == tr_end :
          pd_first + 1'b1 == tr_end);
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      tr_off = tr_slot_off[i*OFF_W+:OFF_W];
      upd_mask[i] = tr_tage_meta[0] && tr_slot_valid[i] &&
          tr_slot_cfi[i*CFI_W+:CFI_W] == `HF_CFI_BR && tr_off <= tr_end;
      at_exit[i] = 1'b0;
      for (j = 0; j < SLOTS; j = j + 1)
        if (pd_at_end[j] && tr_pd_off[j*OFF_W+:OFF_W] == tr_off) at_exit[i] = 1'b1;
    end
  end

  wire tr_br_exit = tr_taken && tr_cfi == `HF_CFI_BR;
  wire [SLOTS-1:0] upd_taken = {SLOTS{tr_br_exit}} & upd_mask & at_exit;

  // Every predictor takes the update of a block in the cycle it is offered, outside the sweep.
  wire tage_need = |upd_mask;
  wire itt_need = ITT_ON && tr_itt_meta[0] && tr_taken &&
      (tr_cfi == `HF_CFI_JALR || tr_cfi == `HF_CFI_ICALL);
  assign tr_ready = !sweeping;
  wire btb_upd_valid = tr_valid && !sweeping;
  wire tage_upd_valid = tr_valid && tage_need && !sweeping;
  // not read in a build without ITTAGE
  /* verilator lint_off UNUSEDSIGNAL */
  wire itt_upd_valid = tr_valid && itt_need && !sweeping;
  /* verilator lint_on UNUSEDSIGNAL */

  // predictors

  hf_btb u_btb (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweeping),
      .sweep_idx(sweep_idx),
      .req_valid(issue_valid && !issue_rec[R_BAD]),
      .req_pc(issue_rec[R_PC+:VA_W]),
      .resp_hit(btb_hit),
      .resp_way(btb_way),
      .resp_slot_valid(btb_slot_valid),
      .resp_slot_off(btb_slot_off),
      .resp_slot_cfi(btb_slot_cfi),
      .resp_slot_rvc(btb_slot_rvc),
      .resp_slot_target(btb_slot_target),
      .resp_slot_tway_valid(btb_slot_tway_valid),
      .resp_slot_tway(btb_slot_tway),
      .resp_ft_way_valid(btb_ft_way_valid),
      .resp_ft_way(btb_ft_way),
      .resp_cut(btb_cut),
      .resp_meta(btb_meta),
      .upd_valid(btb_upd_valid),
      .upd_pc(tr_start_pc),
      .upd_end(tr_end),
      .upd_taken(tr_taken),
      .upd_target(tr_target),
      .upd_pd_valid(tr_pd_valid),
      .upd_pd_off(tr_pd_off),
      .upd_pd_cfi(tr_pd_cfi),
      .upd_pd_rvc(tr_pd_rvc),
      .upd_pd_target(tr_pd_target),
      .upd_next_way_valid(tr_next_way_valid),
      .upd_next_way(tr_next_way),
      .upd_meta(tr_btb_meta)
  );

  hf_tage u_tage (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweeping),
      .sweep_idx(sweep_idx),
      .req_valid(issue_valid && issue_rec[R_TAGE]),
      .req_pc(block_addr(issue_rec[R_PC+:VA_W])),
      .req_fold_idx(fold_idx),
      .req_fold_tag1(fold_tag1),
      .req_fold_tag2(fold_tag2),
      .req_phist(phist),
      .resp_taken(tage_taken),
      .resp_provided(tage_provided),
      .resp_final(tage_final),
      .resp_meta(tage_meta),
      .f2_keep(s2_live),
      .f2_ptr(s2_ptr),
      .f2_hist_mask({hist1, hist0}),
      .f2_slot_off(btb_slot_off),
      .rep_valid(loop_rep_valid),
      .rep_clear(loop_rep_clear),
      .rep_ptr(loop_rep_ptr),
      .rep_cnt(loop_rep_cnt),
      .rep_bits(loop_rep_bits),
      .upd_valid(tage_upd_valid),
      .upd_mask(upd_mask),
      .upd_taken(upd_taken),
      .upd_meta(tr_tage_meta)
  );

  // The request and folds are seen by the monitors in a build without ITTAGE as well, where
  // no request is made and indirect jumps keep their BTB targets.
  /* verilator lint_off UNUSEDSIGNAL */
  wire itt_req_valid = ITT_ON && issue_valid && !issue_rec[R_BAD] &&
      !(issue_rec[R_HIT] && !issue_rec[R_HAS_IND]);
  wire [VA_W-1:0] itt_req_pc = block_addr(issue_rec[R_PC+:VA_W]);
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ITT_ON) begin : g_ittage
      hf_ittage u_ittage (
          .clk(clk),
          .rst_n(rst_n),
          .sweep_valid(sweeping),
          .sweep_idx(sweep_idx),
          .req_valid(itt_req_valid),
          .req_pc(itt_req_pc),
          .req_folds(itt_folds),
          .resp_hit(itt_hit),
          .resp_alt_hit(itt_alt_hit),
          .resp_target(itt_row_target),
          .resp_meta(itt_row_meta),
          .upd_valid(itt_upd_valid),
          .upd_target(tr_target),
          .upd_meta(tr_itt_meta)
      );
    end else begin : g_no_ittage
      assign itt_hit = 1'b0;
      assign itt_alt_hit = 1'b0;
      assign itt_row_target = {VA_W{1'b0}};
      assign itt_row_meta = {ITT_META_W{1'b0}};
    end
  endgenerate

endmodule
