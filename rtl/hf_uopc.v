`include "hf_defs.vh"

module hf_uopc (
    input wire clk,
    input wire rst_n,
    input wire pd_valid,
    output wire pd_ready,
    input wire [`HF_FTQ_PTR_W-1:0] pd_ptr,
    input wire [`HF_VA_W-1:0] pd_pc,
    input wire [`HF_PARCELS-1:0] pd_start,
    input wire [`HF_PARCELS*`HF_INSN_W-1:0] pd_insn,
    input wire [`HF_PARCELS-1:0] pd_fault,
    input wire [`HF_PARCELS*`HF_XC_W-1:0] pd_cause,
    input wire [`HF_PARCELS-1:0] pd_tval_next,
    input wire pd_straddle_taken,
    input wire [`HF_PARCELS*`HF_OFF_W-1:0] pd_rank,
    input wire [`HF_OFF_W-1:0] pd_end,
    input wire pd_taken,
    input wire [`HF_FTQ_DEPTH-1:0] ftq_va_ovf,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire lb_rd_ahead,
    input wire bp_rd_valid,
    input wire bp_rd_all,
    input wire bp_rd_keep,
    input wire bp_rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] bp_rd_ptr,
    input wire bp_rd_mispred,
    input wire fence_hold,
    input wire uc_inv_all,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire [31:0] cfg_ctrl,
    input wire [`HF_VA_W-1:0] uc_lk_va,
    input wire [`HF_OFF_W-1:0] uc_lk_end,
    // verilator lint_off UNUSEDSIGNAL
    // the loop buffer takes these; the micro-op cache of build P looks up without them
    input wire uc_lk_taken,
    input wire [`HF_VA_W-1:0] uc_lk_target,
    input wire [`HF_FTQ_PTR_W-1:0] uc_lk_ptr,
    input wire uc_lk_issue,
    input wire uc_lk_issue_lb,
    input wire uc_lk_convert,
    input wire uc_lk_rejoin,
    input wire [`HF_VA_W-1:0] uc_lk_convert_target,
    input wire uc_lk_keep,
    input wire uc_lk_drop,
    input wire pred_flush,
    input wire be_rd_valid,
    input wire [`HF_RDK_W-1:0] be_rd_kind,
    input wire [`HF_FTQ_PTR_W-1:0] be_rd_ptr,
    input wire [`HF_OFF_W-1:0] be_rd_offset,
    input wire be_commit_valid,
    input wire [`HF_FTQ_PTR_W-1:0] be_commit_ptr,
    // verilator lint_on UNUSEDSIGNAL
    output wire uc_lk_hit,
    output wire uc_lk_start,
    output wire [`HF_OFF_W-1:0] uc_lk_rec_end,
    output wire uc_lk_rec_taken,
    output wire [`HF_VA_W-1:0] uc_lk_rec_target,
    output wire [`HF_UC_WAY_W-1:0] uc_lk_way,
    output wire uc_lk_pair,
    output wire [`HF_UC_WAY_W-1:0] uc_lk_pair_way,
    output wire uc_supply,
    input wire uc_rd_valid,
    input wire [`HF_UC_SET_W-1:0] uc_rd_set,
    input wire [`HF_UC_WAY_W-1:0] uc_rd_way,
    input wire uc_rd_pair,
    input wire [`HF_UC_WAY_W-1:0] uc_rd_pair_way,
    input wire [`HF_VA_W-1:0] uc_if2_va,
    output wire uc_cmp_ok,
    output wire uc_cmp_dangle,
    input wire uc_take,
    input wire [`HF_FTQ_PTR_W-1:0] uc_take_ptr,
    input wire [`HF_OFF_W-1:0] uc_take_end,
    input wire uc_head_skip,
    input wire outq_busy,
    input wire pdec_busy,
    input wire pdec_wait,
    input wire pdec_hold_valid,
    input wire [`HF_FTQ_PTR_W-1:0] pdec_hold_ptr,
    output wire uc_busy,
    output wire uc_wait,
    output wire uc_pop,
    output wire uc_pop_known,
    output wire uc_take_open,
    output wire uc_fail,
    output wire uc_dangle,
    output wire [`HF_FTQ_PTR_W-1:0] ue_ptr,
    input wire ue_final,
    input wire [`HF_OFF_W-1:0] ue_end,
    input wire ue_taken,
    input wire [`HF_VA_W-1:0] ue_target,
    input wire [`HF_CFI_W-1:0] ue_cfi,
    input wire un_final,
    input wire [`HF_OFF_W-1:0] un_end,
    input wire un_taken,
    input wire [`HF_VA_W-1:0] un_target,
    input wire [`HF_CFI_W-1:0] un_cfi,
    output wire uc_straddle_valid,
    output wire [`HF_FTQ_PTR_W-1:0] uc_straddle_ptr,
    output wire [`HF_CFI_W-1:0] uc_straddle_cfi,
    output wire [`HF_VA_W-1:0] uc_straddle_target,
    output wire sw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] sw_ptr,
    output wire uc_er_valid,
    output wire [`HF_FTQ_PTR_W-1:0] uc_er_ptr,
    output wire [`HF_OFF_W-1:0] uc_er_end,
    output wire uc_er_taken,
    output wire [`HF_VA_W-1:0] uc_er_target,
    output wire [`HF_CFI_W-1:0] uc_er_cfi,
    input wire f2_valid,
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input wire [`HF_OFF_W-1:0] f2_end,
    input wire f2_taken,
    input wire [`HF_VA_W-1:0] f2_target,
    input wire [`HF_CFI_W-1:0] f2_cfi,
    output wire uw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] uw_ptr,
    output wire [`HF_BTB_SLOTS-1:0] uw_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] uw_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] uw_slot_cfi,
    output wire [`HF_BTB_SLOTS-1:0] uw_slot_rvc,
    output wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] uw_slot_target,
    output wire [`HF_UC_CNT_W-1:0] uc_delivered,
    output wire [3:0] dec_delivered,
    output wire [`HF_DEC_W-1:0] m_uop_valid,
    input wire m_uop_ready,
    output wire [`HF_DEC_W*`HF_UOP_W-1:0] m_uop_data,
    output wire [`HF_EV_W-1:0] events
);

  localparam LANES = `HF_DEC_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam INSN_W = `HF_INSN_W;
  localparam XC_W = `HF_XC_W;
  localparam UOP_W = `HF_UOP_W;
  localparam OFF_W = `HF_OFF_W;
  localparam SLOT_W = `HF_UC_SLOT_W;
  localparam UC_UOPS = `HF_UC_BLOCK_UOPS;
  localparam CNT_W = `HF_UC_CNT_W;
  localparam QUEUE_DEPTH = `HF_UOPQ_DEPTH;

  wire uc_enable = cfg_ctrl[`HF_CTRL_UC_EN];
  wire unused_ctrl = ^cfg_ctrl[31:1];

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // D0: instruction buffer and alignment, D1 lane registers
  wire issue_allow;
  wire head_allow;
  wire next_allow;
  wire ibuf_empty;
  wire ibuf_one;
  wire [PTR_W-1:0] ibuf_head_ptr;
  wire [PTR_W-1:0] ibuf_next_ptr;
  wire [LANES-1:0] d1_valid_reg;
  wire [LANES*INSN_W-1:0] d1_insn_reg;
  wire [LANES*VA_W-1:0] d1_pc_reg;
  wire [LANES*PTR_W-1:0] d1_ptr_reg;
  wire [LANES-1:0] d1_fault_reg;
  wire [LANES*XC_W-1:0] d1_cause_reg;
  wire [LANES-1:0] d1_tval_next_reg;
  wire [LANES-1:0] d1_pred_taken_reg;
  wire [LANES-1:0] d1_last_reg;
  wire [LANES*OFF_W-1:0] d1_start_reg;

  hf_uopc_ibuf u_ibuf (
      .clk(clk),
      .rst_n(rst_n),
      .pd_valid(pd_valid),
      .pd_ready(pd_ready),
      .pd_ptr(pd_ptr),
      .pd_pc(pd_pc),
      .pd_start(pd_start),
      .pd_insn(pd_insn),
      .pd_fault(pd_fault),
      .pd_cause(pd_cause),
      .pd_tval_next(pd_tval_next),
      .pd_straddle_taken(pd_straddle_taken),
      .pd_rank(pd_rank),
      .pd_end(pd_end),
      .pd_taken(pd_taken),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .fence_hold(fence_hold),
      .issue_allow(issue_allow),
      .head_allow(head_allow),
      .next_allow(next_allow),
      .held_one(ibuf_one),
      .held_head_ptr(ibuf_head_ptr),
      .held_next_ptr(ibuf_next_ptr),
      .d1_valid_reg(d1_valid_reg),
      .d1_insn_reg(d1_insn_reg),
      .d1_pc_reg(d1_pc_reg),
      .d1_ptr_reg(d1_ptr_reg),
      .d1_fault_reg(d1_fault_reg),
      .d1_cause_reg(d1_cause_reg),
      .d1_tval_next_reg(d1_tval_next_reg),
      .d1_pred_taken_reg(d1_pred_taken_reg),
      .d1_last_reg(d1_last_reg),
      .d1_start_reg(d1_start_reg),
      .empty(ibuf_empty)
  );

  // D1: decoders
  wire [LANES*UOP_W-1:0] d1_uop;

  // 48-bit overflow of each lane's block start, looked up by FTQ index
  wire [(1 << `HF_FTQ_IDX_W)-1:0] ovf_by_index = {
    {((1 << `HF_FTQ_IDX_W) - `HF_FTQ_DEPTH) {1'b0}}, ftq_va_ovf
  };

  reg [LANES-1:0] d1_live;
  reg [3:0] d1_count;
  reg [3:0] delivered_count;
  reg [LANES-1:0] delivered_reg;
  integer k;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_decode
      hf_uopc_decode u_decode (
          .insn(d1_insn_reg[INSN_W*lane+:INSN_W]),
          .pc(d1_pc_reg[VA_W*lane+:VA_W]),
          .ftq_ptr(d1_ptr_reg[PTR_W*lane+:PTR_W]),
          .pred_taken(d1_pred_taken_reg[lane]),
          .fetch_fault(d1_fault_reg[lane]),
          .fetch_cause(d1_cause_reg[XC_W*lane+:XC_W]),
          .fetch_tval_next(d1_tval_next_reg[lane]),
          .fetch_ovf(ovf_by_index[d1_ptr_reg[PTR_W*lane+:`HF_FTQ_IDX_W]]),
          .uop(d1_uop[UOP_W*lane+:UOP_W])
      );
    end
  endgenerate

  // D1's valid lanes are a prefix, so their count is encoded from the last one rather than
  // added up
  always @* begin
    d1_count = 4'd0;
    delivered_count = 4'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      d1_live[k] = d1_valid_reg[k] && !fence_hold && !dropped(d1_ptr_reg[PTR_W*k+:PTR_W]);
      if (d1_valid_reg[k] && (k == LANES - 1 || !d1_valid_reg[k+1])) begin
        d1_count = d1_count | (k[3:0] + 1'b1);
      end
      delivered_count = delivered_count + {3'd0, delivered_reg[k]};
    end
  end

  // decoded micro-ops counted one cycle after D1
  always @(posedge clk) begin
    if (!rst_n) begin
      delivered_reg <= {LANES{1'b0}};
    end else begin
      delivered_reg <= d1_live;
    end
  end

  // micro-op store: the micro-op cache, or the loop buffer where there is one
  wire [UC_UOPS-1:0] cmp_mask;
  wire [UC_UOPS*SLOT_W-1:0] cmp_uops;
  wire [OFF_W-1:0] cmp_end;
  wire cmp_skip;
  wire cmp_dangle;
  wire [`HF_PARCELS-1:0] cmp_cfi_end;
  wire cmp_jal_valid;
  wire [OFF_W-1:0] cmp_jal_end;
  wire cmp_taken;
  wire [VA_W-1:0] cmp_target;
  wire ev_fill;
  wire ev_inval;
  wire [3:0] ev_end;

  generate
    if (`HF_LB_UOPS == 0) begin : g_cache
      wire unused_rd_ahead = lb_rd_ahead;
      // micro-op cache fill from D1
      wire fill_valid;
      wire [PTR_W-1:0] fill_ptr;
      wire [`HF_VA_W-1:0] fill_va;
      wire [UC_UOPS-1:0] fill_mask;
      wire [UC_UOPS*SLOT_W-1:0] fill_uops;
      wire [OFF_W-1:0] fill_end;
      wire fill_skip;
      wire fill_dangle;
      wire [`HF_PARCELS-1:0] fill_cfi_end;
      wire fill_jal_valid;
      wire [OFF_W-1:0] fill_jal_end;

      // A block that starts with the second half of a straddling transfer and ends at
      // parcel 0 holds no micro-op, so it is filled from its predecode record.
      wire empty_block = pd_pc[OFF_W:1] == {OFF_W{1'b0}} && pd_end == {OFF_W{1'b0}} &&
          !pd_start[0] && !(|pd_fault);
      wire empty_valid = pd_valid && pd_ready && !fence_hold && empty_block;
      wire empty_dropped = dropped(pd_ptr) || (rd_valid && pd_ptr == rd_ptr);

      // Fills follow the redirect as the predictors see it, where a backend redirect
      // arrives one cycle late and names the block it rewrites, rather than the drop
      // broadcast, which discards every block in its arrival cycle.
      hf_uopc_fill u_fill (
          .clk(clk),
          .rst_n(rst_n),
          .rd_valid(bp_rd_valid),
          .rd_all(bp_rd_all),
          .rd_keep(bp_rd_keep),
          .rd_flush_self(bp_rd_flush_self),
          .rd_ptr(bp_rd_ptr),
          .rd_mispred(bp_rd_mispred),
          .fence_hold(fence_hold),
          .inv_all(uc_inv_all),
          .empty_valid(empty_valid),
          .empty_dropped(empty_dropped),
          .empty_ptr(pd_ptr),
          .empty_va(pd_pc),
          .lane_valid(d1_live),
          .lane_uop(d1_uop),
          .lane_last(d1_last_reg),
          .lane_start(d1_start_reg),
          .fill_valid(fill_valid),
          .fill_ptr(fill_ptr),
          .fill_va(fill_va),
          .fill_mask(fill_mask),
          .fill_uops(fill_uops),
          .fill_end(fill_end),
          .fill_skip(fill_skip),
          .fill_dangle(fill_dangle),
          .fill_cfi_end(fill_cfi_end),
          .fill_jal_valid(fill_jal_valid),
          .fill_jal_end(fill_jal_end)
      );

      // micro-op cache arrays

      hf_uopc_cache u_cache (
          .clk(clk),
          .rst_n(rst_n),
          .enable(uc_enable),
          .priv(priv),
          .satp(satp),
          .lk_va(uc_lk_va),
          .lk_end(uc_lk_end),
          .lk_hit(uc_lk_hit),
          .lk_way(uc_lk_way),
          .lk_pair(uc_lk_pair),
          .lk_pair_way(uc_lk_pair_way),
          .rd_valid(uc_rd_valid),
          .rd_set(uc_rd_set),
          .rd_way(uc_rd_way),
          .rd_pair(uc_rd_pair),
          .rd_pair_way(uc_rd_pair_way),
          .cmp_va(uc_if2_va),
          .cmp_ok(uc_cmp_ok),
          .cmp_mask(cmp_mask),
          .cmp_uops(cmp_uops),
          .cmp_end(cmp_end),
          .cmp_skip(cmp_skip),
          .cmp_dangle(cmp_dangle),
          .cmp_cfi_end(cmp_cfi_end),
          .cmp_jal_valid(cmp_jal_valid),
          .cmp_jal_end(cmp_jal_end),
          .redirect_valid(bp_rd_valid),
          .redirect_all(bp_rd_all),
          .redirect_ptr(bp_rd_ptr),
          .redirect_mispred(bp_rd_mispred),
          .fence_hold(fence_hold),
          .fill_valid(fill_valid),
          .fill_ptr(fill_ptr),
          .fill_va(fill_va),
          .fill_mask(fill_mask),
          .fill_uops(fill_uops),
          .fill_end(fill_end),
          .fill_skip(fill_skip),
          .fill_dangle(fill_dangle),
          .fill_cfi_end(fill_cfi_end),
          .fill_jal_valid(fill_jal_valid),
          .fill_jal_end(fill_jal_end),
          .inv_all(uc_inv_all),
          .ev_fill(ev_fill)
      );

      assign cmp_taken = 1'b0;
      assign cmp_target = {VA_W{1'b0}};
      assign ev_inval = uc_inv_all;
      assign ev_end = 4'd0;
      assign uc_supply = 1'b0;
      assign uc_lk_start = 1'b0;
      assign uc_lk_rec_end = {`HF_OFF_W{1'b0}};
      assign uc_lk_rec_taken = 1'b0;
      assign uc_lk_rec_target = {VA_W{1'b0}};
    end else begin : g_loop
      wire [`HF_UC_WAY_W-1:0] lk_index;
      wire unused_cache_ports = ^{uc_rd_set, uc_rd_pair, uc_rd_pair_way};
      wire unused_fill_redirect = ^{
        bp_rd_valid, bp_rd_all, bp_rd_keep, bp_rd_flush_self, bp_rd_ptr, bp_rd_mispred
      };

      hf_lbuf u_lbuf (
          .clk(clk),
          .rst_n(rst_n),
          .enable(uc_enable),
          .priv(priv),
          .satp(satp),
          .pred_flush(pred_flush),
          .fence_hold(fence_hold),
          .inv_all(uc_inv_all),
          .rd_valid(rd_valid),
          .rd_all(rd_all),
          .rd_keep(rd_keep),
          .rd_flush_self(rd_flush_self),
          .rd_ptr(rd_ptr),
          .rd_ahead(lb_rd_ahead),
          .be_rd_valid(be_rd_valid),
          .be_rd_kind(be_rd_kind),
          .be_rd_ptr(be_rd_ptr),
          .be_rd_offset(be_rd_offset),
          .be_commit_valid(be_commit_valid),
          .be_commit_ptr(be_commit_ptr),
          .lk_va(uc_lk_va),
          .lk_end(uc_lk_end),
          .lk_taken(uc_lk_taken),
          .lk_target(uc_lk_target),
          .lk_hit(uc_lk_hit),
          .lk_start(uc_lk_start),
          .lk_rec_end(uc_lk_rec_end),
          .lk_rec_taken(uc_lk_rec_taken),
          .lk_rec_target(uc_lk_rec_target),
          .lk_index(lk_index),
          .lk_issue(uc_lk_issue),
          .lk_issue_lb(uc_lk_issue_lb),
          .lk_keep(uc_lk_keep),
          .lk_drop(uc_lk_drop),
          .lk_ptr(uc_lk_ptr),
          .convert_valid(uc_lk_convert),
          .rejoin_valid(uc_lk_rejoin),
          .convert_target(uc_lk_convert_target),
          .supply_running(uc_supply),
          .read_valid(uc_rd_valid),
          .read_index(uc_rd_way),
          .cmp_ok(uc_cmp_ok),
          .cmp_mask(cmp_mask),
          .cmp_uops(cmp_uops),
          .cmp_end(cmp_end),
          .cmp_skip(cmp_skip),
          .cmp_dangle(cmp_dangle),
          .cmp_cfi_end(cmp_cfi_end),
          .cmp_jal_valid(cmp_jal_valid),
          .cmp_jal_end(cmp_jal_end),
          .cmp_taken(cmp_taken),
          .cmp_target(cmp_target),
          .dl_fail(uc_fail),
          .lane_valid(d1_live),
          .lane_uop(d1_uop),
          .lane_last(d1_last_reg),
          .lane_start(d1_start_reg),
          .ev_capture(ev_fill),
          .ev_discard(ev_inval),
          .ev_end_mismatch(ev_end[0]),
          .ev_end_redirect(ev_end[1]),
          .ev_end_flush(ev_end[2]),
          .ev_end_discard(ev_end[3])
      );

      assign uc_lk_way = lk_index;
      assign uc_lk_pair = 1'b0;
      assign uc_lk_pair_way = {`HF_UC_WAY_W{1'b0}};
    end
  endgenerate

  // Delivery stage of micro-op cache blocks, behind every older block in the decoders.
  // D1 is left out: with the rest of the decoders empty in a cycle, D0 issued nothing
  // then, so D1 is empty when the stage writes in the next cycle.
  wire [5:0] queue_count;
  wire [3:0] queue_show;
  wire decode_busy = outq_busy || pdec_busy || !ibuf_empty;

  // A straddle held in predecode needs the stage's block only when no older window is
  // left in the output queue. Blocks leave fetch in FTQ order and the stage holds the
  // fetch head, so a window still queued is the one the held block waits for.
  wire straddle_forbid = pdec_wait && !outq_busy;
  wire [UC_UOPS-1:0] uc_out_valid;
  wire [UC_UOPS*UOP_W-1:0] uc_out_uop;
  wire [CNT_W-1:0] uc_out_count;
  wire [PTR_W-1:0] uc_out_ptr;
  wire leave_open;

  // the FTQ entry of the block taken into the delivery stage, read in the take cycle
  assign ue_ptr = uc_take_ptr;
  assign uc_cmp_dangle = cmp_dangle;

  hf_uopc_deliver u_deliver (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .fence_hold(fence_hold),
      .take(uc_take),
      .take_ptr(uc_take_ptr),
      .take_va(uc_if2_va),
      .take_end(uc_take_end),
      .line_mask(cmp_mask),
      .line_uops(cmp_uops),
      .line_end(cmp_end),
      .line_skip(cmp_skip),
      .line_dangle(cmp_dangle),
      .line_cfi_end(cmp_cfi_end),
      .line_jal_valid(cmp_jal_valid),
      .line_jal_end(cmp_jal_end),
      .line_taken(cmp_taken),
      .line_target(cmp_target),
      .head_skip(uc_head_skip),
      .head_forbid(straddle_forbid),
      .ue_final(ue_final),
      .ue_end(ue_end),
      .ue_taken(ue_taken),
      .ue_target(ue_target),
      .ue_cfi(ue_cfi),
      .un_final(un_final),
      .un_end(un_end),
      .un_taken(un_taken),
      .un_target(un_target),
      .un_cfi(un_cfi),
      .f2_valid(f2_valid),
      .f2_ptr(f2_ptr),
      .f2_end(f2_end),
      .f2_taken(f2_taken),
      .f2_target(f2_target),
      .f2_cfi(f2_cfi),
      .decode_busy(decode_busy),
      .d1_count(d1_count),
      .pd_valid(pd_valid),
      .pd_ptr(pd_ptr),
      .queue_count(queue_count),
      .queue_show(queue_show),
      .rename_ready(m_uop_ready),
      .outq_busy(outq_busy),
      .leave_open(leave_open),
      .busy(uc_busy),
      .waiting(uc_wait),
      .pop(uc_pop),
      .pop_known(uc_pop_known),
      .fail(uc_fail),
      .dangle(uc_dangle),
      .straddle_valid(uc_straddle_valid),
      .straddle_ptr(uc_straddle_ptr),
      .straddle_cfi(uc_straddle_cfi),
      .straddle_target(uc_straddle_target),
      .sw_valid(sw_valid),
      .sw_ptr(sw_ptr),
      .er_valid(uc_er_valid),
      .er_ptr(uc_er_ptr),
      .er_end(uc_er_end),
      .er_taken(uc_er_taken),
      .er_target(uc_er_target),
      .er_cfi(uc_er_cfi),
      .out_valid(uc_out_valid),
      .out_uop(uc_out_uop),
      .out_count(uc_out_count),
      .out_ptr(uc_out_ptr),
      .uw_valid(uw_valid),
      .uw_ptr(uw_ptr),
      .uw_slot_valid(uw_slot_valid),
      .uw_slot_off(uw_slot_off),
      .uw_slot_cfi(uw_slot_cfi),
      .uw_slot_rvc(uw_slot_rvc),
      .uw_slot_target(uw_slot_target)
  );

  // Blocks of the delivery stage reach the queue from the stage itself in P. In E they
  // leave the stage into a write queue when older blocks are still in the decoders.
  wire uc_write;
  wire uc_write_live;
  wire [UC_UOPS-1:0] uc_write_valid;
  wire [UC_UOPS*UOP_W-1:0] uc_write_uop;
  wire [CNT_W-1:0] uc_write_count;
  wire uc_second_live;
  wire [CNT_W-1:0] uc_pair_count;

  generate
    if (`HF_LB_UOPS != 0) begin : g_write_queue
      hf_uopc_write_queue u_write_queue (
          .clk(clk),
          .rst_n(rst_n),
          .rd_valid(rd_valid),
          .rd_all(rd_all),
          .rd_keep(rd_keep),
          .rd_flush_self(rd_flush_self),
          .rd_ptr(rd_ptr),
          .fence_hold(fence_hold),
          .stage_valid(uc_busy),
          .stage_pop(uc_pop),
          .stage_ptr(uc_out_ptr),
          .stage_uop_valid(uc_out_valid),
          .stage_uop(uc_out_uop),
          .stage_count(uc_out_count),
          .take_final(ue_final),
          .take_ptr(uc_take_ptr),
          .f2_ptr(f2_ptr),
          .d1_valid(d1_valid_reg),
          .ibuf_empty(ibuf_empty),
          .ibuf_one(ibuf_one),
          .ibuf_head_ptr(ibuf_head_ptr),
          .ibuf_next_ptr(ibuf_next_ptr),
          .pd_valid(pd_valid),
          .pd_ptr(pd_ptr),
          .pdec_busy(pdec_busy),
          .pdec_hold_valid(pdec_hold_valid),
          .pdec_hold_ptr(pdec_hold_ptr),
          .outq_busy(outq_busy),
          .queue_count(queue_count),
          .open(leave_open),
          .take_open(uc_take_open),
          .write(uc_write),
          .write_live(uc_write_live),
          .write_valid(uc_write_valid),
          .write_uop(uc_write_uop),
          .write_count(uc_write_count),
          .second_live(uc_second_live),
          .pair_count(uc_pair_count),
          .issue_allow(issue_allow),
          .d0_head_allow(head_allow),
          .d0_next_allow(next_allow)
      );
    end else begin : g_stage_write
      wire unused_d0 = ^{ibuf_one, ibuf_head_ptr, ibuf_next_ptr, uc_out_ptr, pdec_hold_valid,
                         pdec_hold_ptr};

      assign uc_write = uc_pop;
      assign uc_write_live = uc_pop;
      assign uc_write_valid = uc_out_valid;
      assign uc_write_uop = uc_out_uop;
      assign uc_write_count = uc_out_count;
      assign uc_second_live = 1'b0;
      assign uc_pair_count = {CNT_W{1'b0}};
      assign leave_open = 1'b1;
      assign uc_take_open = 1'b0;
      assign head_allow = 1'b1;
      assign next_allow = 1'b1;

      // issue only when the queue can take a full group behind the one in D1
      assign issue_allow = {1'b0, queue_count} + {3'd0, d1_count} <= QUEUE_DEPTH - LANES;
    end
  endgenerate

  // Q: micro-op queue to rename. D1 lanes are written without looking at the redirect, which
  // clears them in the queue. In P the delivery stage and D1 never write in one cycle. In E the
  // write queue's blocks follow D1's lanes in the same write.
  wire [UC_UOPS-1:0] queue_in_valid;
  wire [UC_UOPS*UOP_W-1:0] queue_in_uop;

  generate
    if (`HF_LB_UOPS != 0) begin : g_queue_in_merge
      for (lane = 0; lane < UC_UOPS; lane = lane + 1) begin : g_lane
        if (lane < LANES) begin : g_d1
          assign queue_in_valid[lane] = d1_valid_reg[lane] || (uc_write && uc_write_valid[lane]);
          assign queue_in_uop[UOP_W*lane+:UOP_W] = d1_valid_reg[lane] ?
              d1_uop[UOP_W*lane+:UOP_W] : uc_write_uop[UOP_W*lane+:UOP_W];
        end else begin : g_wide
          assign queue_in_valid[lane] = uc_write && uc_write_valid[lane];
          assign queue_in_uop[UOP_W*lane+:UOP_W] = uc_write_uop[UOP_W*lane+:UOP_W];
        end
      end
    end else begin : g_queue_in_select
      // D1's lanes select the data, so that the late pop reaches only the valid bits
      assign queue_in_valid = {UC_UOPS{uc_write}} & uc_write_valid |
          {{(UC_UOPS - LANES) {1'b0}}, d1_valid_reg};
      assign queue_in_uop = |d1_valid_reg ? {{((UC_UOPS - LANES) * UOP_W) {1'b0}}, d1_uop} :
          uc_write_uop;
    end
  endgenerate

  hf_uopc_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_in_valid),
      .in_uop(queue_in_uop),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .fence_hold(fence_hold),
      .count(queue_count),
      .show_count(queue_show),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(m_uop_ready),
      .m_uop_data(m_uop_data)
  );

  // events and micro-op counts
  reg [`HF_EV_W-1:0] ev;
  always @* begin
    ev = {`HF_EV_W{1'b0}};
    ev[`HF_EVD_UC_HIT] = uc_write_live;
    ev[`HF_EVD_UC_HIT_SECOND] = uc_second_live;
    ev[`HF_EVD_UC_FILL] = ev_fill;
    ev[`HF_EVD_UC_INVAL] = ev_inval;
    ev[`HF_EVD_LB_END_MISMATCH] = ev_end[0];
    ev[`HF_EVD_LB_END_REDIRECT] = ev_end[1];
    ev[`HF_EVD_LB_END_FLUSH] = ev_end[2];
    ev[`HF_EVD_LB_END_DISCARD] = ev_end[3];
  end

  assign events = ev;
  // a live second entry comes only with a live head
  assign uc_delivered = uc_second_live ? uc_pair_count :
      uc_write_live ? uc_write_count : {CNT_W{1'b0}};
  assign dec_delivered = delivered_count;

endmodule
