`include "hf_defs.vh"

module hf_lbuf (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire pred_flush,
    input wire fence_hold,
    input wire inv_all,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire rd_ahead,
    input wire be_rd_valid,
    input wire [`HF_RDK_W-1:0] be_rd_kind,
    input wire [`HF_FTQ_PTR_W-1:0] be_rd_ptr,
    input wire [`HF_OFF_W-1:0] be_rd_offset,
    input wire be_commit_valid,
    input wire [`HF_FTQ_PTR_W-1:0] be_commit_ptr,
    input wire [`HF_VA_W-1:0] lk_va,
    input wire [`HF_OFF_W-1:0] lk_end,
    input wire lk_taken,
    input wire [`HF_VA_W-1:0] lk_target,
    output wire lk_hit,
    output wire lk_start,
    output wire [`HF_OFF_W-1:0] lk_rec_end,
    output wire lk_rec_taken,
    output wire [`HF_VA_W-1:0] lk_rec_target,
    output wire [`HF_LB_REC_W-1:0] lk_index,
    input wire lk_issue,
    input wire lk_issue_lb,
    input wire lk_keep,
    input wire lk_drop,
    input wire [`HF_FTQ_PTR_W-1:0] lk_ptr,
    input wire convert_valid,
    input wire rejoin_valid,
    input wire [`HF_VA_W-1:0] convert_target,
    output wire supply_running,
    input wire read_valid,
    input wire [`HF_LB_REC_W-1:0] read_index,
    output wire cmp_ok,
    output wire [`HF_UC_BLOCK_UOPS-1:0] cmp_mask,
    output wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] cmp_uops,
    output wire [`HF_OFF_W-1:0] cmp_end,
    output wire cmp_skip,
    output wire cmp_dangle,
    output wire [`HF_PARCELS-1:0] cmp_cfi_end,
    output wire cmp_jal_valid,
    output wire [`HF_OFF_W-1:0] cmp_jal_end,
    output wire cmp_taken,
    output wire [`HF_VA_W-1:0] cmp_target,
    input wire dl_fail,
    input wire [`HF_DEC_W-1:0] lane_valid,
    input wire [`HF_DEC_W*`HF_UOP_W-1:0] lane_uop,
    input wire [`HF_DEC_W-1:0] lane_last,
    input wire [`HF_DEC_W*`HF_OFF_W-1:0] lane_start,
    output wire ev_capture,
    output wire ev_discard,
    output wire ev_end_mismatch,
    output wire ev_end_redirect,
    output wire ev_end_flush,
    output wire ev_end_discard
);

  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam SLOT_W = `HF_UC_SLOT_W;
  localparam PARCELS = `HF_PARCELS;
  localparam UOPS = `HF_UC_BLOCK_UOPS;
  localparam CNT_W = `HF_UC_CNT_W;
  localparam ASID_W = `HF_ASID_W;
  localparam POS_W = `HF_LB_POS_W;
  localparam BANKS = `HF_LB_BANKS;
  localparam BANK_W = 3;
  localparam ROWS = `HF_LB_ROWS;
  localparam ROW_W = `HF_LB_ROW_W;
  localparam RECORDS = `HF_LB_RECORDS;
  localparam REC_W = `HF_LB_REC_W;
  localparam R_W = `HF_LB_R_W;
  localparam START_W = VA_W - 1;
  localparam CTX_W = ASID_W + 4;
  localparam [1:0] MISS_LIMIT = 2'd3;

  localparam [1:0] EMPTY = 2'd0;
  localparam [1:0] CAPTURED = 2'd2;

  // context of fetch, registered because priv and satp arrive late
  wire [3:0] satp_mode = satp[63:60];
  wire sv39 = satp_mode == `HF_SATP_SV39;
  wire sv48 = satp_mode == `HF_SATP_SV48;
  wire translate = priv != `HF_PRIV_M && (sv39 || sv48);
  wire [1:0] mode = translate ? {sv48, sv39} : 2'd0;
  wire [ASID_W-1:0] asid = translate ? satp[59:44] : {ASID_W{1'b0}};
  wire unused_satp = ^satp[43:0] ^ lk_va[0] ^ lk_target[0] ^ convert_target[0];

  reg [CTX_W-1:0] context_reg;
  reg [CTX_W-1:0] body_context_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      context_reg <= {CTX_W{1'b0}};
    end else begin
      context_reg <= {asid, priv, mode};
    end
  end

  // capture
  reg fresh_reg;
  wire [1:0] state;
  wire [REC_W-1:0] last_record;
  wire started;
  wire completed;
  wire body_done;
  wire emptying;
  wire emptied;
  wire stale;
  wire hold;
  wire hold_start;
  wire [1:0] rec_we;
  wire [1:0] rec_second;
  wire [2*START_W-1:0] rec_second_start;
  wire [2*REC_W-1:0] rec_widx;
  wire [2*R_W-1:0] rec_wdata;
  wire may_append;
  wire [BANKS-1:0] bank_we;
  wire [BANKS*ROW_W-1:0] bank_waddr;
  wire [BANKS*SLOT_W-1:0] bank_wdata;

  wire captured = state == CAPTURED;
  wire context_moved = state != EMPTY && context_reg != body_context_reg;
  wire discard = fence_hold || inv_all || !enable || context_moved;

  hf_lbuf_capture u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .discard(discard),
      .fresh(fresh_reg),
      .fence_hold(fence_hold),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .be_rd_valid(be_rd_valid),
      .be_rd_kind(be_rd_kind),
      .be_rd_ptr(be_rd_ptr),
      .be_rd_offset(be_rd_offset),
      .be_commit_valid(be_commit_valid),
      .be_commit_ptr(be_commit_ptr),
      .stale(stale),
      .lk_issue(lk_issue),
      .lk_issue_lb(lk_issue_lb),
      .lk_ptr(lk_ptr),
      .lane_valid(lane_valid),
      .lane_uop(lane_uop),
      .lane_last(lane_last),
      .lane_start(lane_start),
      .state(state),
      .last_record(last_record),
      .started(started),
      .completed(completed),
      .body_done(body_done),
      .emptying(emptying),
      .emptied(emptied),
      .hold(hold),
      .hold_start(hold_start),
      .rec_we(rec_we),
      .rec_second(rec_second),
      .rec_second_start(rec_second_start),
      .rec_widx(rec_widx),
      .rec_wdata(rec_wdata),
      .may_append(may_append),
      .bank_we(bank_we),
      .bank_waddr(bank_waddr),
      .bank_wdata(bank_wdata)
  );

  always @(posedge clk) begin
    if (started) begin
      body_context_reg <= context_reg;
    end
  end

  // block records
  reg [R_W-1:0] record_reg[0:RECORDS-1];

  // The block after a straddling transfer starts at parcel 0 of the next window, holds no
  // micro-op and ends there, taken. Its record follows the straddling block's.
  reg [R_W-1:0] second_data[0:1];
  reg [RECORDS-1:0] first_sel[0:1];
  reg [RECORDS-1:0] second_sel[0:1];

  always @* begin : second_records
    integer s;
    for (s = 0; s < 2; s = s + 1) begin
      second_data[s] = {R_W{1'b0}};
      second_data[s][`HF_LB_R_START+:START_W] = rec_second_start[START_W*s+:START_W];
      second_data[s][`HF_LB_R_SKIP] = 1'b1;
      second_data[s][`HF_LB_R_TAKEN] = 1'b1;
    end
  end

  // The up to four records of a cycle have distinct indices, so the writes are one-hot selects
  // rather than a priority chain, and a second record's select is its block's shifted by one.
  // The writes are those of a cycle without an issue from the loop buffer. With one, no trigger
  // starts a capture and no record is written, and the block after a trigger in the same group
  // can only have written records 0 and 1, so lk_issue_lb drops just those two.
  always @* begin : write_selects
    integer s;
    integer r;
    reg kept;
    for (s = 0; s < 2; s = s + 1) begin
      for (r = 0; r < RECORDS; r = r + 1) begin
        kept = r > 1 || !lk_issue_lb;
        first_sel[s][r] = kept && rec_we[s] && rec_widx[REC_W*s+:REC_W] == r[REC_W-1:0];
        second_sel[s][r] = kept && rec_second[s] && r > 0 &&
            rec_widx[REC_W*s+:REC_W] == r[REC_W-1:0] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin : records
    integer r;
    for (r = 0; r < RECORDS; r = r + 1) begin
      if (first_sel[0][r] || first_sel[1][r] || second_sel[0][r] || second_sel[1][r]) begin
        record_reg[r] <= ({R_W{first_sel[0][r]}} & rec_wdata[0+:R_W]) |
            ({R_W{first_sel[1][r]}} & rec_wdata[R_W+:R_W]) |
            ({R_W{second_sel[0][r]}} & second_data[0]) | ({R_W{second_sel[1][r]}} & second_data[1]);
      end
    end
  end

  // A body stays fresh from its completion until the FTQ issues a block at its head.
  // Blocks of later iterations already in decode then end at its tail, and they must
  // not capture it again before supply can start.
  wire head_issue = lk_issue && captured &&
      lk_va[VA_W-1:1] == record_reg[0][`HF_LB_R_START+:START_W];

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      fresh_reg <= 1'b0;
    end else if (body_done) begin
      fresh_reg <= 1'b1;
    end else if (started || head_issue) begin
      fresh_reg <= 1'b0;
    end
  end

  function automatic [REC_W-1:0] after;
    input [REC_W-1:0] index;
    begin
      after = index == last_record ? {REC_W{1'b0}} : index + 1'b1;
    end
  endfunction

  // IF0: one compare against record e
  reg [REC_W-1:0] expect_reg;
  reg supply_reg;

  // A block that an override turns into an icache block in IF1 had hit a record that it no
  // longer matches, so the block looked up behind it is compared with the first record that
  // starts at the override's target, as behind any icache block. So is F0's new block in the
  // cycle of another override that changes a shape (rejoin_valid), because blocks that the
  // override drops have moved e, but only when at most one record starts at the target. With
  // several, such as the inner head in each inner pass of an enclosing body, the first would
  // put the block in the wrong pass. The search takes registers only. The rejoin flag is a
  // register term too, while convert_valid waits on the fetch broadcast through a failed trial.
  reg [REC_W-1:0] convert_index;
  reg convert_several;

  always @* begin : convert_rejoin
    integer r;
    reg found;
    convert_index = {REC_W{1'b0}};
    convert_several = 1'b0;
    found = 1'b0;
    for (r = RECORDS - 1; r >= 0; r = r - 1) begin
      if (r[REC_W-1:0] <= last_record &&
          record_reg[r][`HF_LB_R_START+:START_W] == convert_target[VA_W-1:1]) begin
        convert_index = r[REC_W-1:0];
        convert_several = convert_several || found;
        found = 1'b1;
      end
    end
  end

  wire rejoin_lookup = rejoin_valid && !convert_several;
  wire convert_lookup = (convert_valid || rejoin_lookup) && captured;
  wire [REC_W-1:0] lookup_index = convert_lookup ? convert_index : expect_reg;
  wire [R_W-1:0] expect_record = record_reg[lookup_index];
  wire [START_W-1:0] expect_target = record_reg[after(lookup_index)][`HF_LB_R_START+:START_W];
  wire expect_taken = expect_record[`HF_LB_R_TAKEN];
  wire unused_expect = ^expect_record[R_W-1:`HF_LB_R_DANGLE] ^ expect_record[`HF_LB_R_SKIP];

  assign lk_start = enable && captured && context_reg == body_context_reg && !emptying && !hold &&
      lk_va[VA_W-1:1] == expect_record[`HF_LB_R_START+:START_W];
  assign lk_hit = lk_start && lk_end == expect_record[`HF_LB_R_END+:OFF_W] &&
      lk_taken == expect_taken && (!expect_taken || lk_target[VA_W-1:1] == expect_target);
  assign lk_index = lookup_index;

  // shape of record e, for a block that fetch issues on its start alone
  assign lk_rec_end = expect_record[`HF_LB_R_END+:OFF_W];
  assign lk_rec_taken = expect_taken;
  assign lk_rec_target = {expect_target, 1'b0};

  // A block that misses names the first record its FTQ target starts, or record 0, where
  // supply can resume with the next block. The search ends at expect_reg, not at lk_hit.
  reg [REC_W-1:0] rejoin_index;

  always @* begin : rejoin
    integer r;
    rejoin_index = {REC_W{1'b0}};
    for (r = RECORDS - 1; r >= 0; r = r - 1) begin
      if (r[REC_W-1:0] <= last_record &&
          record_reg[r][`HF_LB_R_START+:START_W] == lk_target[VA_W-1:1]) begin
        rejoin_index = r[REC_W-1:0];
      end
    end
  end

  // Ends of supply. A redirect that keeps a block fetch has not taken yet drops nothing that
  // fetch holds, so the record expected next stays right and the supply goes on. So does the
  // override of a converted block, behind which the record at its target is expected, and the
  // override that gives a block issued on its start the record's shape (lk_keep), because
  // that block is the newest that fetch holds. A block issued on its start that IF1 sends
  // through the icache without a redirect (lk_drop) is a mismatch.
  wire mismatch = (lk_issue && !lk_issue_lb) || dl_fail || lk_drop;
  wire rd_end = rd_valid && !(rd_keep && !rd_all && (rd_ahead || convert_valid || lk_keep));
  wire supply_end = rd_end || pred_flush || mismatch;
  wire expect_clear = discard || completed || !captured || hold_start;

  // an issue sets the next record also in a cycle that ends supply
  always @(posedge clk) begin
    if (!rst_n || expect_clear) begin
      expect_reg <= {REC_W{1'b0}};
    end else if (lk_issue && lk_issue_lb) begin
      expect_reg <= after(lookup_index);
    end else if (lk_issue) begin
      expect_reg <= rejoin_index;
    end else if (supply_end) begin
      expect_reg <= {REC_W{1'b0}};
    end else if (convert_valid) begin
      expect_reg <= lookup_index;
    end
  end

  // A capture that replaces the body, an emptying or a hold ends a running supply as a discard
  // does. A hold must end it, or the final wait of fetch would hold blocks that cannot hit.
  wire body_lost = discard || started || emptied || hold_start;

  always @(posedge clk) begin
    if (!rst_n || supply_end || body_lost) begin
      supply_reg <= 1'b0;
    end else if (lk_issue && lk_issue_lb) begin
      supply_reg <= 1'b1;
    end
  end

  assign supply_running = supply_reg;

  // Misses while a supply runs are counted, and a clean pass, every block from record 0 to
  // the last from the loop buffer, clears the count. The fourth miss empties the body in the
  // next cycle; a loop whose ifs go either way often misses in two passes in a row.
  // Only one miss a pass counts, and a pass starts with any issue at the head, hit or not,
  // so a body whose first block changed still counts. Blocks issued again after a
  // delivery-stage failure, and blocks whose micro-BTB shape F2 corrects, would otherwise
  // count several misses in one pass. Redirects do not clear the pass flag, because
  // overrides of blocks ahead of fetch come about once a pass and would leave a long body
  // without clean passes. The block behind a converted block is not counted, because the
  // converted block, which the icache supplies in place of its record, is mostly a loop exit.
  reg pass_reg;
  reg [1:0] misses_reg;
  reg missed_reg;
  reg stale_reg;
  wire other_end = rd_end || pred_flush || dl_fail || convert_valid;
  wire miss = supply_reg && ((lk_issue && !lk_issue_lb && !lk_hit) || lk_drop) && !other_end &&
      !hold && (!missed_reg || head_issue);
  wire clean_pass = lk_issue && lk_issue_lb && captured && lookup_index == last_record &&
      (pass_reg || lookup_index == {REC_W{1'b0}}) && !pred_flush && !dl_fail;
  wire count_clear = body_lost || completed || clean_pass;

  always @(posedge clk) begin
    if (!rst_n || mismatch || pred_flush || body_lost) begin
      pass_reg <= 1'b0;
    end else if (lk_issue && lk_issue_lb && lookup_index == {REC_W{1'b0}}) begin
      pass_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || count_clear) begin
      misses_reg <= 2'd0;
    end else if (miss && misses_reg != MISS_LIMIT) begin
      misses_reg <= misses_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || count_clear) begin
      missed_reg <= 1'b0;
    end else if (miss) begin
      missed_reg <= 1'b1;
    end else if (head_issue) begin
      missed_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg <= 1'b0;
    end else begin
      stale_reg <= miss && misses_reg == MISS_LIMIT && !discard && !started;
    end
  end

  assign stale = stale_reg;

  // The slot writes of C reach the banks one cycle later, which keeps the lane steering
  // of C off the bank flops. A read in that cycle is not made, and no lookup can hit
  // then anyway, because the body becomes captured at the end of C at the earliest.
  reg [ BANKS-1:0] write_we_reg;
  reg [ ROW_W-1:0] write_row_reg [0:BANKS-1];
  reg [SLOT_W-1:0] write_slot_reg[0:BANKS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      write_we_reg <= {BANKS{1'b0}};
    end else begin
      write_we_reg <= bank_we;
    end
  end

  // the data load with any lanes that a capture may take, so their enable is shallow
  always @(posedge clk) begin : write_stage
    integer b;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (may_append) begin
        write_row_reg[b]  <= bank_waddr[ROW_W*b+:ROW_W];
        write_slot_reg[b] <= bank_wdata[SLOT_W*b+:SLOT_W];
      end
    end
  end

  // IF1: the record's slots, one row of each bank it uses
  wire [R_W-1:0] read_record = record_reg[read_index];
  wire [POS_W-1:0] read_first = read_record[`HF_LB_R_FIRST+:POS_W];
  wire [CNT_W-1:0] read_count = read_record[`HF_LB_R_COUNT+:CNT_W];
  wire read_ok = read_valid && captured && !(|write_we_reg);
  wire unused_read = ^read_record[`HF_LB_R_START+:START_W];
  wire [SLOT_W-1:0] bank_rdata[0:BANKS-1];
  wire [BANKS-1:0] bank_re;

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      wire [BANK_W-1:0] offset = gb[BANK_W-1:0] - read_first[BANK_W-1:0];
      wire used = {1'b0, offset} < read_count;
      wire [BANK_W:0] reach = {1'b0, read_first[BANK_W-1:0]} + {1'b0, offset};
      wire [ROW_W-1:0] next_row = read_first[POS_W-1:BANK_W] + {{(ROW_W - 1) {1'b0}}, reach[BANK_W]};
      wire [ROW_W-1:0] row = next_row == ROWS[ROW_W-1:0] ? {ROW_W{1'b0}} : next_row;

      assign bank_re[gb] = read_ok && used;

      hf_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (SLOT_W),
          .ADDR_W(ROW_W)
      ) u_slots (
          .clk(clk),
          .re(bank_re[gb]),
          .raddr(row),
          .rdata(bank_rdata[gb]),
          .we(write_we_reg[gb]),
          .waddr(write_row_reg[gb]),
          .wdata(write_slot_reg[gb])
      );
    end
  endgenerate

  // IF2
  reg read_ok_reg;
  reg [BANK_W-1:0] first_bank_reg;
  reg [CNT_W-1:0] count_reg;
  reg [OFF_W-1:0] end_reg;
  reg skip_reg;
  reg dangle_reg;
  reg taken_reg;
  reg [PARCELS-1:0] cfi_end_reg;
  reg jal_valid_reg;
  reg [OFF_W-1:0] jal_end_reg;
  reg [START_W-1:0] target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ok_reg <= 1'b0;
    end else begin
      read_ok_reg <= read_ok;
    end
  end

  always @(posedge clk) begin
    if (read_valid) begin
      first_bank_reg <= read_first[BANK_W-1:0];
      count_reg <= read_count;
      end_reg <= read_record[`HF_LB_R_END+:OFF_W];
      skip_reg <= read_record[`HF_LB_R_SKIP];
      dangle_reg <= read_record[`HF_LB_R_DANGLE];
      taken_reg <= read_record[`HF_LB_R_TAKEN];
      cfi_end_reg <= read_record[`HF_LB_R_CFI_END+:PARCELS];
      jal_valid_reg <= read_record[`HF_LB_R_JAL_VALID];
      jal_end_reg <= read_record[`HF_LB_R_JAL_END+:OFF_W];
      target_reg <= record_reg[after(read_index)][`HF_LB_R_START+:START_W];
    end
  end

  reg [UOPS*SLOT_W-1:0] uops_out;
  reg [UOPS-1:0] mask_out;

  always @* begin : rotate
    integer j;
    reg [BANK_W-1:0] bank;
    for (j = 0; j < UOPS; j = j + 1) begin
      bank = first_bank_reg + j[BANK_W-1:0];
      uops_out[SLOT_W*j+:SLOT_W] = bank_rdata[bank];
      mask_out[j] = j < count_reg;
    end
  end

  assign cmp_ok = read_ok_reg && captured;
  assign cmp_mask = mask_out;
  assign cmp_uops = uops_out;
  assign cmp_end = end_reg;
  assign cmp_skip = skip_reg;
  assign cmp_dangle = dangle_reg;
  assign cmp_cfi_end = cfi_end_reg;
  assign cmp_jal_valid = jal_valid_reg;
  assign cmp_jal_end = jal_end_reg;
  assign cmp_taken = taken_reg;
  assign cmp_target = {target_reg, 1'b0};

  // events, one cycle after the cycle they describe
  reg ev_capture_reg;
  reg ev_discard_reg;
  reg [3:0] ev_end_reg;
  wire supply_stops = supply_reg && (supply_end || body_lost);

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_capture_reg <= 1'b0;
      ev_discard_reg <= 1'b0;
      ev_end_reg <= 4'd0;
    end else begin
      ev_capture_reg <= completed;
      ev_discard_reg <= discard && captured;
      ev_end_reg <= {
        supply_stops && body_lost,
        supply_stops && !body_lost && pred_flush,
        supply_stops && !body_lost && !pred_flush && rd_end,
        supply_stops && !body_lost && !pred_flush && !rd_end
      };
    end
  end

  assign ev_capture = ev_capture_reg;
  assign ev_discard = ev_discard_reg;
  assign ev_end_mismatch = ev_end_reg[0];
  assign ev_end_redirect = ev_end_reg[1];
  assign ev_end_flush = ev_end_reg[2];
  assign ev_end_discard = ev_end_reg[3];

endmodule
