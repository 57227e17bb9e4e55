`include "hf_defs.vh"

module hf_prefetch_checker (
    input wire clk,
    input wire rst_n,
    input wire probe_valid,
    input wire cmp_probe,
    input wire demand_read,
    input wire demand_compare,
    input wire rd_ready,
    input wire walk_start
);

  // tag port and lookup sharing
  a_probe_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> !demand_read && rd_ready);
  a_probe_compare_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_probe |-> !demand_compare);
  a_probe_no_walk :
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> !walk_start);

endmodule

module hf_prefetch_queue_checker (
    input wire clk,
    input wire rst_n,
    input wire take,
    input wire active,
    input wire [`HF_FTQ_PTR_W-1:0] offer_ptr,
    input wire [`HF_FTQ_PTR_W-1:0] enq_ptr,
    input wire [`HF_FTQ_PTR_W-1:0] train_ptr
);

  localparam int DEPTH = `HF_FTQ_DEPTH;
  localparam int IDX_W = `HF_FTQ_IDX_W;
  localparam int PTR_W = `HF_FTQ_PTR_W;

  function automatic int distance(logic [PTR_W-1:0] ptr, logic [PTR_W-1:0] base);
    if (ptr[PTR_W-1] == base[PTR_W-1]) return int'(ptr[IDX_W-1:0]) - int'(base[IDX_W-1:0]);
    return int'(ptr[IDX_W-1:0]) + DEPTH - int'(base[IDX_W-1:0]);
  endfunction

  // A block that prefetch keeps must still be held by the FTQ after the rewind of the
  // same cycle, because prefetch resumes only from the blocks that follow a redirect.
  logic held;
  always_comb held = distance(offer_ptr, train_ptr) < distance(enq_ptr, train_ptr);

  a_take_held_block :
  assert property (@(posedge clk) disable iff (!rst_n) take && active |-> held)
  else $error("prefetch: block %h kept with the enqueue pointer at %h", offer_ptr, enq_ptr);

endmodule

module prefetch_queue_bind;
  bind hf_ifu hf_prefetch_queue_checker u_prefetch_queue_checker (
      .clk(clk),
      .rst_n(rst_n),
      .take(u_fetch.u_prefetch.take),
      .active(u_fetch.u_prefetch.active),
      .offer_ptr(u_ftq.pf_reg),
      .enq_ptr(alloc_ptr),
      .train_ptr(tr_ptr)
  );
endmodule
