`include "hf_defs.vh"

module hf_ras_mon (
    input wire clk,
    input wire rst_n,
    input wire [`HF_VA_W-1:0] top_addr,
    input wire top_live,
    input wire op_valid,
    input wire [`HF_FTQ_PTR_W-1:0] op_ptr,
    input wire op_push,
    input wire op_pop,
    input wire [`HF_VA_W-1:0] op_push_addr,
    input wire rep_valid,
    input wire rep_clear,
    input wire [`HF_FTQ_PTR_W-1:0] rep_ptr,
    input wire rep_push,
    input wire rep_pop,
    input wire [`HF_VA_W-1:0] rep_push_addr,
    input wire cm_valid,
    input wire cm_clear,
    input wire cm_push,
    input wire cm_pop,
    input wire [`HF_VA_W-1:0] cm_push_addr
);
  import hf_tlm_pkg::*;

  hf_ras_model model = new();

  task automatic report(string text);
    mon_errors++;
    $error("%m: %s", text);
  endtask

  always @(posedge clk) begin
    va_t expected;
    bit live;
    hf_ras_op op;
    if (!rst_n) begin
      model.reset();
      ras_expect.delete();
    end
    else begin
      // the stack a block at F2 sees, and the address a popping block uses when it is live
      if (op_valid && op_pop && model.empty()) ras_empty_pops++;
      if (op_valid && model.in_sync) begin
        live = !model.empty();
        mon_checks++;
        if (top_live !== live)
          report($sformatf("block %s sees a %s stack, model %s", ptr_str(op_ptr),
                           top_live ? "live" : "empty", live ? "live" : "empty"));
        else if (op_pop && live && model.top(expected) && top_addr !== expected)
          report($sformatf("block %s pops %h, model %h", ptr_str(op_ptr), top_addr, expected));
      end
      if (op_valid && op_push && op_pop)
        report($sformatf("block %s both pushes and pops", ptr_str(op_ptr)));

      // a redirect overrides the F2 op of its block, and a commit in the same cycle sees the repair
      if (op_valid) model.predict_op(op_ptr, op_push, op_pop, op_push_addr);
      if (rep_valid) begin
        if (rep_clear) model.reset();
        else model.repair(rep_ptr, rep_push, rep_pop, rep_push_addr);
      end
      if (cm_clear) begin
        model.committed.clear();
        if (model.pending.size() != 0) model.in_sync = 0;
      end else if (cm_valid && commit_stream_on) begin
        // the committed stack follows the commit stream; the block's F2 or repaired operation
        // and the commit port must both agree with it
        hf_ras_expect e;
        if (ras_expect.size() == 0) begin
          train_error("return-stack commit with no committed block");
          void'(model.commit(cm_push, cm_pop, cm_push_addr));
        end else begin
          e = ras_expect.pop_front();
          train_checks++;
          if (cm_push !== e.push || cm_pop !== e.pop || (e.push && cm_push_addr !== e.addr))
            train_error($sformatf("commit of block %s: push %b pop %b address %h, commit stream %b %b %h",
                                  ptr_str(e.ptr), cm_push, cm_pop, cm_push_addr, e.push, e.pop,
                                  e.addr));
          if (model.pending.size() > 0) begin
            op = model.pending[0];
            if (op.push !== e.push || op.pop !== e.pop || (op.push && op.addr !== e.addr))
              report($sformatf("block %s: F2 or repair op %b %b %h, commit stream %b %b %h",
                               ptr_str(e.ptr), op.push, op.pop, op.addr, e.push, e.pop, e.addr));
          end else if (model.in_sync) report("commit of a block whose F2 operation was never seen");
          void'(model.commit(e.push, e.pop, e.addr));
        end
      end else if (cm_valid) begin
        // the committed stack follows the block's own F2 or repaired operation
        if (model.pending.size() == 0) begin
          if (model.in_sync) report("commit of a block whose F2 operation was never seen");
          void'(model.commit(cm_push, cm_pop, cm_push_addr));
        end else begin
          op = model.pending[0];
          if (op.push !== cm_push || op.pop !== cm_pop || (op.push && op.addr !== cm_push_addr))
            report($sformatf(
                   "commit of block %s: push %b pop %b address %h, its F2 or repair op %b %b %h",
                   ptr_str(
                       op.ptr
                   ),
                   cm_push,
                   cm_pop,
                   cm_push_addr,
                   op.push,
                   op.pop,
                   op.addr
                   ));
          void'(model.commit(op.push, op.pop, op.addr));
        end
      end
    end
  end

endmodule
