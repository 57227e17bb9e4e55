`include "hf_defs.vh"

module hf_ras_checker (
    input logic clk,
    input logic rst_n,
    input logic [`HF_VA_W-1:0] top_addr,
    input logic op_valid,
    input logic [`HF_FTQ_PTR_W-1:0] op_ptr,
    input logic op_push,
    input logic op_pop,
    input logic [`HF_VA_W-1:0] op_push_addr,
    input logic rep_valid,
    input logic rep_clear,
    input logic [`HF_FTQ_PTR_W-1:0] rep_ptr,
    input logic rep_push,
    input logic rep_pop,
    input logic [`HF_VA_W-1:0] rep_push_addr,
    input logic cm_valid,
    input logic cm_clear,
    input logic cm_push,
    input logic cm_pop,
    input logic [`HF_VA_W-1:0] cm_push_addr
);

  localparam int DEPTH = `HF_RAS_DEPTH;
  localparam int SPEC = `HF_RAS_SPEC;

  typedef logic [`HF_VA_W-1:0] addr_t;

  typedef struct {
    logic [`HF_FTQ_PTR_W-1:0] ptr;
    logic push;
    logic pop;
    addr_t addr;
  } op_t;

  // reference: the committed stack with the ops of every uncommitted block applied in order
  addr_t ref_stack[DEPTH];
  int ref_pos;
  op_t pending[$];
  int ops_checked;

  function automatic addr_t ref_top();
    addr_t view[DEPTH];
    int pos = ref_pos;
    view = ref_stack;
    foreach (pending[k]) begin
      if (pending[k].push) begin
        pos = (pos + 1) % DEPTH;
        view[pos] = pending[k].addr;
      end else if (pending[k].pop) begin
        pos = (pos + DEPTH - 1) % DEPTH;
      end
    end
    return view[pos];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ref_stack[k]) ref_stack[k] = '0;
      ref_pos = 0;
      pending.delete();
      ops_checked = 0;
    end else begin
      assert (top_addr == ref_top())
      else $error("ras: top %h, expected %h", top_addr, ref_top());
      if (op_valid) ops_checked++;

      if (rep_clear || cm_clear) begin
        foreach (ref_stack[k]) ref_stack[k] = '0;
        ref_pos = 0;
        pending.delete();
      end else begin
        if (rep_valid) begin
          automatic int found = -1;
          foreach (pending[k]) if (pending[k].ptr == rep_ptr) found = k;
          assert (found >= 0)
          else $error("ras: repair of %h, which has no pending op", rep_ptr);
          if (found >= 0) begin
            while (pending.size() > found + 1) void'(pending.pop_back());
            pending[found].push = rep_push;
            pending[found].pop  = rep_pop;
            pending[found].addr = rep_push_addr;
          end
        end else if (op_valid) begin
          automatic op_t op;
          // a pointer in flight again means its earlier block was discarded by a repair
          if (pending.size() > 0 && pending[$].ptr == op_ptr) void'(pending.pop_back());
          op.ptr  = op_ptr;
          op.push = op_push;
          op.pop  = op_pop;
          op.addr = op_push_addr;
          pending.push_back(op);
          assert (pending.size() <= SPEC)
          else $error("ras: %0d blocks in flight", pending.size());
        end
        if (cm_valid) begin
          if (pending.size() > 0) begin
            automatic op_t oldest = pending.pop_front();
            assert (oldest.push == cm_push && oldest.pop == cm_pop &&
                    (!cm_push || oldest.addr == cm_push_addr))
            else $error("ras: commit op differs from the op of block %h", oldest.ptr);
          end
          if (cm_push) begin
            ref_pos = (ref_pos + 1) % DEPTH;
            ref_stack[ref_pos] = cm_push_addr;
          end else if (cm_pop) begin
            ref_pos = (ref_pos + DEPTH - 1) % DEPTH;
          end
        end
      end
    end
  end

  // a block exit either pushes or pops
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !(op_push && op_pop));
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid |-> !(rep_push && rep_pop));
  assert property (@(posedge clk) disable iff (!rst_n) cm_valid |-> !(cm_push && cm_pop));

  // an f2 op is never issued for a block a repair discards in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid |-> !op_valid);

endmodule

bind hf_ras hf_ras_checker u_ras_checker (.*);
