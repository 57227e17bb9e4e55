`include "hf_defs.vh"

module hf_fetch (
    input wire clk,
    input wire rst_n,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire fq_valid,
    output wire fq_ready,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire [`HF_VA_W-1:0] fq_start_pc,
    input wire fq_va_bad,
    input wire [`HF_OFF_W-1:0] fq_end,
    input wire fq_taken,
    input wire [`HF_VA_W-1:0] fq_target,
    input wire fq_way_valid,
    input wire [1:0] fq_way,
    input wire pf_valid,
    input wire [`HF_VA_W-1:0] pf_start_pc,
    output wire pf_ready,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    output wire hw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] hw_ptr,
    output wire [1:0] hw_way,
    output wire fp_valid,
    input wire fp_ready,
    output wire [`HF_FTQ_PTR_W-1:0] fp_ptr,
    output wire [`HF_VA_W-1:0] fp_pc,
    output wire [`HF_WIN_BYTES*8-1:0] fp_data,
    output wire fp_fault,
    output wire [`HF_XC_W-1:0] fp_cause,
    output wire [`HF_OFF_W-1:0] fp_end,
    output wire fp_taken,
    output wire [`HF_VA_W-1:0] fp_target,
    output wire fp_skip,
    output wire [`HF_VA_W-1:0] uc_lk_va,
    output wire [`HF_OFF_W-1:0] uc_lk_end,
    input wire uc_lk_hit,
    input wire [`HF_UC_WAY_W-1:0] uc_lk_way,
    input wire uc_lk_pair,
    input wire [`HF_UC_WAY_W-1:0] uc_lk_pair_way,
    output wire uc_rd_valid,
    output wire [`HF_UC_SET_W-1:0] uc_rd_set,
    output wire [`HF_UC_WAY_W-1:0] uc_rd_way,
    output wire uc_rd_pair,
    output wire [`HF_UC_WAY_W-1:0] uc_rd_pair_way,
    output wire [`HF_VA_W-1:0] uc_if2_va,
    input wire uc_cmp_ok,
    output wire uc_take,
    output wire [`HF_FTQ_PTR_W-1:0] uc_take_ptr,
    output wire [`HF_OFF_W-1:0] uc_take_end,
    output wire uc_head_skip,
    output wire outq_busy,
    input wire uc_busy,
    input wire uc_pop,
    input wire uc_fail,
    input wire uc_dangle,
    input wire fence_hold,
    input wire ic_inv_all,
    input wire ic_nofill_all,
    input wire tlb_flush_valid,
    input wire tlb_flush_addr_valid,
    input wire [`HF_VA_W-1:0] tlb_flush_addr,
    input wire tlb_flush_asid_valid,
    input wire [`HF_ASID_W-1:0] tlb_flush_asid,
    input wire [31:0] cfg_ctrl,
    output wire m_ptw_req_valid,
    input wire m_ptw_req_ready,
    output wire m_ptw_req_id,
    output wire [`HF_VPN_W-1:0] m_ptw_req_vpn,
    input wire s_ptw_rsp_valid,
    input wire s_ptw_rsp_id,
    input wire [1:0] s_ptw_rsp_status,
    input wire [1:0] s_ptw_rsp_level,
    input wire [63:0] s_ptw_rsp_pte,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`HF_AXI_ID_W-1:0] m_axi_arid,
    output wire [`HF_PA_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`HF_AXI_ID_W-1:0] m_axi_rid,
    input wire [`HF_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    output wire [`HF_EV_W-1:0] events
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam XC_W = `HF_XC_W;
  localparam WIN_W = `HF_WIN_BYTES * 8;
  localparam PPN_W = `HF_PPN_W;
  localparam ID_W = `HF_AXI_ID_W;
  localparam WAYS = `HF_IC_WAYS;
  localparam WIN_MSB = VA_W - `HF_WIN_OFF_W - 1;

  // fetch buffer
  localparam FB_DEPTH = 4;
  localparam FB_W = 2;
  localparam EPOCH_W = 2;

  localparam OUT_DEPTH = 4;
  localparam OUT_W = 2 * VA_W + WIN_W + XC_W + OFF_W + 3;
  localparam UC_WAY_W = `HF_UC_WAY_W;
  localparam UC_SET_W = `HF_UC_SET_W;

  wire way_pred_en = cfg_ctrl[`HF_CTRL_WAYPRED_EN];
  wire [3:0] satp_mode = satp[63:60];
  wire translate = (priv != `HF_PRIV_M) &&
      (satp_mode == `HF_SATP_SV39 || satp_mode == `HF_SATP_SV48);

  // redirect kill by ftq age
  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // fetch buffer
  wire [FB_W-1:0] fb_head;
  wire [FB_W:0] fb_count;
  wire fb_full;
  wire fb_candidate;
  wire [FB_W-1:0] alloc_slot;
  wire [EPOCH_W-1:0] alloc_epoch;
  wire [FB_W-1:0] issue_slot;
  wire [EPOCH_W-1:0] issue_epoch;
  wire [PTR_W-1:0] issue_ptr;
  wire [VA_W-1:0] issue_va;
  wire [OFF_W-1:0] issue_end;
  wire issue_taken;
  wire issue_way_valid;
  wire issue_way_known;
  wire [1:0] issue_way;
  wire issue_inherit;
  wire issue_fault;
  wire [XC_W-1:0] issue_cause;
  wire issue_uc_ok;
  wire [EPOCH_W-1:0] if2_epoch;
  wire if2_no_uc;
  wire [OFF_W-1:0] if2_end;
  wire if2_taken;
  wire [VA_W-1:0] if2_target;
  wire [VA_W-1:0] head_va;
  wire [PTR_W-1:0] head_ptr;
  wire head_wait_miss;
  wire [`HF_IC_MSHR-1:0] ic_hold;

  // IF1
  reg if1_valid_reg;
  reg [FB_W-1:0] if1_slot_reg;
  reg [EPOCH_W-1:0] if1_epoch_reg;
  reg [PTR_W-1:0] if1_ptr_reg;
  reg [VA_W-1:0] if1_va_reg;
  reg if1_one_way_reg;
  reg [1:0] if1_way_reg;
  reg if1_inherit_reg;
  reg if1_fault_reg;
  reg [XC_W-1:0] if1_cause_reg;
  reg if1_uc_reg;
  reg [UC_WAY_W-1:0] if1_uc_way_reg;
  reg if1_uc_pair_reg;
  reg [UC_WAY_W-1:0] if1_uc_pair_way_reg;

  // IF2
  reg if2_valid_reg;
  reg [FB_W-1:0] if2_slot_reg;
  reg [EPOCH_W-1:0] if2_epoch_reg;
  reg [PTR_W-1:0] if2_ptr_reg;
  reg [VA_W-1:0] if2_va_reg;
  reg if2_fault_reg;
  reg [XC_W-1:0] if2_cause_reg;
  reg if2_tlb_hit_reg;
  reg if2_tlb_fault_reg;
  reg [XC_W-1:0] if2_tlb_cause_reg;
  reg [PPN_W-1:0] if2_tlb_ppn_reg;
  reg if2_tlb_wait_reg;
  reg if2_tlb_walk_reg;
  reg if2_uc_reg;

  // last block delivered, for straddles across the two paths
  reg dl_valid_reg;
  reg dl_uc_reg;
  reg dl_dangle_reg;
  reg [WIN_MSB:0] dl_next_win_reg;
  reg [PTR_W-1:0] dl_ptr_reg;

  // itlb and icache
  wire tlb_hit;
  wire tlb_fault;
  wire [XC_W-1:0] tlb_cause;
  wire [PPN_W-1:0] tlb_ppn;
  wire tlb_wait;
  wire tlb_walk_id;
  wire wk_done;
  wire wk_done_id;
  wire wk_done_fault;
  wire [XC_W-1:0] wk_done_cause;
  wire tlb_ev_miss;
  wire ic_rd_valid;
  wire ic_rd_ready;
  wire [WAYS-1:0] ic_rd_ways;
  wire ic_cmp_valid;
  wire ic_cmp_hit;
  wire [1:0] ic_cmp_way;
  wire ic_cmp_way_read;
  wire ic_cmp_reread;
  wire [WIN_W-1:0] ic_cmp_data;
  wire ic_cmp_wait;
  wire [ID_W-1:0] ic_cmp_id;
  wire ic_cmp_alloc;
  wire ic_fl_valid;
  wire [ID_W-1:0] ic_fl_id;
  wire ic_fl_install;
  wire [1:0] ic_fl_way;
  wire ic_fl_error;

  // IF2 outcome
  // A slot's epoch changes on every allocation, so a copy of an older block that
  // is still in IF1 or IF2 after its slot was reused is ignored.
  wire [FB_W-1:0] if2_offset = if2_slot_reg - fb_head;
  wire if2_live = if2_valid_reg && ({1'b0, if2_offset} < fb_count) &&
      if2_epoch == if2_epoch_reg && !dropped(
      if2_ptr_reg
  ) && !fence_hold;
  wire if2_ic = !if2_uc_reg;
  wire if2_tlb_ok = if2_tlb_hit_reg && !if2_tlb_fault_reg;
  wire if2_fault = if2_ic && (if2_fault_reg || (if2_tlb_hit_reg && if2_tlb_fault_reg));
  wire [XC_W-1:0] if2_fault_cause = if2_fault_reg ? if2_cause_reg : if2_tlb_cause_reg;
  wire if2_data_ok = if2_ic && !if2_fault && if2_tlb_ok && ic_cmp_hit && ic_cmp_way_read;
  wire if2_way_miss = if2_ic && !if2_fault && if2_tlb_ok && ic_cmp_hit && !ic_cmp_way_read;
  wire if2_hit = if2_live && if2_ic && !if2_fault && if2_tlb_ok && ic_cmp_hit;

  // While the micro-op cache delivery stage holds the head, the block behind it may
  // only follow it into that stage, in the cycle the head leaves.
  wire [FB_W-1:0] head_after = fb_head + 1'b1;
  wire if2_turn = uc_busy ? uc_pop && if2_slot_reg == head_after : if2_slot_reg == fb_head;
  wire deliver = if2_live && if2_turn && !uc_busy && (if2_fault || if2_data_ok);

  // A head block that hit in a way it did not read has that way read in the
  // compare cycle and stays in IF2 for one more cycle, while IF1 holds.
  wire reread_ok = if2_live && if2_ic && if2_turn && !uc_busy;
  wire reread = ic_cmp_reread;
  // a copy issued before the delivery stage failed this block must not enter it again
  wire uc_take_now = if2_live && if2_uc_reg && if2_turn && uc_cmp_ok && !if2_no_uc;
  wire next_wait = if2_live && uc_busy && !uc_pop && !uc_fail && if2_slot_reg == head_after;
  wire head_fail = (if2_live && if2_turn && !deliver && !uc_take_now && !reread) || next_wait;
  wire pop = deliver || uc_pop;
  wire head_held = uc_busy && !uc_pop && !uc_fail;

  // IF1 progress
  wire if1_kill = dropped(if1_ptr_reg) || fence_hold;
  wire if1_read = if1_valid_reg && !if1_fault_reg && !if1_kill && !if1_uc_reg;
  wire if1_hold = (if1_read && !ic_rd_ready) || (if1_valid_reg && !if1_kill && reread);
  wire if1_advance = if1_valid_reg && !if1_hold;
  // without the reread, such a block goes straight back to IF1
  wire replay_now = head_fail && if2_way_miss && !if1_hold;
  // a block held behind the reread that took its way from the IF2 block reads the hit way
  wire if1_inherit_hit = reread && if1_inherit_reg && if1_slot_reg == if2_slot_reg + 1'b1;

  // IF0 selection
  wire [2:0] out_count;
  wire [3:0] in_flight = {1'b0, out_count} + {3'd0, if1_valid_reg} + {3'd0, if2_valid_reg};
  wire can_issue = rst_n && !fence_hold && !if1_hold && !replay_now && in_flight < OUT_DEPTH;
  // A backend redirect reaches the FTQ one cycle after it drops everything here, so
  // nothing is taken from the FTQ in its arrival cycle. Otherwise the FTQ already
  // presents a surviving block in a redirect cycle, and the new block is not checked
  // against rd_*.
  assign fq_ready = rst_n && !fence_hold && !fb_full && !(rd_valid && rd_all);
  wire new_alloc = fq_valid && fq_ready;
  wire issue_fb = can_issue && fb_candidate;
  wire issue_new = can_issue && !fb_candidate && new_alloc;

  // predicted way of a new block
  wire new_way_valid;
  wire [1:0] new_way;
  wire new_way_inherit;

  hf_fetch_waypred u_waypred (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .new_alloc(new_alloc),
      .fq_ptr(fq_ptr),
      .fq_start_pc(fq_start_pc),
      .fq_taken(fq_taken),
      .fq_way_valid(fq_way_valid),
      .fq_way(fq_way),
      .new_way_valid(new_way_valid),
      .new_way(new_way),
      .new_way_inherit(new_way_inherit),
      .resolve(if2_hit),
      .resolve_ptr(if2_ptr_reg),
      .deliver(deliver),
      .hw_valid(hw_valid),
      .uc_pop(uc_pop),
      .if2_fault(if2_fault),
      .if2_va(if2_va_reg),
      .if2_taken(if2_taken),
      .hit_way(ic_cmp_way)
  );

  wire [XC_W-1:0] bad_cause = translate ? `HF_XC_IPF : `HF_XC_IAF;

  // micro-op cache lookup of the block about to issue
  assign uc_lk_va  = fb_candidate ? issue_va : fq_start_pc;
  assign uc_lk_end = fb_candidate ? issue_end : fq_end;
  // A block behind an icache block that runs to its window end may have to
  // finish a straddle that predecode holds, which fails in the delivery stage,
  // so it goes through the icache. The record names the block issued last, so
  // a rewind of the issue order clears it. A block sent this way does not set
  // it again, which keeps a straight run behind it in the micro-op cache.
  reg prev_open_reg;
  wire after_open = prev_open_reg && uc_lk_va[`HF_WIN_OFF_W-1:0] == {`HF_WIN_OFF_W{1'b0}};
  wire uc_allowed = fb_candidate ? issue_uc_ok : !fq_va_bad;
  wire issue_uc = uc_lk_hit && uc_allowed && !after_open;
  wire issue_open = !issue_uc && !(uc_lk_hit && uc_allowed);

  // fetch buffer
  hf_fetch_buffer #(
      .FB_DEPTH(FB_DEPTH),
      .FB_W(FB_W),
      .EPOCH_W(EPOCH_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .fence_hold(fence_hold),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .new_alloc(new_alloc),
      .fq_ptr(fq_ptr),
      .fq_start_pc(fq_start_pc),
      .fq_va_bad(fq_va_bad),
      .fq_end(fq_end),
      .fq_taken(fq_taken),
      .fq_target(fq_target),
      .new_way_valid(new_way_valid),
      .new_way(new_way),
      .new_way_inherit(new_way_inherit),
      .bad_cause(bad_cause),
      .issue_fb(issue_fb),
      .issue_new(issue_new),
      .pop(pop),
      .head_fail(head_fail),
      .head_held(head_held),
      .replay_now(replay_now),
      .uc_fail(uc_fail),
      .if2_live(if2_live),
      .if2_uc(if2_uc_reg),
      .if2_slot(if2_slot_reg),
      .deliver(deliver),
      .if2_fault(if2_fault),
      .if2_fault_cause(if2_fault_cause),
      .if2_tlb_hit(if2_tlb_hit_reg),
      .if2_tlb_wait(if2_tlb_wait_reg),
      .if2_tlb_walk(if2_tlb_walk_reg),
      .uc_cmp_ok(uc_cmp_ok),
      .ic_cmp_hit(ic_cmp_hit),
      .if2_hit(if2_hit),
      .ic_cmp_way(ic_cmp_way),
      .ic_cmp_wait(ic_cmp_wait),
      .ic_cmp_id(ic_cmp_id),
      .wk_done(wk_done),
      .wk_done_id(wk_done_id),
      .wk_done_fault(wk_done_fault),
      .wk_done_cause(wk_done_cause),
      .ic_fl_valid(ic_fl_valid),
      .ic_fl_id(ic_fl_id),
      .ic_fl_install(ic_fl_install),
      .ic_fl_way(ic_fl_way),
      .ic_fl_error(ic_fl_error),
      .head(fb_head),
      .count(fb_count),
      .full(fb_full),
      .candidate(fb_candidate),
      .alloc_slot(alloc_slot),
      .alloc_epoch(alloc_epoch),
      .issue_slot(issue_slot),
      .issue_epoch(issue_epoch),
      .issue_ptr(issue_ptr),
      .issue_va(issue_va),
      .issue_end(issue_end),
      .issue_taken(issue_taken),
      .issue_way_valid(issue_way_valid),
      .issue_way_known(issue_way_known),
      .issue_way(issue_way),
      .issue_inherit(issue_inherit),
      .issue_fault(issue_fault),
      .issue_cause(issue_cause),
      .issue_uc_ok(issue_uc_ok),
      .if2_epoch(if2_epoch),
      .if2_no_uc(if2_no_uc),
      .if2_end(if2_end),
      .if2_taken(if2_taken),
      .if2_target(if2_target),
      .head_va(head_va),
      .head_ptr(head_ptr),
      .head_wait_miss(head_wait_miss),
      .ic_hold(ic_hold)
  );

  // IF0 to IF1
  always @(posedge clk) begin
    if (!rst_n) begin
      if1_valid_reg <= 1'b0;
    end else if (replay_now) begin
      if1_valid_reg <= 1'b1;
    end else if (issue_fb || issue_new) begin
      if1_valid_reg <= 1'b1;
    end else if (!if1_hold) begin
      if1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (replay_now) begin
      if1_slot_reg <= if2_slot_reg;
      if1_epoch_reg <= if2_epoch_reg;
      if1_ptr_reg <= if2_ptr_reg;
      if1_va_reg <= if2_va_reg;
      if1_one_way_reg <= 1'b1;
      if1_way_reg <= ic_cmp_way;
      if1_inherit_reg <= 1'b0;
      if1_fault_reg <= 1'b0;
      if1_cause_reg <= if2_cause_reg;
      if1_uc_reg <= 1'b0;
    end else if (if1_inherit_hit) begin
      if1_one_way_reg <= 1'b1;
      if1_way_reg <= ic_cmp_way;
    end else if (issue_fb) begin
      if1_slot_reg <= issue_slot;
      if1_epoch_reg <= issue_epoch;
      if1_ptr_reg <= issue_ptr;
      if1_va_reg <= issue_va;
      if1_one_way_reg <= issue_way_valid && (issue_way_known || way_pred_en);
      if1_way_reg <= issue_way;
      if1_inherit_reg <= issue_inherit;
      if1_fault_reg <= issue_fault;
      if1_cause_reg <= issue_cause;
      if1_uc_reg <= issue_uc;
    end else if (issue_new) begin
      if1_slot_reg <= alloc_slot;
      if1_epoch_reg <= alloc_epoch + 1'b1;
      if1_ptr_reg <= fq_ptr;
      if1_va_reg <= fq_start_pc;
      if1_one_way_reg <= new_way_valid && way_pred_en;
      if1_way_reg <= new_way;
      if1_inherit_reg <= new_way_inherit;
      if1_fault_reg <= fq_va_bad;
      if1_cause_reg <= bad_cause;
      if1_uc_reg <= issue_uc;
    end
  end

  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};

  always @(posedge clk) begin
    if (!rst_n || rd_valid || uc_fail || (head_fail && !replay_now)) begin
      prev_open_reg <= 1'b0;
    end else if (replay_now) begin
      prev_open_reg <= if2_end == LAST_PARCEL && !if2_taken;
    end else if (issue_fb) begin
      prev_open_reg <= issue_open && issue_end == LAST_PARCEL && !issue_taken;
    end else if (issue_new) begin
      prev_open_reg <= issue_open && fq_end == LAST_PARCEL && !fq_taken;
    end
  end

  always @(posedge clk) begin
    if ((issue_fb || issue_new) && !replay_now && issue_uc) begin
      if1_uc_way_reg <= uc_lk_way;
      if1_uc_pair_reg <= uc_lk_pair;
      if1_uc_pair_way_reg <= uc_lk_pair_way;
    end
  end

  // IF1 lookup and array read
  assign ic_rd_valid = if1_read;
  assign ic_rd_ways = if1_one_way_reg ? (4'b0001 << if1_way_reg) : 4'b1111;

  // micro-op cache data read in place of the icache and ITLB
  assign uc_rd_valid = if1_valid_reg && if1_uc_reg && !if1_kill;
  assign uc_rd_set = if1_va_reg[UC_SET_W+`HF_WIN_OFF_W-1:`HF_WIN_OFF_W];
  assign uc_rd_way = if1_uc_way_reg;
  assign uc_rd_pair = if1_uc_pair_reg;
  assign uc_rd_pair_way = if1_uc_pair_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      if2_valid_reg <= 1'b0;
    end else if (!reread) begin
      if2_valid_reg <= if1_advance && !if1_kill;
    end
  end

  wire if2_load = if1_advance && !reread;

  always @(posedge clk) begin
    if (if2_load) begin
      if2_slot_reg <= if1_slot_reg;
      if2_epoch_reg <= if1_epoch_reg;
      if2_ptr_reg <= if1_ptr_reg;
      if2_va_reg <= if1_va_reg;
      if2_fault_reg <= if1_fault_reg;
      if2_cause_reg <= if1_cause_reg;
      if2_uc_reg <= if1_uc_reg;
    end
    if (if2_load && !if1_uc_reg) begin
      if2_tlb_hit_reg   <= tlb_hit;
      if2_tlb_fault_reg <= tlb_fault;
      if2_tlb_cause_reg <= tlb_cause;
      if2_tlb_ppn_reg   <= tlb_ppn;
      if2_tlb_wait_reg  <= tlb_wait;
      if2_tlb_walk_reg  <= tlb_walk_id;
    end
  end

  // IF2 compare and delivery
  assign ic_cmp_valid = if2_live && if2_ic && !if2_fault_reg && if2_tlb_ok;

  // hand-over to the micro-op cache delivery stage
  assign uc_if2_va = if2_va_reg;
  assign uc_take = uc_take_now;
  assign uc_take_ptr = if2_ptr_reg;
  assign uc_take_end = if2_end;
  assign outq_busy = out_count != 3'd0;

  // Straddle continuation after a block from the micro-op cache. The dangle flag comes
  // with the block's final end, so a redirect that keeps the block leaves the record.
  wire head_seq = dl_valid_reg && head_va[VA_W-1:`HF_WIN_OFF_W] == dl_next_win_reg &&
      head_va[`HF_WIN_OFF_W-1:0] == {`HF_WIN_OFF_W{1'b0}};
  wire head_skip = head_seq && dl_uc_reg && dl_dangle_reg;
  assign uc_head_skip = head_skip;

  wire dl_cut = dropped(dl_ptr_reg);

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      dl_valid_reg <= 1'b0;
    end else if (pop) begin
      dl_valid_reg <= 1'b1;
    end else if (dl_cut) begin
      dl_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      dl_uc_reg <= uc_pop;
      dl_dangle_reg <= uc_pop && uc_dangle;
      dl_next_win_reg <= head_va[VA_W-1:`HF_WIN_OFF_W] + 1'b1;
      dl_ptr_reg <= head_ptr;
    end
  end

  wire [OUT_W-1:0] out_entry = {
    head_skip,
    if2_va_reg,
    if2_fault ? {WIN_W{1'b0}} : ic_cmp_data,
    if2_fault,
    if2_fault ? if2_fault_cause : {XC_W{1'b0}},
    if2_end,
    if2_taken,
    if2_target
  };

  wire [OUT_W-1:0] head_entry;
  wire out_head_valid;

  hf_fetch_outq #(
      .ENTRY_W(OUT_W)
  ) u_outq (
      .clk(clk),
      .rst_n(rst_n),
      .flush(fence_hold),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .push(deliver),
      .push_entry(out_entry),
      .push_ptr(if2_ptr_reg),
      .count(out_count),
      .head_valid(out_head_valid),
      .pop(fp_ready),
      .head_entry(head_entry),
      .head_ptr(fp_ptr)
  );

  assign fp_valid = out_head_valid;
  assign {fp_skip, fp_pc, fp_data, fp_fault, fp_cause, fp_end, fp_taken, fp_target} = head_entry;

  assign hw_valid = deliver && !if2_fault;
  assign hw_ptr = if2_ptr_reg;
  assign hw_way = ic_cmp_way;

  // prefetch probes use the lookup and tag port in cycles without a demand read
  wire pf_probe_valid;
  wire [VA_W-1:0] pf_probe_va;
  wire pf_cmp_probe;
  wire pf_cmp_valid;
  wire [PPN_W-1:0] pf_cmp_tag;
  wire ic_pf_room;
  wire ic_ev_pf_issue;
  wire ic_ev_pf_used;
  wire ic_ev_pf_evict;
  wire ic_ev_pf_drop;
  wire [VA_W-1:0] tlb_lk_va = if1_read ? if1_va_reg : pf_probe_va;

  hf_prefetch u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cfg_ctrl[`HF_CTRL_PREFETCH_EN]),
      .stop(rd_valid || fence_hold),
      .fq_valid(pf_valid),
      .fq_start_pc(pf_start_pc),
      .fq_ready(pf_ready),
      .port_free(!ic_rd_valid && ic_rd_ready),
      .room(ic_pf_room),
      .lk_hit(tlb_hit),
      .lk_fault(tlb_fault),
      .lk_ppn(tlb_ppn),
      .wk_done(wk_done),
      .probe_valid(pf_probe_valid),
      .probe_va(pf_probe_va),
      .cmp_probe(pf_cmp_probe),
      .cmp_valid(pf_cmp_valid),
      .cmp_tag(pf_cmp_tag)
  );

  hf_itlb u_itlb (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .lk_valid(if1_read),
      .lk_va(tlb_lk_va),
      .lk_hit(tlb_hit),
      .lk_fault(tlb_fault),
      .lk_cause(tlb_cause),
      .lk_ppn(tlb_ppn),
      .lk_wait(tlb_wait),
      .lk_walk_id(tlb_walk_id),
      .wk_done(wk_done),
      .wk_done_id(wk_done_id),
      .wk_done_fault(wk_done_fault),
      .wk_done_cause(wk_done_cause),
      .flush_valid(tlb_flush_valid),
      .flush_addr_valid(tlb_flush_addr_valid),
      .flush_addr(tlb_flush_addr),
      .flush_asid_valid(tlb_flush_asid_valid),
      .flush_asid(tlb_flush_asid),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(s_ptw_rsp_valid),
      .s_ptw_rsp_id(s_ptw_rsp_id),
      .s_ptw_rsp_status(s_ptw_rsp_status),
      .s_ptw_rsp_level(s_ptw_rsp_level),
      .s_ptw_rsp_pte(s_ptw_rsp_pte),
      .ev_miss(tlb_ev_miss)
  );

  hf_icache u_icache (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(ic_rd_valid || pf_probe_valid),
      .rd_ready(ic_rd_ready),
      .rd_set(tlb_lk_va[13:6]),
      .rd_half(tlb_lk_va[`HF_WIN_OFF_W]),
      .rd_ways(ic_rd_ways),
      .rd_probe(!ic_rd_valid),
      .pf_room(ic_pf_room),
      .cmp_valid(pf_cmp_probe ? pf_cmp_valid : ic_cmp_valid),
      .cmp_tag(pf_cmp_probe ? pf_cmp_tag : if2_tlb_ppn_reg),
      .cmp_hit(ic_cmp_hit),
      .cmp_way(ic_cmp_way),
      .cmp_way_read(ic_cmp_way_read),
      .cmp_reread_ok(reread_ok),
      .cmp_reread(ic_cmp_reread),
      .cmp_data(ic_cmp_data),
      .cmp_wait(ic_cmp_wait),
      .cmp_id(ic_cmp_id),
      .cmp_alloc(ic_cmp_alloc),
      .fl_valid(ic_fl_valid),
      .fl_id(ic_fl_id),
      .fl_install(ic_fl_install),
      .fl_way(ic_fl_way),
      .fl_error(ic_fl_error),
      .hold(ic_hold),
      .ev_pf_issue(ic_ev_pf_issue),
      .ev_pf_used(ic_ev_pf_used),
      .ev_pf_evict(ic_ev_pf_evict),
      .ev_pf_drop(ic_ev_pf_drop),
      .inv_all(ic_inv_all),
      .nofill_all(ic_nofill_all),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // events
  wire ic_read = ic_rd_valid && ic_rd_ready;
  reg [`HF_EV_W-1:0] ev;
  always @(*) begin
    ev = {`HF_EV_W{1'b0}};
    ev[`HF_EVF_BLOCK] = new_alloc;
    ev[`HF_EVF_IC_ACCESS] = ic_read;
    ev[`HF_EVF_IC_MISS] = ic_cmp_alloc;
    ev[`HF_EVF_WAY1] = (ic_read && if1_one_way_reg) || reread;
    ev[`HF_EVF_WAY4] = ic_read && !if1_one_way_reg;
    ev[`HF_EVF_TLB_MISS] = tlb_ev_miss;
    ev[`HF_EVF_WAY_REPLAY] = (head_fail && if2_way_miss) || reread;
    ev[`HF_EVF_UC_MISS] = deliver && cfg_ctrl[`HF_CTRL_UC_EN];
    ev[`HF_EVF_PF_ISSUE] = ic_ev_pf_issue;
    ev[`HF_EVF_PF_USED] = ic_ev_pf_used;
    ev[`HF_EVF_PF_EVICT] = ic_ev_pf_evict;
    ev[`HF_EVF_PF_DROP] = ic_ev_pf_drop;
    ev[`HF_EVF_MISS_STALL] = head_wait_miss;
  end
  assign events = ev;

  wire unused_ok = &{1'b0, cfg_ctrl, satp[59:0]};

endmodule
