`include "hf_defs.vh"

module hf_convert_checker (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire ovr_pending,
    input wire ovr_shape,
    input wire [`HF_FTQ_PTR_W-1:0] ovr_ptr,
    input wire if1_valid,
    input wire if1_lb,
    input wire if1_try,
    input wire try_keep,
    input wire if1_uc,
    input wire if1_icache,
    input wire if1_lookup,
    input wire if1_kill,
    input wire if1_advance,
    input wire [`HF_FTQ_PTR_W-1:0] if1_ptr,
    input wire if2_valid,
    input wire if2_uc,
    input wire [`HF_FTQ_PTR_W-1:0] if2_ptr,
    input wire new_alloc,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire uc_lk_issue,
    input wire uc_lk_issue_lb,
    input wire uc_lk_rejoin,
    input wire [`HF_FTQ_PTR_W-1:0] uc_lk_ptr,
    input wire uc_rd_valid,
    input wire uc_hold,
    input wire uc_take,
    input wire [`HF_FTQ_PTR_W-1:0] uc_take_ptr,
    input wire demand_read,
    input wire uc_supply,
    input wire lk_issue,
    input wire lk_issue_lb,
    input wire [`HF_FTQ_PTR_W-1:0] lk_ptr,
    input wire fq_final,
    input wire fq_in_f2,
    input wire head_hit,
    input wire head_start
);

  localparam PTR_W = `HF_FTQ_PTR_W;

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // loop-buffer block in IF1 whose end, direction or target the override of this cycle changes,
  // and a block issued on trial that no override gives the record's shape
  wire named = if1_valid && if1_lb && !if1_try && ovr_pending && ovr_shape && ovr_ptr == if1_ptr;
  wire failed = if1_try && !try_keep;
  wire converting = named || failed;

  // blocks converted and not yet taken from the FTQ again
  reg [2**PTR_W-1:0] converted;

  always @(posedge clk) begin
    if (!rst_n) begin
      converted <= '0;
    end else begin
      if (new_alloc) converted[fq_ptr] <= 1'b0;
      if (converting && !if1_kill) converted[if1_ptr] <= 1'b1;
    end
  end

  // The wait is armed by a redirect during a supply, or by one that drops the block whose IF0
  // issue without a hit ended the supply in the cycle before, and disarmed by one that drops
  // everything.
  reg armed;
  reg miss_end;
  reg [`HF_FTQ_PTR_W-1:0] miss_end_ptr;

  always @(posedge clk) begin
    if (!rst_n || (rd_valid && rd_all)) armed <= 1'b0;
    else if (rd_valid && (uc_supply || (miss_end && dropped(miss_end_ptr)))) armed <= 1'b1;
    miss_end <= rst_n && uc_supply && lk_issue && !lk_issue_lb && !rd_valid;
    miss_end_ptr <= lk_ptr;
  end

  wire new_alloc_armed = new_alloc && uc_supply && armed;

  // blocks whose last issue went through the icache, as IF1 shows them
  reg [2**PTR_W-1:0] icache_issued;

  always @(posedge clk) begin
    if (!rst_n) begin
      icache_issued <= '0;
    end else begin
      if (new_alloc) icache_issued[fq_ptr] <= 1'b0;
      if (if1_valid) icache_issued[if1_ptr] <= !if1_lb;
    end
  end

  // an override of such a block that changes its shape and is the broadcast that keeps it
  wire ovr_icache = icache_issued[ovr_ptr] || (if1_valid && !if1_lb && if1_ptr == ovr_ptr);
  wire ovr_keeps = ovr_pending && ovr_shape && rd_valid && rd_keep && !rd_all && !rd_flush_self &&
      rd_ptr == ovr_ptr;
  wire [PTR_W-1:0] ovr_next = ovr_ptr[PTR_W-2:0] == `HF_FTQ_DEPTH - 1 ?
      {~ovr_ptr[PTR_W-1], {(PTR_W - 1) {1'b0}}} : ovr_ptr + 1'b1;
  wire rejoin = uc_lk_rejoin && uc_lk_issue;

  generate
    if (`HF_LB_UOPS > 0) begin : g_lb
      // The override register is the broadcast of its cycle, or an older redirect drops the
      // block with it.
      a_override_is_broadcast :
      assert property (@(posedge clk) disable iff (!rst_n)
          named |-> rd_valid && (dropped(if1_ptr) || (rd_keep && !rd_all && rd_ptr == if1_ptr)));

      a_kept_trial_is_broadcast :
      assert property (@(posedge clk) disable iff (!rst_n)
          try_keep |-> rd_valid && (dropped(if1_ptr) || (rd_keep && !rd_all && rd_ptr == if1_ptr)));

      a_kept_trial_stays_lb :
      assert property (@(posedge clk) disable iff (!rst_n) try_keep && !if1_kill |-> if1_uc);

      a_named_reads_icache :
      assert property (@(posedge clk) disable iff (!rst_n)
          converting && !if1_kill |-> !if1_uc && if1_icache && if1_lookup);

      a_named_not_lb_at_if2 :
      assert property (@(posedge clk) disable iff (!rst_n)
          converting && !if1_kill && if1_advance |=>
          if2_valid && if2_ptr == $past(if1_ptr) && !if2_uc);

      a_converted_not_taken :
      assert property (@(posedge clk) disable iff (!rst_n) uc_take |-> !converted[uc_take_ptr]);

      a_converted_no_record_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          uc_rd_valid |-> !converted[uc_hold ? if2_ptr : if1_ptr] && !(converting && !uc_hold))
      else
        $error(
            "convert: record read for pointer %h (hold %0d, IF1 %h, IF2 %h, converting %0d)",
            uc_hold ? if2_ptr : if1_ptr,
            uc_hold,
            if1_ptr,
            if2_ptr,
            converting
        );

      // In an armed supply the FTQ head is taken final, or in its F2 cycle with a hit or a
      // start that matches record e. A failed trial ends the supply in its cycle.
      a_head_final_or_f2_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          new_alloc_armed && !rd_valid && !failed |->
          fq_final || (fq_in_f2 && (head_hit || head_start)));

      // the block after a kept trial waits
      a_no_take_on_keep :
      assert property (@(posedge clk) disable iff (!rst_n) try_keep |-> !new_alloc);

      // a rejoin looks up the block after the overridden icache block, with the override as
      // the broadcast
      a_rejoin_after_override :
      assert property (@(posedge clk) disable iff (!rst_n)
          rejoin |-> ovr_keeps && ovr_icache && uc_lk_ptr == ovr_next)
      else
        $error(
            "convert: rejoin for pointer %h (override %h, keeps %0d, icache %0d)",
            uc_lk_ptr,
            ovr_ptr,
            ovr_keeps,
            ovr_icache
        );

      c_rejoin :
      cover property (@(posedge clk) disable iff (!rst_n) rejoin);

      c_rejoin_hit :
      cover property (@(posedge clk) disable iff (!rst_n) rejoin && uc_lk_issue_lb);

      c_trial_kept :
      cover property (@(posedge clk) disable iff (!rst_n) try_keep && !if1_kill);

      c_trial_failed :
      cover property (@(posedge clk) disable iff (!rst_n) failed && !if1_kill);

      c_head_in_f2 :
      cover property (@(posedge clk) disable iff (!rst_n)
          new_alloc_armed && !rd_valid && !fq_final);

      c_convert :
      cover property (@(posedge clk) disable iff (!rst_n) named && !if1_kill);

      c_convert_read :
      cover property (@(posedge clk) disable iff (!rst_n) named && !if1_kill && demand_read);
    end
  endgenerate

endmodule
