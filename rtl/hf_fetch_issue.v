`include "hf_defs.vh"

module hf_fetch_issue #(
    parameter FB_W = 2,
    parameter EPOCH_W = 2,
    parameter OUT_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire fence_hold,
    input wire way_pred_en,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fq_valid,
    output wire fq_ready,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire [`HF_VA_W-1:0] fq_start_pc,
    input wire fq_va_bad,
    input wire [`HF_OFF_W-1:0] fq_end,
    input wire fq_taken,
    input wire [`HF_VA_W-1:0] fq_target,
    input wire fq_final,
    input wire fq_in_f2,
    input wire fb_full,
    input wire fb_candidate,
    input wire [FB_W-1:0] alloc_slot,
    input wire [EPOCH_W-1:0] alloc_epoch,
    input wire [FB_W-1:0] issue_slot,
    input wire [EPOCH_W-1:0] issue_epoch,
    input wire [`HF_FTQ_PTR_W-1:0] issue_ptr,
    input wire [`HF_VA_W-1:0] issue_va,
    input wire [`HF_OFF_W-1:0] issue_end,
    input wire issue_taken,
    input wire issue_way_valid,
    input wire issue_way_known,
    input wire [1:0] issue_way,
    input wire issue_inherit,
    input wire issue_fault,
    input wire [`HF_XC_W-1:0] issue_cause,
    input wire issue_uc_ok,
    input wire new_way_valid,
    input wire [1:0] new_way,
    input wire new_way_inherit,
    input wire [`HF_XC_W-1:0] bad_cause,
    input wire uc_lk_hit,
    input wire uc_lk_start,
    input wire [`HF_OFF_W-1:0] uc_lk_rec_end,
    input wire uc_lk_rec_taken,
    input wire [`HF_VA_W-1:0] uc_lk_rec_target,
    input wire [`HF_UC_WAY_W-1:0] uc_lk_way,
    input wire uc_lk_pair,
    input wire [`HF_UC_WAY_W-1:0] uc_lk_pair_way,
    input wire uc_supply,
    input wire [2:0] out_count,
    input wire if2_valid,
    input wire [FB_W-1:0] if2_slot,
    input wire [EPOCH_W-1:0] if2_epoch,
    input wire [`HF_FTQ_PTR_W-1:0] if2_ptr,
    input wire [`HF_VA_W-1:0] if2_va,
    input wire [`HF_XC_W-1:0] if2_cause,
    input wire [`HF_OFF_W-1:0] if2_end,
    input wire if2_taken,
    input wire way_replay,
    input wire if2_hit,
    input wire head_fail,
    input wire uc_fail,
    input wire reread,
    input wire [1:0] hit_way,
    input wire ic_rd_ready,
    input wire tlb_hit,
    input wire tlb_wait,
    input wire tlb_walk_id,
    input wire wk_done,
    input wire wk_done_id,
    input wire wk_done_fault,
    input wire [`HF_XC_W-1:0] wk_done_cause,
    input wire uc_wait,
    input wire uc_behind,
    input wire if1_after_head,
    input wire if1_behind_uc,
    input wire if1_behind_dangle,
    input wire ovr_pending,
    input wire ovr_shape,
    input wire [`HF_FTQ_PTR_W-1:0] ovr_ptr,
    input wire [`HF_OFF_W-1:0] ovr_end,
    input wire ovr_taken,
    input wire [`HF_VA_W-1:0] ovr_target,
    output wire new_alloc,
    output wire issue_fb,
    output wire issue_new,
    output wire replay_now,
    output reg [FB_W-1:0] if1_slot_reg,
    output reg [EPOCH_W-1:0] if1_epoch_reg,
    output reg [`HF_FTQ_PTR_W-1:0] if1_ptr_reg,
    output reg [`HF_VA_W-1:0] if1_va_reg,
    output reg if1_one_way_reg,
    output reg if1_fault_reg,
    output reg [`HF_XC_W-1:0] if1_cause_reg,
    output wire if1_uc,
    output wire if1_kill,
    output wire if1_lookup,
    output wire if1_answer_load,
    output wire if1_fetch,
    output wire if1_icache,
    output wire if1_advance,
    output wire [`HF_VA_W-1:0] uc_lk_va,
    output wire [`HF_OFF_W-1:0] uc_lk_end,
    output wire uc_lk_taken,
    output wire [`HF_VA_W-1:0] uc_lk_target,
    output wire [`HF_FTQ_PTR_W-1:0] uc_lk_ptr,
    output wire uc_lk_issue,
    output wire uc_lk_issue_lb,
    output wire uc_lk_convert,
    output wire uc_lk_rejoin,
    output wire uc_lk_keep,
    output wire uc_lk_drop,
    output wire uc_rd_valid,
    output wire [`HF_UC_SET_W-1:0] uc_rd_set,
    output wire [`HF_UC_WAY_W-1:0] uc_rd_way,
    output wire uc_rd_pair,
    output wire [`HF_UC_WAY_W-1:0] uc_rd_pair_way,
    output wire [`HF_IC_WAYS-1:0] ic_rd_ways
);

  localparam FB_DEPTH = 1 << FB_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam UC_WAY_W = `HF_UC_WAY_W;
  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};

  // redirect kill by ftq age
  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"
  `include "hf_uc_set.vh"

  reg if1_valid_reg;
  reg if1_uc_reg;
  reg [1:0] if1_way_reg;
  reg if1_inherit_reg;
  reg [UC_WAY_W-1:0] if1_uc_way_reg;
  reg if1_uc_pair_reg;
  reg [UC_WAY_W-1:0] if1_uc_pair_way_reg;
  reg if1_looked_reg;
  reg prev_open_reg;

  // IF1 progress
  wire if1_convert;
  wire if1_try;
  wire try_keep;
  assign if1_uc = if1_uc_reg && !if1_convert;
  assign if1_kill = dropped(if1_ptr_reg) || fence_hold;
  assign if1_icache = if1_valid_reg && !if1_fault_reg && !if1_uc;
  wire if1_read = if1_icache && !if1_kill;

  // The ITLB answer registers keep the lookup of a block that stays in IF1, so the block
  // looks up again only after a walk report that concerns it: its own tag, or any tag
  // after a retry answer.
  wire wake_tag = tlb_wait && wk_done && wk_done_id == tlb_walk_id;
  wire wake_retry = !tlb_hit && !tlb_wait && wk_done;
  wire if1_wake = if1_icache && if1_looked_reg && (wake_tag || wake_retry);
  wire if1_wake_fault = if1_wake && wake_tag && wk_done_fault;
  assign if1_lookup = if1_read && !if1_looked_reg;
  assign if1_answer_load = if1_icache && !if1_looked_reg && !reread;

  // A block with a report for it stays one more cycle to apply it, because it would
  // leave the report behind in IF1.
  wire if1_wake_hold = if1_wake && !if1_kill;
  wire if1_reread_hold = if1_valid_reg && !if1_kill && reread;
  wire if1_own_hold = (if1_read && !ic_rd_ready) || if1_reread_hold || if1_wake_hold;

  // Behind a waiting delivery-stage head the block waits here: behind a micro-op cache block
  // that IF2 holds, or as the block right after the head. Its array read waits for the
  // release cycle, because the macro outputs do not last through idle cycles.
  wire uc_hold = uc_wait && uc_behind;
  wire wait_stop = uc_behind || (if1_after_head && !if1_uc);

  // An icache or fault block right behind a micro-op cache block in IF2 waits one cycle
  // whatever the delivery stage does. Read now, it would reach IF2 in the cycle the stage
  // holds the handed-over block and fail there. The operands are registers and, in E, the
  // override compares of if1_convert and if1_final.
  wire if1_final;
  wire behind_uc_wait = !if1_uc && (if1_behind_uc || (if1_behind_dangle && !if1_final));
  wire if1_wait = (uc_wait && wait_stop) || behind_uc_wait;
  wire if1_uc_hold = if1_valid_reg && !if1_kill && if1_wait;
  wire if1_hold = if1_own_hold || if1_uc_hold;
  assign if1_advance = if1_valid_reg && !if1_hold;
  assign if1_fetch   = if1_read && !if1_wait && !if1_wake;
  // without the reread, such a block goes straight back to IF1; a held IF2 block is never
  // one that missed its way
  assign replay_now  = way_replay && !if1_own_hold;
  // A block held behind the reread that took its way from the IF2 block reads the hit way.
  // A block killed in IF1 is not held, so the block issued in its place must load.
  wire if1_inherit_hit = if1_reread_hold && if1_inherit_reg && if1_slot_reg == if2_slot + 1'b1;

  // IF0 selection
  wire [3:0] in_flight = {1'b0, out_count} + {3'd0, if1_valid_reg} + {3'd0, if2_valid};
  // IF0 stays idle under the wait flag also when a redirect kills the IF1 block, so that the
  // late flag meets the issue at one gate and never the kill.
  wire uc_stop = if1_valid_reg && wait_stop;
  wire can_issue = !fence_hold && !if1_own_hold && !replay_now && in_flight < OUT_DEPTH &&
      !(uc_wait && uc_stop) && !(if1_valid_reg && behind_uc_wait);

  // wait for the F2 cycle of the FTQ head
  wire lb_wait;

  // A backend redirect reaches the FTQ one cycle after it drops everything here, so
  // nothing is taken from the FTQ in its arrival cycle. Otherwise the FTQ already
  // presents a surviving block in a redirect cycle, and the new block is not checked
  // against rd_*.
  assign fq_ready  = !fence_hold && !fb_full && !(rd_valid && rd_all) && !lb_wait;
  assign new_alloc = fq_valid && fq_ready;
  // a buffered block that the redirect of this cycle drops is not issued
  wire fb_next = fb_candidate && !dropped(issue_ptr);
  assign issue_fb  = can_issue && fb_next;
  assign issue_new = can_issue && !fb_next && new_alloc;

  // The lookup needs the target of a buffered block, which the buffer keeps
  // for IF2 only, so the targets are copied here by slot at allocation. In E an override
  // rewrites the copy, as it rewrites the buffer's. The pointers are copied too, so that
  // the override's slot is compared here and not behind an output of the buffer.
  localparam LB_ON = `HF_LB_UOPS > 0;
  reg [VA_W-1:0] lk_target_reg[0:FB_DEPTH-1];
  reg [`HF_FTQ_PTR_W-1:0] lk_ptr_reg[0:FB_DEPTH-1];
  wire [FB_W-1:0] ovr_slot = ovr_ptr[FB_W-1:0];
  // the slot of the override's pointer holds its block
  wire ovr_buffered = lk_ptr_reg[ovr_slot] == ovr_ptr;

  always @(posedge clk) begin
    if (LB_ON && ovr_pending && ovr_buffered) begin
      lk_target_reg[ovr_slot] <= ovr_target;
    end
    if (new_alloc) begin
      lk_target_reg[alloc_slot] <= fq_target;
      lk_ptr_reg[alloc_slot] <= fq_ptr;
    end
  end

  // micro-op cache lookup of the block about to issue
  assign uc_lk_va = fb_next ? issue_va : fq_start_pc;
  assign uc_lk_end = fb_next ? issue_end : fq_end;
  assign uc_lk_taken = fb_next ? issue_taken : fq_taken;
  assign uc_lk_target = fb_next ? lk_target_reg[issue_slot] : fq_target;
  assign uc_lk_ptr = fb_next ? issue_ptr : fq_ptr;

  // A block behind an icache block that runs to its window end may have to
  // finish a straddle that predecode holds, which fails in the delivery stage,
  // so it goes through the icache. The record names the block issued last, so
  // a rewind of the issue order clears it. In P a block sent this way does not
  // set it again, which keeps a straight run behind it in the micro-op cache.
  wire open_named;
  wire open_final;
  wire try_drop;
  wire try_open;
  wire after_open = (open_named ? open_final : try_drop ? try_open : prev_open_reg) &&
      uc_lk_va[`HF_WIN_OFF_W-1:0] == {`HF_WIN_OFF_W{1'b0}};
  wire uc_allowed = fb_next ? issue_uc_ok : !fq_va_bad;
  wire lb_keep;
  wire lb_try;
  wire lk_uc = (uc_lk_hit || lb_try) && uc_allowed && !after_open && !lb_keep;

  // A loop-buffer block keeps its record index in its buffer slot. Issued again
  // from the buffer it is not looked up, because the loop buffer already expects
  // a later record. It reads its record, or goes through the icache when the
  // record failed or an open icache block is just ahead of it.
  wire issue_any = issue_fb || issue_new;
  wire issue_uc;
  wire open_clear;
  wire open_drop;
  wire open_load;
  wire lb_reuse;
  wire [UC_WAY_W-1:0] lb_reuse_index;
  wire hit_closed;

  generate
    if (`HF_LB_UOPS > 0) begin : g_lb_slots
      wire [FB_W-1:0] lk_slot = issue_fb ? issue_slot : alloc_slot;
      reg [FB_DEPTH-1:0] lb_held_reg;
      reg [FB_DEPTH-1:0] lb_stale_reg;
      reg [UC_WAY_W-1:0] lb_index_reg[0:FB_DEPTH-1];

      // record index of each slot
      always @(posedge clk) begin
        if (!rst_n) begin
          lb_held_reg  <= {FB_DEPTH{1'b0}};
          lb_stale_reg <= {FB_DEPTH{1'b0}};
        end else begin
          if (if1_convert) begin
            lb_stale_reg[if1_slot_reg] <= 1'b1;
          end
          if (new_alloc) begin
            lb_held_reg[alloc_slot]  <= 1'b0;
            lb_stale_reg[alloc_slot] <= 1'b0;
          end
          if (uc_lk_issue) begin
            lb_held_reg[lk_slot] <= uc_lk_issue_lb;
          end
        end
      end

      always @(posedge clk) begin
        if (uc_lk_issue_lb) begin
          lb_index_reg[lk_slot] <= uc_lk_way;
        end
      end

      // A redirect that keeps its block while a supply runs arms the wait, and a backend
      // redirect disarms it. So does a redirect that drops the block whose IF0 miss ended the
      // supply in the cycle before: the micro-BTB often runs past an inner exit, and the block
      // after the exit misses one cycle before F2 overrides the exit block.
      reg wait_armed_reg;
      reg miss_end_reg;
      reg [`HF_FTQ_PTR_W-1:0] miss_end_ptr_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          miss_end_reg <= 1'b0;
        end else begin
          miss_end_reg <= uc_supply && uc_lk_issue && !uc_lk_issue_lb && !rd_valid;
        end
      end

      always @(posedge clk) begin
        if (uc_lk_issue) begin
          miss_end_ptr_reg <= uc_lk_ptr;
        end
      end

      wire miss_end_dropped = miss_end_reg && dropped(miss_end_ptr_reg);

      always @(posedge clk) begin
        if (!rst_n || (rd_valid && rd_all)) begin
          wait_armed_reg <= 1'b0;
        end else if (rd_valid && (uc_supply || miss_end_dropped)) begin
          wait_armed_reg <= 1'b1;
        end
      end

      // A head in F2 is taken when its micro-BTB shape hits, or on trial when only its start
      // matches record e, because F2 can still give it the record's shape. This adds a path
      // from the lookup compare to fq_ready. A redirect or a trial that fails ends the supply,
      // so the wait is off in its cycle. The override that keeps a block on trial does not end
      // it, and the block after that one waits for its F2 cycle.
      wire try_convert;
      wire head_wait = wait_armed_reg && uc_supply && !fq_final && !rd_valid && !try_convert;
      wire f2_head = fq_in_f2 && !fb_candidate;
      wire f2_hit = f2_head && uc_lk_hit;
      assign lb_try = head_wait && f2_head && !uc_lk_hit && uc_lk_start;
      assign lb_wait = (head_wait && !f2_hit && !(lb_try && uc_allowed && !after_open)) || try_keep;

      // A block on trial keeps the record's shape in IF1, where its override arrives. It stays
      // a loop-buffer block only when that override gives it exactly that shape; otherwise it
      // goes through the icache as a converted block does.
      reg if1_try_reg;
      reg if1_try_open_reg;
      reg [OFF_W-1:0] if1_try_end_reg;
      reg if1_try_taken_reg;
      reg [VA_W-1:1] if1_try_target_reg;
      wire try_issue = issue_new && lb_try && lk_uc;
      wire unused_try = uc_lk_rec_target[0];

      always @(posedge clk) begin
        if (!rst_n) begin
          if1_try_reg <= 1'b0;
        end else begin
          if1_try_reg <= try_issue;
        end
      end

      always @(posedge clk) begin
        if (try_issue) begin
          if1_try_open_reg <= fq_end == LAST_PARCEL && !fq_taken;
          if1_try_end_reg <= uc_lk_rec_end;
          if1_try_taken_reg <= uc_lk_rec_taken;
          if1_try_target_reg <= uc_lk_rec_target[VA_W-1:1];
        end
      end

      assign if1_try = if1_valid_reg && if1_uc_reg && if1_try_reg;
      wire try_shape = ovr_pending && ovr_shape && ovr_ptr == if1_ptr_reg &&
          ovr_end == if1_try_end_reg && ovr_taken == if1_try_taken_reg &&
          (!ovr_taken || ovr_target[VA_W-1:1] == if1_try_target_reg);
      assign try_keep = if1_try && try_shape;
      assign try_convert = if1_try && !try_shape;
      assign try_drop = try_convert && !rd_valid;
      assign try_open = if1_try_open_reg;
      assign uc_lk_keep = try_keep && rd_keep && !rd_all && rd_ptr == if1_ptr_reg;
      assign uc_lk_drop = try_drop;

      // An override that changes the shape of the loop-buffer block in IF1 sends it through
      // the ITLB and icache in this cycle, and so does a failed trial. Both come from the F2
      // registers, so the late broadcast still reaches only the read enables, through if1_kill.
      assign if1_convert = if1_try ? try_convert :
          if1_valid_reg && if1_uc_reg && ovr_pending && ovr_shape && ovr_ptr == if1_ptr_reg;

      // The IF1 block's final prediction is in the FTQ: it was final or in its F2 cycle when
      // taken, or the override of this cycle names it. The block behind a record that ends with
      // the first half of a 32-bit instruction reads at once only then, because the delivery
      // stage passes that record on only with the final prediction of the block after it.
      reg  if1_final_reg;
      wire if1_named = ovr_pending && ovr_ptr == if1_ptr_reg;

      always @(posedge clk) begin
        if (!rst_n || replay_now || issue_fb) begin
          if1_final_reg <= 1'b0;
        end else if (issue_new) begin
          if1_final_reg <= fq_final || fq_in_f2;
        end else if (if1_named) begin
          if1_final_reg <= 1'b1;
        end
      end

      assign if1_final = if1_final_reg || if1_named;

      assign lb_keep = fb_next && lb_held_reg[issue_slot];
      assign lb_reuse = lb_keep && !lb_stale_reg[issue_slot] && issue_uc_ok && !after_open;
      assign lb_reuse_index = lb_index_reg[issue_slot];

      // The open-block condition follows the block issued last, and only a redirect that
      // drops that block clears it.
      reg open_valid_reg;
      reg [`HF_FTQ_PTR_W-1:0] open_ptr_reg;
      reg [FB_DEPTH-1:0] open_issued_reg;
      reg [FB_DEPTH-1:0] open_icache_reg;
      wire [FB_W-1:0] open_slot = replay_now ? if2_slot : lk_slot;

      // slots issued and their path
      always @(posedge clk) begin
        if (!rst_n || uc_fail || (head_fail && !replay_now)) begin
          open_issued_reg <= {FB_DEPTH{1'b0}};
        end else begin
          if (new_alloc) begin
            open_issued_reg[alloc_slot] <= 1'b0;
          end
          if (replay_now || issue_any) begin
            open_issued_reg[open_slot] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (replay_now || issue_any) begin
          open_icache_reg[open_slot] <= replay_now || !issue_uc;
        end
      end

      // An override of an issued block on the icache path, also one converted in IF1, makes it
      // the block issued last, with its final shape.
      assign open_named = ovr_pending && ovr_buffered &&
          open_issued_reg[ovr_slot] && (open_icache_reg[ovr_slot] || if1_convert);
      assign open_load = open_named && rd_valid && !rd_all && rd_keep && rd_ptr == ovr_ptr;

      always @(posedge clk) begin
        if (!rst_n || uc_fail || (head_fail && !replay_now)) begin
          open_valid_reg <= 1'b0;
        end else if (replay_now || issue_any || open_load) begin
          open_valid_reg <= 1'b1;
        end else if (open_drop) begin
          open_valid_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (replay_now) begin
          open_ptr_reg <= if2_ptr;
        end else if (issue_any) begin
          open_ptr_reg <= issue_fb ? issue_ptr : fq_ptr;
        end else if (open_load) begin
          open_ptr_reg <= ovr_ptr;
        end
      end

      assign open_clear = 1'b0;
      assign open_drop  = open_valid_reg && dropped(open_ptr_reg);
      assign open_final = ovr_end == LAST_PARCEL && !ovr_taken;

      // In the cycle of an override that changes the shape of an issued icache block, F0's new
      // block at the override's target is looked up against the record that starts there,
      // because blocks that the override drops have moved record e. A named loop-buffer block
      // past IF1 fails in the delivery stage instead, and every block behind it is issued
      // again. The flag is formed from registers so that the loop buffer's record select waits
      // on no broadcast. The override is the broadcast when no backend restart was taken last
      // cycle, and with no buffered candidate at or before the named block the block looked up
      // is F0's at the pointer after it. An early redirect that pre-empts the override names
      // the overridden block or an older one, and a backend redirect that arrives drops every
      // block. Either stops F0's allocation and drops every buffered block after the overridden
      // one, so no block issues under the flag then.
      reg restart_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          restart_reg <= 1'b0;
        end else begin
          restart_reg <= rd_valid && rd_all;
        end
      end

      wire older_candidate = fb_candidate && !younger(issue_ptr, ovr_ptr);
      assign uc_lk_rejoin = ovr_pending && ovr_shape && ovr_buffered && open_issued_reg[ovr_slot] &&
          open_icache_reg[ovr_slot] && !restart_reg && !older_candidate;

      // Fetch does not see whether a record ends with the first half of a 32-bit instruction,
      // so a block that hit and still went through the icache counts as open.
      assign hit_closed = 1'b0;
    end else begin : g_no_lb_slots
      wire unused_lb = &{
        1'b0, uc_supply, fq_final, fq_in_f2, ovr_shape, ovr_ptr, ovr_end, ovr_taken, uc_lk_start,
        uc_lk_rec_end, uc_lk_rec_taken, uc_lk_rec_target, if1_try, try_keep
      };
      assign if1_convert = 1'b0;
      assign if1_final = 1'b0;
      assign if1_try = 1'b0;
      assign try_keep = 1'b0;
      assign lb_try = 1'b0;
      assign try_drop = 1'b0;
      assign try_open = 1'b0;
      assign uc_lk_keep = 1'b0;
      assign uc_lk_drop = 1'b0;
      assign uc_lk_rejoin = 1'b0;
      assign open_named = 1'b0;
      assign open_load = 1'b0;
      assign open_final = 1'b0;
      assign open_clear = rd_valid;
      assign open_drop = 1'b0;
      assign lb_wait = 1'b0;
      assign lb_keep = 1'b0;
      assign lb_reuse = 1'b0;
      assign lb_reuse_index = {UC_WAY_W{1'b0}};
      assign hit_closed = uc_lk_hit && uc_allowed;
    end
  endgenerate

  // A kept block sent through the icache always counts as open, because a kept
  // block behind it would expect no straddle and fail in the delivery stage.
  assign issue_uc = lk_uc || lb_reuse;
  wire store_ok = !lb_keep && hit_closed;
  wire issue_open = !issue_uc && !store_ok;
  assign uc_lk_issue = issue_any && !lb_keep;
  assign uc_lk_issue_lb = uc_lk_issue && lk_uc;
  assign uc_lk_convert = if1_convert && !try_drop;

  // a block issued again in the cycle its own probe hits takes the hit way
  wire issue_own_hit = if2_hit && if2_slot == issue_slot;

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
      if1_slot_reg <= if2_slot;
      if1_epoch_reg <= if2_epoch;
      if1_ptr_reg <= if2_ptr;
      if1_va_reg <= if2_va;
      if1_one_way_reg <= 1'b1;
      if1_way_reg <= hit_way;
      if1_inherit_reg <= 1'b0;
      if1_fault_reg <= 1'b0;
      if1_cause_reg <= if2_cause;
      if1_uc_reg <= 1'b0;
    end else if (issue_fb) begin
      if1_slot_reg <= issue_slot;
      if1_epoch_reg <= issue_epoch;
      if1_ptr_reg <= issue_ptr;
      if1_va_reg <= issue_va;
      if1_one_way_reg <= issue_own_hit || (issue_way_valid && (issue_way_known || way_pred_en));
      if1_way_reg <= issue_own_hit ? hit_way : issue_way;
      if1_inherit_reg <= issue_inherit;
      if1_fault_reg <= issue_fault;
      if1_cause_reg <= issue_cause;
      if1_uc_reg <= issue_uc;
    end else if (issue_new) begin
      if1_slot_reg <= alloc_slot;
      if1_epoch_reg <= alloc_epoch;
      if1_ptr_reg <= fq_ptr;
      if1_va_reg <= fq_start_pc;
      if1_one_way_reg <= new_way_valid && way_pred_en;
      if1_way_reg <= new_way;
      if1_inherit_reg <= new_way_inherit;
      if1_fault_reg <= fq_va_bad;
      if1_cause_reg <= bad_cause;
      if1_uc_reg <= issue_uc;
    end else begin
      if (if1_convert) begin
        if1_uc_reg <= 1'b0;
      end
      if (if1_inherit_hit) begin
        if1_one_way_reg <= 1'b1;
        if1_way_reg <= hit_way;
      end
      if (if1_wake_fault) begin
        if1_fault_reg <= 1'b1;
        if1_cause_reg <= wk_done_cause;
      end
    end
  end

  // lookup of the IF1 block loaded into the answer registers
  always @(posedge clk) begin
    if (!rst_n || replay_now || issue_fb || issue_new || if1_wake) begin
      if1_looked_reg <= 1'b0;
    end else if (if1_answer_load) begin
      if1_looked_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || open_clear || uc_fail || (head_fail && !replay_now)) begin
      prev_open_reg <= 1'b0;
    end else if (replay_now) begin
      prev_open_reg <= if2_end == LAST_PARCEL && !if2_taken;
    end else if (issue_fb) begin
      prev_open_reg <= issue_open && issue_end == LAST_PARCEL && !issue_taken;
    end else if (issue_new) begin
      prev_open_reg <= issue_open && fq_end == LAST_PARCEL && !fq_taken;
    end else if (open_load) begin
      prev_open_reg <= open_final;
    end else if (try_drop) begin
      prev_open_reg <= try_open;
    end else if (open_drop) begin
      prev_open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if ((issue_fb || issue_new) && !replay_now && issue_uc) begin
      if1_uc_way_reg <= lb_reuse ? lb_reuse_index : uc_lk_way;
      if1_uc_pair_reg <= uc_lk_pair;
      if1_uc_pair_way_reg <= uc_lk_pair_way;
    end
  end

  // way fields of the IF2 block, for its second read while it is held
  reg [UC_WAY_W-1:0] if2_uc_way_reg;
  reg if2_uc_pair_reg;
  reg [UC_WAY_W-1:0] if2_uc_pair_way_reg;

  always @(posedge clk) begin
    if (if1_advance && !reread && !uc_hold) begin
      if2_uc_way_reg <= if1_uc_way_reg;
      if2_uc_pair_reg <= if1_uc_pair_reg;
      if2_uc_pair_way_reg <= if1_uc_pair_way_reg;
    end
  end

  // IF1 array reads
  assign ic_rd_ways = if1_one_way_reg ? (4'b0001 << if1_way_reg) : 4'b1111;

  // micro-op cache sets of the IF1 block and of a held IF2 block
  wire [`HF_UC_SET_W-1:0] if1_set = uc_set(if1_va_reg[`HF_UC_SET_W+`HF_WIN_OFF_W-1:2]);
  wire [`HF_UC_SET_W-1:0] if2_set = uc_set(if2_va[`HF_UC_SET_W+`HF_WIN_OFF_W-1:2]);

  // Micro-op cache data read in place of the icache and ITLB. A block dropped in
  // its IF1 cycle still reads, so the enable leaves flops, and it never reaches IF2.
  // A held IF2 block takes the port.
  assign uc_rd_valid = uc_hold || (if1_valid_reg && if1_uc);
  assign uc_rd_set = uc_hold ? if2_set : if1_set;
  assign uc_rd_way = uc_hold ? if2_uc_way_reg : if1_uc_way_reg;
  assign uc_rd_pair = uc_hold ? if2_uc_pair_reg : if1_uc_pair_reg;
  assign uc_rd_pair_way = uc_hold ? if2_uc_pair_way_reg : if1_uc_pair_way_reg;

endmodule
