`include "hf_defs.vh"

module hf_fetch_track #(
    parameter FB_DEPTH = 4,
    parameter FB_W = 2,
    parameter EPOCH_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire fence_hold,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire ovr_pending,
    input wire [`HF_FTQ_PTR_W-1:0] ovr_ptr,
    input wire [`HF_OFF_W-1:0] ovr_end,
    input wire ovr_taken,
    input wire [`HF_VA_W-1:0] ovr_target,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire [`HF_VA_W-1:0] fq_start_pc,
    input wire fq_va_bad,
    input wire [`HF_OFF_W-1:0] fq_end,
    input wire fq_taken,
    input wire [`HF_VA_W-1:0] fq_target,
    input wire fq_way_valid,
    input wire [1:0] fq_way,
    input wire [`HF_XC_W-1:0] bad_cause,
    input wire new_alloc,
    input wire issue_fb,
    input wire issue_new,
    input wire replay_now,
    input wire if1_advance,
    input wire if1_kill,
    input wire [FB_W-1:0] if1_slot_reg,
    input wire [EPOCH_W-1:0] if1_epoch_reg,
    input wire [`HF_FTQ_PTR_W-1:0] if1_ptr_reg,
    input wire [`HF_VA_W-1:0] if1_va_reg,
    input wire if1_fault_reg,
    input wire [`HF_XC_W-1:0] if1_cause_reg,
    input wire if1_uc,
    output wire fb_full,
    output wire fb_candidate,
    output wire [FB_W-1:0] issue_slot,
    output wire [EPOCH_W-1:0] issue_epoch,
    output wire [`HF_FTQ_PTR_W-1:0] issue_ptr,
    output wire [`HF_VA_W-1:0] issue_va,
    output wire [`HF_OFF_W-1:0] issue_end,
    output wire issue_taken,
    output wire issue_way_valid,
    output wire issue_way_known,
    output wire [1:0] issue_way,
    output wire issue_inherit,
    output wire issue_fault,
    output wire [`HF_XC_W-1:0] issue_cause,
    output wire issue_uc_ok,
    output wire new_way_valid,
    output wire [1:0] new_way,
    output wire new_way_inherit,
    output wire new_protect,
    output wire if2_valid_reg,
    output wire [FB_W-1:0] if2_slot_reg,
    output wire [EPOCH_W-1:0] if2_epoch_reg,
    output wire [`HF_FTQ_PTR_W-1:0] if2_ptr_reg,
    output wire [`HF_VA_W-1:0] if2_va_reg,
    output wire [`HF_XC_W-1:0] if2_cause_reg,
    output wire [`HF_OFF_W-1:0] if2_end,
    output wire if2_taken,
    output wire if2_way_miss,
    output wire if2_hit,
    output wire deliver,
    output wire head_fail,
    output wire way_replay,
    output wire head_wait_miss,
    output wire [2:0] out_count,
    input wire tlb_hit,
    input wire tlb_fault,
    input wire [`HF_XC_W-1:0] tlb_cause,
    input wire tlb_wait,
    input wire tlb_walk_id,
    input wire wk_done,
    input wire wk_done_id,
    input wire wk_done_fault,
    input wire [`HF_XC_W-1:0] wk_done_cause,
    input wire ic_cmp_hit,
    input wire [1:0] ic_cmp_way,
    input wire ic_cmp_way_read,
    input wire ic_cmp_reread,
    input wire [`HF_WIN_BYTES*8-1:0] ic_cmp_data,
    input wire ic_cmp_wait,
    input wire [`HF_AXI_ID_W-1:0] ic_cmp_id,
    input wire ic_fl_valid,
    input wire [`HF_AXI_ID_W-1:0] ic_fl_id,
    input wire ic_fl_install,
    input wire [1:0] ic_fl_way,
    input wire ic_fl_error,
    output wire ic_cmp_valid,
    output wire reread_ok,
    output wire reread,
    output wire [`HF_IC_MSHR-1:0] ic_hold,
    input wire uc_busy,
    input wire uc_wait,
    output wire uc_behind,
    output wire if1_after_head,
    output wire if1_behind_uc,
    output wire if1_behind_dangle,
    input wire uc_pop,
    input wire uc_pop_known,
    input wire uc_cmp_dangle,
    input wire uc_take_open,
    input wire uc_fail,
    input wire uc_dangle,
    input wire uc_cmp_ok,
    output wire [`HF_VA_W-1:0] uc_if2_va,
    output wire uc_take,
    output wire [`HF_FTQ_PTR_W-1:0] uc_take_ptr,
    output wire [`HF_OFF_W-1:0] uc_take_end,
    output wire uc_head_skip,
    output wire outq_busy,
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
    output wire hw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] hw_ptr,
    output wire [1:0] hw_way
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam XC_W = `HF_XC_W;
  localparam WIN_W = `HF_WIN_BYTES * 8;
  localparam OUT_W = 2 * VA_W + WIN_W + XC_W + OFF_W + 3;

  // fetch buffer
  wire if2_slot_ok;
  wire if2_at_head;
  wire if2_after_head;
  wire if2_no_uc;
  wire [VA_W-1:0] if2_target;
  wire head_skip;

  // IF2
  wire if2_uc_reg;
  wire if2_live;
  wire if2_fault;
  wire [XC_W-1:0] if2_fault_cause;
  wire hit_deliver = deliver && !if2_fault;
  wire uc_take_now;
  wire head_held;
  wire pop;
  wire pop_second;
  wire uc_hold;
  // the icache reports the need, and performs the reread under the same two inputs
  assign reread = ic_cmp_reread && reread_ok && ic_cmp_valid;
  // a block killed in IF1 behind a held IF2 block is dropped there
  wire if2_load = if1_advance && !reread && !uc_hold;

  // predicted way of a new block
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
      .new_protect(new_protect),
      .resolve(if2_hit),
      .resolve_ptr(if2_ptr_reg),
      .deliver(deliver),
      .hw_valid(hit_deliver),
      .uc_pop(uc_pop),
      .if2_fault(if2_fault),
      .if2_va(if2_va_reg),
      .if2_taken(if2_taken),
      .hit_way(ic_cmp_way)
  );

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
      .ovr_pending(ovr_pending),
      .ovr_ptr(ovr_ptr),
      .ovr_end(ovr_end),
      .ovr_taken(ovr_taken),
      .ovr_target(ovr_target),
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
      .pop_second(pop_second),
      .head_fail(head_fail),
      .head_held(head_held),
      .replay_now(replay_now),
      .uc_fail(uc_fail),
      .uc_pop(uc_pop),
      .uc_dangle(uc_dangle),
      .if2_load(if2_load),
      .if1_slot(if1_slot_reg),
      .if1_epoch(if1_epoch_reg),
      .if2_epoch(if2_epoch_reg),
      .if2_live(if2_live),
      .if2_uc(if2_uc_reg),
      .if2_slot(if2_slot_reg),
      .deliver(deliver),
      .if2_fault(if2_fault),
      .if2_fault_cause(if2_fault_cause),
      .if2_tlb_hit(tlb_hit),
      .if2_tlb_wait(tlb_wait),
      .if2_tlb_walk(tlb_walk_id),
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
      .full(fb_full),
      .candidate(fb_candidate),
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
      .if2_slot_ok(if2_slot_ok),
      .if2_at_head(if2_at_head),
      .if2_after_head(if2_after_head),
      .if1_after_head(if1_after_head),
      .if2_no_uc(if2_no_uc),
      .if2_end(if2_end),
      .if2_taken(if2_taken),
      .if2_target(if2_target),
      .head_skip(head_skip),
      .head_wait_miss(head_wait_miss),
      .ic_hold(ic_hold)
  );

  // IF2 registers and outcome
  hf_fetch_if2 #(
      .FB_W(FB_W),
      .EPOCH_W(EPOCH_W)
  ) u_if2 (
      .clk(clk),
      .rst_n(rst_n),
      .fence_hold(fence_hold),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .if2_load(if2_load),
      .if2_enter(if1_advance && !if1_kill),
      .if1_slot(if1_slot_reg),
      .if1_epoch(if1_epoch_reg),
      .if1_ptr(if1_ptr_reg),
      .if1_va(if1_va_reg),
      .if1_fault(if1_fault_reg),
      .if1_cause(if1_cause_reg),
      .if1_uc(if1_uc),
      .tlb_hit(tlb_hit),
      .tlb_fault(tlb_fault),
      .tlb_cause(tlb_cause),
      .slot_ok(if2_slot_ok),
      .at_head(if2_at_head),
      .after_head(if2_after_head),
      .slot_no_uc(if2_no_uc),
      .ic_cmp_hit(ic_cmp_hit),
      .ic_cmp_way_read(ic_cmp_way_read),
      .ic_cmp_reread(reread),
      .uc_busy(uc_busy),
      .uc_hold(uc_hold),
      .uc_pop(uc_pop),
      .uc_pop_known(uc_pop_known),
      .uc_fail(uc_fail),
      .uc_cmp_ok(uc_cmp_ok),
      .if2_valid_reg(if2_valid_reg),
      .if2_slot_reg(if2_slot_reg),
      .if2_epoch_reg(if2_epoch_reg),
      .if2_ptr_reg(if2_ptr_reg),
      .if2_va_reg(if2_va_reg),
      .if2_cause_reg(if2_cause_reg),
      .if2_uc_reg(if2_uc_reg),
      .live(if2_live),
      .fault(if2_fault),
      .fault_cause(if2_fault_cause),
      .way_miss(if2_way_miss),
      .hit(if2_hit),
      .deliver(deliver),
      .cmp_valid(ic_cmp_valid),
      .reread_ok(reread_ok),
      .uc_take(uc_take_now),
      .head_fail(head_fail),
      .way_replay(way_replay),
      .head_held(head_held),
      .pop(pop),
      .pop_second(pop_second)
  );

  // A micro-op cache block right behind a head that cannot leave in this cycle is held in
  // IF2. The flag selects the micro-op cache read port, so it is formed from registers.
  assign uc_behind = if2_valid_reg && if2_uc_reg && if2_slot_ok && if2_after_head && !if2_no_uc;
  assign uc_hold   = uc_wait && uc_behind;

  // The IF1 block is the FTQ successor of a micro-op cache block in IF2. Slot and epoch are
  // compared together, because the slot alone wraps and would match a block three entries
  // younger after the issue order goes back. In E such a block reads at once when the
  // loop-buffer block can leave the delivery stage in its first cycle, so that it is
  // delivered in that cycle. Registers tell that from the block's final prediction, a free
  // write-queue entry and an empty output queue. Behind a record that ends with the first half
  // of a 32-bit instruction the IF1 block also needs its own final prediction, which fetch
  // adds to the hold.
  wire [FB_W+EPOCH_W-1:0] if2_next_position = {if2_epoch_reg, if2_slot_reg} + 1'b1;
  wire behind_uc = if2_valid_reg && if2_uc_reg && if2_slot_ok && !if2_no_uc &&
      {if1_epoch_reg, if1_slot_reg} == if2_next_position;

  generate
    if (`HF_LB_UOPS != 0) begin : g_read_behind
      assign if1_behind_uc = behind_uc && (!uc_take_open || out_count != 3'd0);
      assign if1_behind_dangle = behind_uc && uc_cmp_dangle;
    end else begin : g_wait_behind
      wire unused_dangle = uc_cmp_dangle ^ uc_take_open;
      assign if1_behind_uc = behind_uc;
      assign if1_behind_dangle = 1'b0;
    end
  endgenerate

  // hand-over to the micro-op cache delivery stage
  assign uc_if2_va = if2_va_reg;
  assign uc_take = uc_take_now;
  assign uc_take_ptr = if2_ptr_reg;
  assign uc_take_end = if2_end;
  assign uc_head_skip = head_skip;
  assign outq_busy = out_count != 3'd0;

  // A block delivered behind a delivery-stage head that leaves takes its skip from the
  // stage's own straddle record in predecode, not from the head's expectation.
  wire [OUT_W-1:0] out_entry = {
    head_skip && !pop_second,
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
      .push_hint(if2_valid_reg),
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

  // hit way write-back to the FTQ, one cycle after delivery
  reg hw_valid_reg;
  reg [PTR_W-1:0] hw_ptr_reg;
  reg [1:0] hw_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hw_valid_reg <= 1'b0;
    end else begin
      hw_valid_reg <= hit_deliver;
    end
  end

  always @(posedge clk) begin
    if (hit_deliver) begin
      hw_ptr_reg <= if2_ptr_reg;
      hw_way_reg <= ic_cmp_way;
    end
  end

  assign hw_valid = hw_valid_reg;
  assign hw_ptr   = hw_ptr_reg;
  assign hw_way   = hw_way_reg;

endmodule
