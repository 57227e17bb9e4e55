`include "hf_defs.vh"

module hf_ghist (
    input wire clk,
    input wire rst_n,
    output wire [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] fold_idx,
    output wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag1,
    output wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag2,
    output wire [`HF_PHIST_W-1:0] phist,
    output wire [`HF_ITTAGE_FOLDS_BUS_W-1:0] spec_itt_folds,
    input wire spec_valid,
    // the wrap bit of a pointer does not address the checkpoint store
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_FTQ_PTR_W-1:0] spec_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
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
    // nor does the wrap bit of the recovery pointer
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_FTQ_PTR_W-1:0] rec_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // table geometry: TAGE tables first, then ITTAGE
  localparam [11*`HF_TAGE_TABLES-1:0] HIST_LIST = `HF_TAGE_HIST_LIST;
  localparam [4*`HF_TAGE_TABLES-1:0] TAG_LIST = `HF_TAGE_TAG_LIST;

  function integer table_len(input integer num);
    begin
      if (num < `HF_TAGE_TABLES) begin
        table_len = {21'd0, HIST_LIST[11*num+:11]};
      end else begin
        table_len = 8 << (num - `HF_TAGE_TABLES);
      end
    end
  endfunction

  function integer table_idx_w(input integer num);
    begin
      table_idx_w = (num < `HF_TAGE_TABLES) ? `HF_TAGE_ROW_W : 8;
    end
  endfunction

  function integer table_tag_w(input integer num);
    begin
      if (num < `HF_TAGE_TABLES) begin
        table_tag_w = {28'd0, TAG_LIST[4*num+:4]};
      end else begin
        table_tag_w = `HF_ITTAGE_TAG_W;
      end
    end
  endfunction

  function integer table_lsb(input integer num);
    integer k;
    begin
      table_lsb = 0;
      for (k = 0; k < num; k = k + 1) begin
        table_lsb = table_lsb + table_idx_w(k) + 2 * table_tag_w(k) - 1;
      end
    end
  endfunction

  localparam TAGE_TABLES = `HF_TAGE_TABLES;
  localparam TABLES = `HF_TAGE_TABLES + `HF_ITTAGE_TABLES;
  localparam HIST_LEN = `HF_GHIST_LEN;
  localparam HEAD_W = `HF_GHIST_PTR_W;
  localparam PHIST_W = `HF_PHIST_W;
  localparam FOLD_W = table_lsb(TABLES);
  localparam EVICT_W = 2 * TABLES;
  localparam CKPT_PHIST_LSB = FOLD_W;
  localparam CKPT_EVICT_LSB = CKPT_PHIST_LSB + PHIST_W;
  localparam CKPT_W = CKPT_EVICT_LSB + EVICT_W;
  localparam CKPT_ADDR_W = `HF_FTQ_IDX_W;
  localparam TAG_MAX = `HF_TAGE_TAG_MAX;
  localparam ITT_FOLDS_W = `HF_ITTAGE_FOLDS_W;

  function [1:0] bit_count(input [1:0] cnt);
    begin
      bit_count = {cnt[1], cnt[0] & ~cnt[1]};
    end
  endfunction

  // speculative copy
  reg [HIST_LEN-1:0] hist_reg;
  reg [HEAD_W-1:0] head_reg;
  reg [FOLD_W-1:0] fold_reg;
  reg [PHIST_W-1:0] phist_reg;

  // commit copy, with its own buffer so that a flush does not rely on the
  // speculative bits of committed blocks still being in place
  reg [HIST_LEN-1:0] cm_hist_reg;
  reg [HEAD_W-1:0] cm_head_reg;
  reg [FOLD_W-1:0] cm_fold_reg;
  reg [PHIST_W-1:0] cm_phist_reg;

  // recovery in flight
  reg rec_pend_reg;
  reg rec_ckpt_reg;
  reg rec_commit_reg;
  reg rec_clear_reg;
  reg rec_cm_reg;
  reg [1:0] rec_cnt_reg;
  reg [1:0] rec_bits_reg;
  reg [EVICT_W-1:0] cm_evict_reg;

  // bits of the block issued in the last cycle, shifted in this cycle
  reg pend_valid_reg;
  reg [1:0] pend_cnt_reg;
  reg [1:0] pend_bits_reg;
  reg [EVICT_W-1:0] pend_evict_reg;

  // override decided at F2 and broadcast in this cycle
  reg ovr_valid_reg;
  reg [1:0] ovr_cnt_reg;
  reg [1:0] ovr_bits_reg;

  // pointers of blocks in F1 and F2
  reg f1_valid_reg;
  reg [CKPT_ADDR_W-1:0] f1_ptr_reg;
  reg f2_valid_reg;
  reg [CKPT_ADDR_W-1:0] f2_ptr_reg;

  // head of the block a restore or override starts from
  reg [HEAD_W-1:0] head_copy_reg[0:`HF_FTQ_DEPTH-1];
  reg [HEAD_W-1:0] restore_head_reg;

  wire rec_from_ckpt = rec_src == `HF_GHIST_REC_CKPT;
  wire rec_from_commit = rec_src == `HF_GHIST_REC_COMMIT;
  wire rec_from_clear = !rec_from_ckpt && !rec_from_commit;
  wire rec_read_ckpt = rec_valid && rec_from_ckpt;

  // The block of a restore cycle issues from the restored folds. An override
  // loses to a redirect of the same cycle and to a backend redirect that
  // arrived while it was at F2, which sets rec_pend_reg.
  wire spec_take = spec_valid && !rec_valid;
  wire ovr_take = ovr_valid_reg && !rec_pend_reg;

  // checkpoint store
  wire [CKPT_W-1:0] ckpt_rdata;
  wire [CKPT_W-1:0] ckpt_wdata;
  wire ckpt_re = rec_read_ckpt || f2_valid_reg;
  wire [CKPT_ADDR_W-1:0] ckpt_raddr = rec_read_ckpt ? rec_ptr[CKPT_ADDR_W-1:0] : f2_ptr_reg;

  // The write address passes a gate of this unit, because the pointer input alone reaches the
  // macro pins too early for their hold time at the fast corner.
  wire [CKPT_ADDR_W-1:0] ckpt_waddr = spec_ptr[CKPT_ADDR_W-1:0] & {CKPT_ADDR_W{spec_take}};

  hf_ram_1r1w #(
      .DEPTH (`HF_FTQ_DEPTH),
      .WIDTH (CKPT_W),
      .ADDR_W(CKPT_ADDR_W)
  ) u_ckpt (
      .clk  (clk),
      .re   (ckpt_re),
      .raddr(ckpt_raddr),
      .rdata(ckpt_rdata),
      .we   (spec_take),
      .waddr(ckpt_waddr),
      .wdata(ckpt_wdata)
  );

  wire [FOLD_W-1:0] ram_fold = ckpt_rdata[FOLD_W-1:0];
  wire [PHIST_W-1:0] ram_phist = ckpt_rdata[CKPT_PHIST_LSB+:PHIST_W];
  wire [EVICT_W-1:0] ram_evict = ckpt_rdata[CKPT_EVICT_LSB+:EVICT_W];

  // One shift a cycle onto the base: the recovery bits after a redirect, the override bits,
  // or else the bits of the block issued in the last cycle. A block issued in the cycle
  // before a recovery or override is younger than the block they keep, so its bits are
  // dropped. The fold source is chosen from registers alone.
  //
  // A recovery is applied only in the cycle after its arrival, from the checkpoint, the
  // commit copy or a cleared state, so the backend port reaches no history register. What the
  // arrival cycle stores is replaced then. A commit in the arrival cycle of a flush is that of
  // the flushed block with the flush's bits, so the commit copy already holds them.
  wire rec_from_cm = rec_pend_reg && rec_commit_reg;
  wire rec_from_zero = rec_pend_reg && rec_clear_reg;
  wire ovr_shift = ovr_valid_reg && !rec_pend_reg;
  wire pend_shift = pend_valid_reg && !rec_pend_reg && !ovr_shift;
  wire use_ram = rec_pend_reg ? rec_ckpt_reg : ovr_shift;
  wire rec_done = rec_from_cm && rec_cm_reg;
  wire [1:0] first_cnt = rec_pend_reg ? (rec_done ? 2'd0 : bit_count(
      rec_cnt_reg
  )) : ovr_shift ? ovr_cnt_reg : pend_shift ? pend_cnt_reg : 2'd0;
  wire [1:0] first_bits = rec_pend_reg ? rec_bits_reg : ovr_shift ? ovr_bits_reg : pend_bits_reg;

  wire [HEAD_W-1:0] base_head = use_ram ? restore_head_reg : rec_from_cm ? cm_head_reg :
      rec_from_zero ? {HEAD_W{1'b0}} : head_reg;
  wire [HIST_LEN-1:0] base_hist = rec_from_cm ? cm_hist_reg :
      rec_from_zero ? {HIST_LEN{1'b0}} : hist_reg;

  // a flush shifts with the commit copy's evict bits of the arrival cycle, a clear with none
  wire [EVICT_W-1:0] tap_evict;
  wire [EVICT_W-1:0] cm_evict;

  // The fold and path outputs take the same choices from one-hot registers formed a cycle
  // ahead, one copy per table and one for the path history, to bound the fanout of each.
  localparam COPIES = TABLES + 1;
  reg [COPIES-1:0] sel_ram_reg;
  reg [COPIES-1:0] sel_cm_reg;
  reg [COPIES-1:0] sel_keep_reg;
  reg [TABLES-1:0] sel_one_reg;
  reg [TABLES-1:0] sel_two_reg;
  reg sel_taken_reg;
  reg sel_pathbit_reg;
  reg [1:0] sel_bits_reg;

  // a clear shifts nothing in, whatever its count, so both copies stay empty and aligned
  wire next_rec_none = (rec_from_commit && cm_valid) || rec_from_clear;
  wire [1:0] next_cnt = rec_valid ? (next_rec_none ? 2'd0 : bit_count(
      rec_cnt
  )) : ovr_fire ? bit_count(
      ovr_cnt
  ) : spec_take ? bit_count(
      spec_cnt
  ) : 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_ram_reg <= {COPIES{1'b0}};
      sel_cm_reg <= {COPIES{1'b0}};
      sel_keep_reg <= {COPIES{1'b1}};
      sel_one_reg <= {TABLES{1'b0}};
      sel_two_reg <= {TABLES{1'b0}};
      sel_taken_reg <= 1'b0;
    end else begin
      sel_ram_reg <= {COPIES{rec_valid ? rec_from_ckpt : ovr_fire}};
      sel_cm_reg <= {COPIES{rec_valid && rec_from_commit}};
      sel_keep_reg <= {COPIES{!rec_valid && !ovr_fire}};
      sel_one_reg <= {TABLES{next_cnt == 2'd1}};
      sel_two_reg <= {TABLES{next_cnt == 2'd2}};
      sel_taken_reg <= rec_valid ? rec_taken && !next_rec_none : ovr_fire ? ovr_taken :
          spec_take && spec_taken;
    end
  end

  always @(posedge clk) begin
    sel_pathbit_reg <= rec_valid ? rec_pathbit : ovr_fire ? ovr_pathbit : spec_pathbit;
    sel_bits_reg <= rec_valid ? rec_bits : ovr_fire ? ovr_bits : spec_bits;
  end

  wire [PHIST_W-1:0] out_phist = ({PHIST_W{sel_ram_reg[TABLES]}} & ram_phist) |
      ({PHIST_W{sel_cm_reg[TABLES]}} & cm_phist_reg) | ({PHIST_W{sel_keep_reg[TABLES]}} & phist_reg);

  wire [FOLD_W-1:0] cur_fold;
  wire [HEAD_W-1:0] cur_head = base_head + {{(HEAD_W - 2) {1'b0}}, first_cnt};
  wire [HEAD_W-1:0] tap_head = cur_head;
  wire [PHIST_W-1:0] cur_phist = sel_taken_reg ? {out_phist[PHIST_W-2:0], sel_pathbit_reg} :
      out_phist;

  // Heads are kept in flops and read with the macro, so that the taps
  // see only registers and never the macro output.
  always @(posedge clk) begin
    if (spec_take) begin
      head_copy_reg[spec_ptr[CKPT_ADDR_W-1:0]] <= cur_head;
    end
    if (ckpt_re) begin
      restore_head_reg <= head_copy_reg[ckpt_raddr];
    end
  end

  // Commit copy shift. The copy is cleared in the cycle after a clear arrives, and a commit
  // of that cycle shifts onto the cleared copy.
  wire [FOLD_W-1:0] cm_next_fold;
  wire [FOLD_W-1:0] cm_base_fold = rec_from_zero ? {FOLD_W{1'b0}} : cm_fold_reg;
  wire [HEAD_W-1:0] cm_base_head = rec_from_zero ? {HEAD_W{1'b0}} : cm_head_reg;
  wire [PHIST_W-1:0] cm_base_phist = rec_from_zero ? {PHIST_W{1'b0}} : cm_phist_reg;
  wire [HIST_LEN-1:0] cm_base_hist = rec_from_zero ? {HIST_LEN{1'b0}} : cm_hist_reg;
  wire [1:0] cm_count = bit_count(cm_cnt);

  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_table
      localparam LEN = table_len(t);
      localparam IDX_W = table_idx_w(t);
      localparam TAG_W = table_tag_w(t);
      localparam LSB = table_lsb(t);
      localparam WIDTH = IDX_W + 2 * TAG_W - 1;
      localparam [HEAD_W-1:0] BACK = LEN[HEAD_W-1:0];

      wire [HEAD_W-1:0] tap_oldest = tap_head - BACK;
      wire [HEAD_W-1:0] tap_next = tap_head - BACK + 1'b1;
      wire [HEAD_W-1:0] cm_oldest = cm_base_head - BACK;
      wire [HEAD_W-1:0] cm_next = cm_base_head - BACK + 1'b1;

      assign tap_evict[2*t] = base_hist[tap_oldest];
      assign tap_evict[2*t+1] = base_hist[tap_next];
      assign cm_evict[2*t] = cm_base_hist[cm_oldest];
      assign cm_evict[2*t+1] = cm_base_hist[cm_next];

      wire [WIDTH-1:0] table_base = ({WIDTH{sel_ram_reg[t]}} & ram_fold[LSB+:WIDTH]) |
          ({WIDTH{sel_cm_reg[t]}} & cm_fold_reg[LSB+:WIDTH]) |
          ({WIDTH{sel_keep_reg[t]}} & fold_reg[LSB+:WIDTH]);
      wire [1:0] table_evict = ({2{sel_ram_reg[t]}} & ram_evict[2*t+:2]) |
          ({2{sel_cm_reg[t]}} & cm_evict_reg[2*t+:2]) |
          ({2{sel_keep_reg[t]}} & pend_evict_reg[2*t+:2]);

      hf_ghist_shift #(
          .LEN  (LEN),
          .IDX_W(IDX_W),
          .TAG_W(TAG_W)
      ) u_first (
          .folds_in (table_base),
          .cnt      ({sel_two_reg[t], sel_one_reg[t]}),
          .bits     (sel_bits_reg),
          .evict    (table_evict),
          .folds_out(cur_fold[LSB+:WIDTH])
      );

      hf_ghist_shift #(
          .LEN  (LEN),
          .IDX_W(IDX_W),
          .TAG_W(TAG_W)
      ) u_commit (
          .folds_in (cm_base_fold[LSB+:WIDTH]),
          .cnt      (cm_count),
          .bits     (cm_bits),
          .evict    (cm_evict[2*t+:2]),
          .folds_out(cm_next_fold[LSB+:WIDTH])
      );

      // output fields
      if (t < TAGE_TABLES) begin : g_tage
        assign fold_idx[IDX_W*t+:IDX_W] = cur_fold[LSB+:IDX_W];
        assign fold_tag1[TAG_MAX*t+:TAG_MAX] = {
          {(TAG_MAX - TAG_W) {1'b0}}, cur_fold[LSB+IDX_W+:TAG_W]
        };
        assign fold_tag2[TAG_MAX*t+:TAG_MAX] = {
          {(TAG_MAX - TAG_W + 1) {1'b0}}, cur_fold[LSB+IDX_W+TAG_W+:TAG_W-1]
        };
      end else begin : g_ittage
        // {tag fold of n - 1, tag fold of n, index fold}, as kept here
        localparam IT = t - TAGE_TABLES;
        assign spec_itt_folds[ITT_FOLDS_W*IT+:ITT_FOLDS_W] = cur_fold[LSB+:WIDTH];
      end
    end
  endgenerate

  generate
    if (`HF_ITTAGE_TABLES == 0) begin : g_no_ittage
      assign spec_itt_folds = 1'b0;
    end
  endgenerate

  assign phist = cur_phist;
  assign ckpt_wdata = {tap_evict, cur_phist, cur_fold};

  // buffer writes from base_head
  wire shift_now = rec_pend_reg || ovr_take || pend_shift;
  wire [1:0] write_cnt = shift_now ? first_cnt : 2'd0;
  wire [1:0] write_mask = {write_cnt[1], |write_cnt};
  wire [1:0] cm_write_mask = {cm_valid && cm_count[1], cm_valid && |cm_count};

  // up to two bits from base_head and two from the commit head, wrapping
  reg [HIST_LEN-1:0] hist_next;
  reg [HIST_LEN-1:0] cm_hist_next;
  reg [HEAD_W-1:0] write_pos;
  integer slot;
  always @* begin
    hist_next = base_hist;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      write_pos = base_head + slot[HEAD_W-1:0];
      if (write_mask[slot]) begin
        hist_next[write_pos] = first_bits[slot];
      end
    end
    cm_hist_next = cm_base_hist;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      write_pos = cm_base_head + slot[HEAD_W-1:0];
      if (cm_write_mask[slot]) begin
        cm_hist_next[write_pos] = cm_bits[slot];
      end
    end
  end

  // speculative state
  always @(posedge clk) begin
    if (!rst_n) begin
      hist_reg  <= {HIST_LEN{1'b0}};
      head_reg  <= {HEAD_W{1'b0}};
      fold_reg  <= {FOLD_W{1'b0}};
      phist_reg <= {PHIST_W{1'b0}};
    end else begin
      hist_reg <= hist_next;
      if (shift_now) begin
        head_reg  <= cur_head;
        fold_reg  <= cur_fold;
        phist_reg <= cur_phist;
      end
    end
  end

  // commit copy
  always @(posedge clk) begin
    if (!rst_n) begin
      cm_hist_reg  <= {HIST_LEN{1'b0}};
      cm_head_reg  <= {HEAD_W{1'b0}};
      cm_fold_reg  <= {FOLD_W{1'b0}};
      cm_phist_reg <= {PHIST_W{1'b0}};
    end else if (cm_valid || rec_from_zero) begin
      cm_hist_reg <= cm_hist_next;
      cm_head_reg <= cm_base_head + {{(HEAD_W - 2) {1'b0}}, cm_valid ? cm_count : 2'd0};
      cm_fold_reg <= cm_valid ? cm_next_fold : cm_base_fold;
      cm_phist_reg <= (cm_valid && cm_taken) ? {cm_base_phist[PHIST_W-2:0], cm_pathbit} :
          cm_base_phist;
    end
  end

  // recovery and snapshot pipelines
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_pend_reg   <= 1'b0;
      ovr_valid_reg  <= 1'b0;
      pend_valid_reg <= 1'b0;
      f1_valid_reg   <= 1'b0;
      f2_valid_reg   <= 1'b0;
    end else begin
      rec_pend_reg   <= rec_valid;
      ovr_valid_reg  <= ovr_fire;
      pend_valid_reg <= spec_take;
      f1_valid_reg   <= spec_take;
      f2_valid_reg   <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rec_valid) begin
      rec_ckpt_reg <= rec_from_ckpt;
      rec_commit_reg <= rec_from_commit;
      rec_clear_reg <= rec_from_clear;
      rec_cm_reg <= cm_valid;
      rec_cnt_reg <= rec_from_clear ? 2'd0 : rec_cnt;
      rec_bits_reg <= rec_bits;
    end
    cm_evict_reg <= cm_evict;
    if (ovr_fire) begin
      ovr_cnt_reg  <= bit_count(ovr_cnt);
      ovr_bits_reg <= ovr_bits;
    end
    if (spec_take) begin
      pend_cnt_reg <= bit_count(spec_cnt);
      pend_bits_reg <= spec_bits;
      pend_evict_reg <= tap_evict;
      f1_ptr_reg <= spec_ptr[CKPT_ADDR_W-1:0];
    end
    if (f1_valid_reg) begin
      f2_ptr_reg <= f1_ptr_reg;
    end
  end

endmodule
