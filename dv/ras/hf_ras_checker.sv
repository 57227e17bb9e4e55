`include "hf_defs.vh"

module hf_ras_checker (
    input logic clk,
    input logic rst_n,
    input logic [`HF_VA_W-1:0] top_addr,
    input logic top_live,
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
  int ref_count;
  op_t pending[$];
  int ops_checked;
  logic searching;

  always @(posedge clk) searching <= rst_n && rep_valid && !rep_clear && !cm_clear;

  // live entries saturate at the depth and at zero
  function automatic void ref_step(inout int pos, inout int count, input op_t op,
                                   inout addr_t view[DEPTH]);
    if (op.push) begin
      pos = (pos + 1) % DEPTH;
      view[pos] = op.addr;
      if (count < DEPTH) count++;
    end else if (op.pop) begin
      pos = (pos + DEPTH - 1) % DEPTH;
      if (count > 0) count--;
    end
  endfunction

  function automatic addr_t ref_top(output bit live);
    addr_t view[DEPTH];
    int pos = ref_pos;
    int count = ref_count;
    view = ref_stack;
    foreach (pending[k]) ref_step(pos, count, pending[k], view);
    live = count != 0;
    return view[pos];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (ref_stack[k]) ref_stack[k] = '0;
      ref_pos = 0;
      ref_count = 0;
      pending.delete();
      ops_checked = 0;
    end else begin
      automatic bit live;
      automatic addr_t expected = ref_top(live);
      assert (top_live == live)
      else $error("ras: live %b, expected %b", top_live, live);
      // the top is searched in the cycle after a repair
      assert (!live || searching || top_addr == expected)
      else $error("ras: top %h, expected %h", top_addr, expected);
      if (op_valid) ops_checked++;

      if (rep_clear || cm_clear) begin
        foreach (ref_stack[k]) ref_stack[k] = '0;
        ref_pos = 0;
        ref_count = 0;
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
          begin
            automatic op_t done;
            done.push = cm_push;
            done.pop  = cm_pop;
            done.addr = cm_push_addr;
            ref_step(ref_pos, ref_count, done, ref_stack);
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

  // nor in the cycle after a repair, while the top is searched
  assert property (@(posedge clk) disable iff (!rst_n) searching |-> !op_valid);

endmodule

bind hf_ras hf_ras_checker u_ras_checker (.*);
