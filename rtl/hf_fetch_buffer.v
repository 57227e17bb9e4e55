`include "hf_defs.vh"

module hf_fetch_buffer #(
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
    input wire new_alloc,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire [`HF_VA_W-1:0] fq_start_pc,
    input wire fq_va_bad,
    input wire [`HF_OFF_W-1:0] fq_end,
    input wire fq_taken,
    input wire [`HF_VA_W-1:0] fq_target,
    input wire new_way_valid,
    input wire [1:0] new_way,
    input wire new_way_inherit,
    input wire [`HF_XC_W-1:0] bad_cause,
    input wire issue_fb,
    input wire issue_new,
    input wire pop,
    input wire pop_second,
    input wire head_fail,
    input wire head_held,
    input wire replay_now,
    input wire uc_fail,
    input wire uc_pop,
    input wire uc_dangle,
    input wire if2_load,
    input wire [FB_W-1:0] if1_slot,
    input wire [EPOCH_W-1:0] if1_epoch,
    input wire [EPOCH_W-1:0] if2_epoch,
    input wire if2_live,
    input wire if2_uc,
    input wire [FB_W-1:0] if2_slot,
    input wire deliver,
    input wire if2_fault,
    input wire [`HF_XC_W-1:0] if2_fault_cause,
    input wire if2_tlb_hit,
    input wire if2_tlb_wait,
    input wire if2_tlb_walk,
    input wire uc_cmp_ok,
    input wire ic_cmp_hit,
    input wire if2_hit,
    input wire [1:0] ic_cmp_way,
    input wire ic_cmp_wait,
    input wire [`HF_AXI_ID_W-1:0] ic_cmp_id,
    input wire wk_done,
    input wire wk_done_id,
    input wire wk_done_fault,
    input wire [`HF_XC_W-1:0] wk_done_cause,
    input wire ic_fl_valid,
    input wire [`HF_AXI_ID_W-1:0] ic_fl_id,
    input wire ic_fl_install,
    input wire [1:0] ic_fl_way,
    input wire ic_fl_error,
    output wire full,
    output wire candidate,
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
    output wire if2_slot_ok,
    output wire if2_at_head,
    output wire if2_after_head,
    output wire if1_after_head,
    output wire if2_no_uc,
    output wire [`HF_OFF_W-1:0] if2_end,
    output wire if2_taken,
    output wire [`HF_VA_W-1:0] if2_target,
    output wire head_skip,
    output wire head_wait_miss,
    output wire [`HF_IC_MSHR-1:0] ic_hold
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam XC_W = `HF_XC_W;
  localparam ID_W = `HF_AXI_ID_W;

  // block status
  localparam [1:0] ST_READY = 2'd0;
  localparam [1:0] ST_WAIT_TLB = 2'd1;
  localparam [1:0] ST_WAIT_MISS = 2'd2;
  localparam [1:0] ST_FAULT = 2'd3;

  // redirect kill by ftq age
  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  reg [FB_W-1:0] fb_head_reg;
  reg [2:0] fb_count_reg;
  reg [2:0] fb_issue_reg;
  reg [PTR_W-1:0] fb_ptr_reg[0:FB_DEPTH-1];
  reg [VA_W-1:0] fb_va_reg[0:FB_DEPTH-1];
  reg [OFF_W-1:0] fb_end_reg[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] fb_taken_reg;
  reg [VA_W-1:0] fb_target_reg[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] fb_way_valid_reg;
  reg [FB_DEPTH-1:0] fb_way_known_reg;
  reg [1:0] fb_way_reg[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] fb_inherit_reg;
  reg [1:0] fb_status_reg[0:FB_DEPTH-1];
  reg [ID_W-1:0] fb_wait_id_reg[0:FB_DEPTH-1];
  reg [XC_W-1:0] fb_cause_reg[0:FB_DEPTH-1];
  reg [EPOCH_W-1:0] fb_epoch_reg[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] fb_no_uc_reg;

  // next block to issue
  reg [FB_W-1:0] fb_issue_slot_reg;
  assign issue_slot = fb_issue_slot_reg;
  wire issue_status_ok = fb_status_reg[issue_slot] == ST_READY ||
      fb_status_reg[issue_slot] == ST_FAULT;
  assign candidate = fb_issue_reg < fb_count_reg && issue_status_ok;
  assign full = fb_count_reg >= FB_DEPTH;

  // read ports
  assign issue_epoch = fb_epoch_reg[issue_slot];
  assign issue_ptr = fb_ptr_reg[issue_slot];
  assign issue_va = fb_va_reg[issue_slot];
  assign issue_end = fb_end_reg[issue_slot];
  assign issue_taken = fb_taken_reg[issue_slot];
  assign issue_way_valid = fb_way_valid_reg[issue_slot];
  assign issue_way_known = fb_way_known_reg[issue_slot];
  assign issue_way = fb_way_reg[issue_slot];
  assign issue_inherit = fb_inherit_reg[issue_slot];
  assign issue_fault = fb_status_reg[issue_slot] == ST_FAULT;
  assign issue_cause = fb_cause_reg[issue_slot];
  assign issue_uc_ok = !fb_no_uc_reg[issue_slot] && fb_status_reg[issue_slot] == ST_READY;
  assign head_wait_miss = fb_count_reg != 3'd0 && fb_status_reg[fb_head_reg] == ST_WAIT_MISS;

  // The buffer holds consecutive FTQ blocks and the FTQ depth is a multiple of
  // four, so a block's slot is the low bits of its FTQ pointer and its epoch the
  // bits above them. A new block then needs no slot computed from the redirect
  // and the pop. A pointer that a redirect hands out again has the epoch of the
  // block it replaces, but every copy of that block is dropped by the redirect.
  wire [FB_W-1:0] alloc_slot = fq_ptr[FB_W-1:0];
  wire [EPOCH_W-1:0] alloc_epoch = fq_ptr[FB_W+EPOCH_W-1:FB_W];

  // head, count and issue pointer
  // The issue count is formed for each IF0 outcome (nothing, a buffered block, a block
  // from the FTQ, a replay) and the outcome selects last, because it waits on the drop
  // broadcast.
  wire [2:0] issue_fail = {2'd0, pop} + {2'd0, head_held};
  wire [2:0] issue_a = uc_fail ? 3'd0 : head_fail ? issue_fail : fb_issue_reg;
  wire [2:0] issue_a_fb = uc_fail ? 3'd0 : head_fail ? issue_fail : fb_issue_reg + 3'd1;
  wire [2:0] issue_a_replay = uc_fail ? 3'd0 : head_fail ? issue_fail + 3'd1 : fb_issue_reg;
  // A block taken from the FTQ counts as issued when no surviving buffered block
  // is still to issue, also when a redirect of the same cycle has just dropped
  // them. Otherwise it is a probe and is issued again in order.
  wire issue_step = !head_fail && !uc_fail;

  // Blocks that leave the buffer in this cycle: the head, and in E the block after it
  // when it is delivered in the cycle the head leaves the delivery stage.
  wire [2:0] popped = {2'd0, pop} + {2'd0, pop_second};

  // next head and kept count for s survivors
  function [FB_W+2:0] advance_head;
    input [2:0] survivors;
    reg [2:0] left;
    begin
      left = fence_hold ? 3'd0 : survivors - popped;
      advance_head = {left == 3'd0 ? alloc_slot : fb_head_reg + popped[FB_W-1:0], left};
    end
  endfunction

  // next issue count and issue slot for s survivors and the issue count of one outcome
  function [FB_W+2:0] advance_issue;
    input [2:0] survivors;
    input [2:0] issue_count;
    input take_new;
    reg [2:0] left;
    reg [FB_W-1:0] head_n;
    reg [2:0] issued;
    reg [2:0] stepped;
    reg [2:0] after_pop;
    begin
      left = fence_hold ? 3'd0 : survivors - popped;
      head_n = left == 3'd0 ? alloc_slot : fb_head_reg + popped[FB_W-1:0];
      issued = fence_hold ? 3'd0 : (issue_count < survivors ? issue_count : survivors);
      stepped = issued + {2'd0, take_new && issue_count >= survivors};
      after_pop = stepped > popped ? stepped - popped : 3'd0;
      advance_issue = {after_pop, head_n + after_pop[FB_W-1:0]};
    end
  endfunction

  // The dropped blocks are a suffix of the buffer, because its pointers are
  // consecutive. Each entry is tested on its own and the survivor count only
  // selects among the results above, so the redirect comes last.
  localparam STEP_W = FB_W + 3;
  reg [FB_DEPTH-1:0] alive;
  reg [FB_DEPTH:0] survive_is;
  reg [STEP_W-1:0] head_step;
  reg [STEP_W-1:0] step_none;
  reg [STEP_W-1:0] step_fb;
  reg [STEP_W-1:0] step_new;
  reg [STEP_W-1:0] step_replay;
  integer i;

  always @(*) begin
    for (i = 0; i < FB_DEPTH; i = i + 1) begin
      alive[i] = (i < fb_count_reg) && !dropped(fb_ptr_reg[fb_head_reg+i[FB_W-1:0]]);
    end
    survive_is[0] = !alive[0];
    for (i = 1; i < FB_DEPTH; i = i + 1) begin
      survive_is[i] = alive[i-1] && !alive[i];
    end
    survive_is[FB_DEPTH] = alive[FB_DEPTH-1];
    head_step = {STEP_W{1'b0}};
    step_none = {STEP_W{1'b0}};
    step_fb = {STEP_W{1'b0}};
    step_new = {STEP_W{1'b0}};
    step_replay = {STEP_W{1'b0}};
    for (i = 0; i <= FB_DEPTH; i = i + 1) begin
      head_step = head_step | ({STEP_W{survive_is[i]}} & advance_head(i[2:0]));
      step_none = step_none | ({STEP_W{survive_is[i]}} & advance_issue(i[2:0], issue_a, 1'b0));
      step_fb = step_fb | ({STEP_W{survive_is[i]}} & advance_issue(i[2:0], issue_a_fb, 1'b0));
      step_new = step_new | ({STEP_W{survive_is[i]}} & advance_issue(i[2:0], issue_a, issue_step));
      step_replay = step_replay |
          ({STEP_W{survive_is[i]}} & advance_issue(i[2:0], issue_a_replay, 1'b0));
    end
  end

  // a replay, issue_fb and issue_new never come together
  wire [STEP_W-1:0] issue_step_next = replay_now ? step_replay : issue_fb ? step_fb :
      issue_new ? step_new : step_none;

  wire [FB_W-1:0] head_next = head_step[STEP_W-1-:FB_W];
  wire [2:0] kept = head_step[2:0];
  wire [2:0] count_next = kept + {2'd0, new_alloc};
  wire [2:0] issue_d = issue_step_next[STEP_W-1-:3];
  wire [FB_W-1:0] issue_slot_next = issue_step_next[FB_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      fb_head_reg <= {FB_W{1'b0}};
      fb_count_reg <= 3'd0;
      fb_issue_reg <= 3'd0;
      fb_issue_slot_reg <= {FB_W{1'b0}};
    end else begin
      fb_head_reg <= head_next;
      fb_count_reg <= count_next;
      fb_issue_reg <= issue_d;
      fb_issue_slot_reg <= issue_slot_next;
    end
  end

  // Blocks behind the IF2 block that took their way from it in the same line
  // take its hit way, unless their own way is already known.
  wire [FB_W-1:0] if2_offset = if2_slot - fb_head_reg;
  reg [FB_DEPTH-1:0] inherit_take;
  reg inherit_chain;
  reg [FB_W-1:0] inherit_slot;
  integer k;

  always @(*) begin
    inherit_take  = {FB_DEPTH{1'b0}};
    inherit_chain = if2_hit;
    for (k = 1; k < FB_DEPTH; k = k + 1) begin
      inherit_slot = if2_slot + k[FB_W-1:0];
      inherit_chain = inherit_chain && fb_inherit_reg[inherit_slot] &&
          ({1'b0, if2_offset} + k[FB_W:0] < fb_count_reg);
      inherit_take[inherit_slot] = inherit_chain && !fb_way_known_reg[inherit_slot];
    end
  end

  // status of each buffered block
  wire if2_ic = !if2_uc;
  integer s;
  reg [1:0] st_next[0:FB_DEPTH-1];
  reg [ID_W-1:0] st_id[0:FB_DEPTH-1];
  reg [XC_W-1:0] st_cause[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] st_known;
  reg [1:0] st_way[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] st_no_uc;
  reg [FB_DEPTH-1:0] st_load;

  always @(*) begin
    for (s = 0; s < FB_DEPTH; s = s + 1) begin
      st_next[s] = fb_status_reg[s];
      st_id[s] = fb_wait_id_reg[s];
      st_cause[s] = fb_cause_reg[s];
      st_known[s] = fb_way_known_reg[s];
      st_way[s] = fb_way_reg[s];
      st_no_uc[s] = fb_no_uc_reg[s];
      st_load[s] = 1'b0;

      if (inherit_take[s]) begin
        st_load[s] = 1'b1;
        st_way[s]  = ic_cmp_way;
      end

      // a block the micro-op cache could not deliver goes through the icache next time
      if ((if2_live && if2_uc && !uc_cmp_ok && if2_slot == s[FB_W-1:0]) ||
          (uc_fail && fb_head_reg == s[FB_W-1:0])) begin
        st_no_uc[s] = 1'b1;
        st_load[s]  = 1'b1;
      end

      // IF2 result
      if (if2_live && if2_ic && !deliver && if2_slot == s[FB_W-1:0]) begin
        st_load[s] = 1'b1;
        if (if2_fault) begin
          st_next[s]  = ST_FAULT;
          st_cause[s] = if2_fault_cause;
        end else if (!if2_tlb_hit) begin
          st_next[s] = if2_tlb_wait ? ST_WAIT_TLB : ST_READY;
          st_id[s]   = {{(ID_W - 1) {1'b0}}, if2_tlb_walk};
        end else if (ic_cmp_hit) begin
          st_next[s]  = ST_READY;
          st_known[s] = 1'b1;
          st_way[s]   = ic_cmp_way;
        end else begin
          st_next[s] = ic_cmp_wait ? ST_WAIT_MISS : ST_READY;
          st_id[s]   = ic_cmp_id;
        end
      end

      // wake-ups
      if (st_next[s] == ST_WAIT_TLB && wk_done && st_id[s][0] == wk_done_id) begin
        st_load[s]  = 1'b1;
        st_next[s]  = wk_done_fault ? ST_FAULT : ST_READY;
        st_cause[s] = wk_done_cause;
      end
      if (st_next[s] == ST_WAIT_MISS && ic_fl_valid && st_id[s] == ic_fl_id) begin
        st_load[s]  = 1'b1;
        st_next[s]  = ic_fl_error ? ST_FAULT : ST_READY;
        st_cause[s] = `HF_XC_IAF;
        if (ic_fl_install) begin
          st_known[s] = 1'b1;
          st_way[s]   = ic_fl_way;
        end
      end

      // allocation
      if (new_alloc && alloc_slot == s[FB_W-1:0]) begin
        st_load[s]  = 1'b1;
        st_next[s]  = fq_va_bad ? ST_FAULT : ST_READY;
        st_cause[s] = bad_cause;
        st_known[s] = 1'b0;
        st_way[s]   = new_way;
        st_no_uc[s] = 1'b0;
      end
    end
  end

  // In E a block can be taken in its F2 cycle, so an override of a buffered block rewrites its
  // end, direction and target from the override registers.
  localparam LB_ON = `HF_LB_UOPS > 0;
  reg [FB_DEPTH-1:0] ovr_here;

  integer o;

  always @(*) begin
    for (o = 0; o < FB_DEPTH; o = o + 1) begin
      ovr_here[o] = LB_ON && ovr_pending && fb_ptr_reg[o] == ovr_ptr &&
          !(new_alloc && alloc_slot == o[FB_W-1:0]);
    end
  end

  integer t;
  always @(posedge clk) begin
    for (t = 0; t < FB_DEPTH; t = t + 1) begin
      if (st_load[t]) begin
        fb_status_reg[t] <= st_next[t];
        fb_wait_id_reg[t] <= st_id[t];
        fb_cause_reg[t] <= st_cause[t];
        fb_way_known_reg[t] <= st_known[t];
        fb_way_reg[t] <= st_way[t];
        fb_no_uc_reg[t] <= st_no_uc[t];
      end
      if (new_alloc && alloc_slot == t[FB_W-1:0]) begin
        fb_epoch_reg[t] <= alloc_epoch;
        fb_ptr_reg[t] <= fq_ptr;
        fb_va_reg[t] <= fq_start_pc;
        fb_end_reg[t] <= fq_end;
        fb_taken_reg[t] <= fq_taken;
        fb_target_reg[t] <= fq_target;
        fb_way_valid_reg[t] <= new_way_valid;
        fb_inherit_reg[t] <= new_way_inherit;
      end else begin
        if (st_known[t] || inherit_take[t]) begin
          fb_way_valid_reg[t] <= 1'b1;
        end
        if (ovr_here[t]) begin
          fb_end_reg[t] <= ovr_end;
          fb_taken_reg[t] <= ovr_taken;
          fb_target_reg[t] <= ovr_target;
        end
      end
    end
  end

  // Fields of the block in IF2, kept as a copy of its slot, so that they leave
  // flops. The copy follows the slot that IF2 holds in the next cycle. Whether
  // that slot still holds the block, and where it stands against the head, are
  // formed from the state after this cycle as well.
  localparam WIN_MSB = VA_W - `HF_WIN_OFF_W - 1;
  reg if2_slot_ok_reg;
  reg if2_at_head_reg;
  reg if2_after_head_reg;
  reg if2_no_uc_reg;
  reg [OFF_W-1:0] if2_end_reg;
  reg if2_taken_reg;
  reg [VA_W-1:0] if2_target_reg;
  wire [FB_W-1:0] if2_slot_next = if2_load ? if1_slot : if2_slot;
  wire if2_slot_alloc = new_alloc && alloc_slot == if2_slot_next;
  wire [EPOCH_W-1:0] if2_slot_epoch = if2_slot_alloc ? alloc_epoch : fb_epoch_reg[if2_slot_next];
  wire [EPOCH_W-1:0] if2_copy_epoch = if2_load ? if1_epoch : if2_epoch;
  wire [FB_W-1:0] if2_offset_next = if2_slot_next - head_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      if2_slot_ok_reg <= 1'b0;
      if2_at_head_reg <= 1'b0;
      if2_after_head_reg <= 1'b0;
    end else begin
      if2_slot_ok_reg <= {1'b0, if2_offset_next} < count_next && if2_slot_epoch == if2_copy_epoch;
      if2_at_head_reg <= if2_offset_next == {FB_W{1'b0}};
      if2_after_head_reg <= if2_offset_next == {{(FB_W - 1) {1'b0}}, 1'b1};
    end
  end

  // The copy is formed from the IF1 slot and from the IF2 slot, and the IF2 load, which
  // waits on the drop broadcast, selects last.
  localparam SHAPE_W = OFF_W + 1 + VA_W;
  function [SHAPE_W:0] slot_copy;
    input [FB_W-1:0] slot;
    begin
      if (new_alloc && alloc_slot == slot) begin
        slot_copy = {st_no_uc[slot], fq_end, fq_taken, fq_target};
      end else if (ovr_here[slot]) begin
        slot_copy = {st_no_uc[slot], ovr_end, ovr_taken, ovr_target};
      end else begin
        slot_copy = {st_no_uc[slot], fb_end_reg[slot], fb_taken_reg[slot], fb_target_reg[slot]};
      end
    end
  endfunction

  wire [SHAPE_W:0] if1_copy = slot_copy(if1_slot);
  wire [SHAPE_W:0] if2_copy = slot_copy(if2_slot);

  always @(posedge clk) begin
    if (if2_load || new_alloc || |st_load || |ovr_here) begin
      {if2_no_uc_reg, if2_end_reg, if2_taken_reg, if2_target_reg} <= if2_load ? if1_copy : if2_copy;
    end
  end

  // The block that IF1 holds in the next cycle is right after the head, in the same way,
  // so that the hold behind a waiting head leaves flops.
  reg if1_after_head_reg;
  wire [FB_W-1:0] if1_slot_next = replay_now ? if2_slot : issue_fb ? issue_slot :
      issue_new ? alloc_slot : if1_slot;
  wire [EPOCH_W-1:0] if1_copy_epoch = replay_now ? if2_epoch : issue_fb ? issue_epoch :
      issue_new ? alloc_epoch : if1_epoch;
  wire if1_slot_alloc = new_alloc && alloc_slot == if1_slot_next;
  wire [EPOCH_W-1:0] if1_slot_epoch = if1_slot_alloc ? alloc_epoch : fb_epoch_reg[if1_slot_next];
  wire [FB_W-1:0] if1_offset_next = if1_slot_next - head_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      if1_after_head_reg <= 1'b0;
    end else begin
      if1_after_head_reg <= if1_offset_next == {{(FB_W - 1) {1'b0}}, 1'b1} &&
          {1'b0, if1_offset_next} < count_next && if1_slot_epoch == if1_copy_epoch;
    end
  end

  assign if2_slot_ok = if2_slot_ok_reg;
  assign if2_at_head = if2_at_head_reg;
  assign if2_after_head = if2_after_head_reg;
  assign if1_after_head = if1_after_head_reg;
  assign if2_no_uc = if2_no_uc_reg;
  assign if2_end = if2_end_reg;
  assign if2_taken = if2_taken_reg;
  assign if2_target = if2_target_reg;

  // Last block delivered, for straddles across the two paths. The skip flag of
  // the next head is formed a cycle ahead from the state that follows this cycle.
  // The dangle flag comes with the block's final end, so a redirect that keeps
  // the block leaves the record.
  reg dl_valid_reg;
  reg dl_uc_reg;
  reg dl_dangle_reg;
  reg [WIN_MSB:0] dl_next_win_reg;
  reg [PTR_W-1:0] dl_ptr_reg;
  reg head_skip_reg;
  // The window after the head and after the block behind it are formed from registers, and
  // the late second pop only picks one.
  wire [FB_W-1:0] after_head = fb_head_reg + 1'b1;
  wire [WIN_MSB:0] head_win_next = fb_va_reg[fb_head_reg][VA_W-1:`HF_WIN_OFF_W] + 1'b1;
  wire [WIN_MSB:0] after_win_next = fb_va_reg[after_head][VA_W-1:`HF_WIN_OFF_W] + 1'b1;
  wire last_uc = uc_pop && !pop_second;
  wire dl_valid_next = fence_hold ? 1'b0 : pop ? 1'b1 : dl_valid_reg && !dropped(dl_ptr_reg);
  wire dl_skip_next = pop ? last_uc && uc_dangle : dl_uc_reg && dl_dangle_reg;
  wire [WIN_MSB:0] dl_next_win_next = !pop ? dl_next_win_reg : pop_second ? after_win_next :
      head_win_next;
  wire [VA_W-1:0] head_va_next = kept == 3'd0 ? fq_start_pc : fb_va_reg[head_next];

  always @(posedge clk) begin
    if (!rst_n) begin
      dl_valid_reg  <= 1'b0;
      head_skip_reg <= 1'b0;
    end else begin
      dl_valid_reg <= dl_valid_next;
      head_skip_reg <= dl_valid_next && dl_skip_next &&
          head_va_next[VA_W-1:`HF_WIN_OFF_W] == dl_next_win_next &&
          head_va_next[`HF_WIN_OFF_W-1:0] == {`HF_WIN_OFF_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      dl_uc_reg <= last_uc;
      dl_dangle_reg <= last_uc && uc_dangle;
      dl_next_win_reg <= dl_next_win_next;
      dl_ptr_reg <= pop_second ? fb_ptr_reg[after_head] : fb_ptr_reg[fb_head_reg];
    end
  end

  assign head_skip = head_skip_reg;

  // A block woken by an install keeps its miss buffer, which answers its next read,
  // until the block leaves the fetch buffer or waits for something else.
  reg [FB_DEPTH-1:0] fb_filled_reg;
  reg [`HF_IC_MSHR-1:0] hold;
  integer h;

  always @(posedge clk) begin
    for (h = 0; h < FB_DEPTH; h = h + 1) begin
      if (!rst_n || (new_alloc && alloc_slot == h[FB_W-1:0])) begin
        fb_filled_reg[h] <= 1'b0;
      end else if (fb_status_reg[h] == ST_WAIT_MISS) begin
        fb_filled_reg[h] <= ic_fl_valid && ic_fl_install && fb_wait_id_reg[h] == ic_fl_id;
      end else if (fb_status_reg[h] != ST_READY) begin
        fb_filled_reg[h] <= 1'b0;
      end
    end
  end

  always @(*) begin
    hold = {`HF_IC_MSHR{1'b0}};
    for (h = 0; h < FB_DEPTH; h = h + 1) begin
      if (fb_filled_reg[h] && fb_status_reg[h] == ST_READY &&
          {1'b0, h[FB_W-1:0] - fb_head_reg} < fb_count_reg) begin
        hold[fb_wait_id_reg[h]] = 1'b1;
      end
    end
  end

  assign ic_hold = hold;

endmodule
