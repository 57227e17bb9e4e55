`include "hf_defs.vh"

// write queue of the delivery stage in build E, checked against the decode path around it
module hf_write_queue_checker #(
    parameter int DEPTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic rd_all,
    input logic rd_keep,
    input logic rd_flush_self,
    input logic [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input logic fence_hold,
    input logic push,
    input logic [`HF_FTQ_PTR_W-1:0] push_ptr,
    input logic [`HF_UC_BLOCK_UOPS-1:0] push_valid,
    input logic [`HF_UC_CNT_W-1:0] push_uops,
    input logic write,
    input logic write_second,
    input logic [`HF_UC_CNT_W-1:0] head_uops,
    input logic [`HF_UC_CNT_W-1:0] pair_uops,
    input logic pass,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic [$clog2(DEPTH)-1:0] head,
    input logic [DEPTH*`HF_FTQ_PTR_W-1:0] slot_ptrs,
    input logic outq_busy,
    input logic [`HF_DEC_W-1:0] d1_valid,
    input logic [`HF_DEC_W*`HF_FTQ_PTR_W-1:0] d1_ptr,
    input logic [2:0] ibuf_valid,
    input logic [3*`HF_FTQ_PTR_W-1:0] ibuf_ptr,
    input logic pd_valid,
    input logic [`HF_FTQ_PTR_W-1:0] pd_ptr,
    input logic hold_valid,
    input logic [`HF_FTQ_PTR_W-1:0] hold_ptr,
    input logic [`HF_UC_BLOCK_UOPS-1:0] queue_in_valid,
    input logic [`HF_UC_BLOCK_UOPS*`HF_UOP_W-1:0] queue_in_uop,
    input logic [5:0] queue_count,
    input logic stage_valid,
    input logic [`HF_FTQ_PTR_W-1:0] stage_ptr,
    input logic stage_pop,
    input logic stage_pop_known,
    input logic next_final,
    input logic [`HF_FTQ_PTR_W-1:0] next_ptr,
    input logic f2_valid,
    input logic [`HF_FTQ_PTR_W-1:0] f2_ptr
);

  localparam int PTR_W = `HF_FTQ_PTR_W;
  localparam int LANES = `HF_DEC_W;
  localparam int UOPS = `HF_UC_BLOCK_UOPS;

  function automatic bit younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    return a[PTR_W-1] != b[PTR_W-1] ? a[PTR_W-2:0] < b[PTR_W-2:0] : a[PTR_W-2:0] > b[PTR_W-2:0];
  endfunction

  function automatic bit dropped(logic [PTR_W-1:0] p);
    return rd_valid && (rd_all || younger(p, rd_ptr) || (p == rd_ptr && (rd_flush_self || !rd_keep)));
  endfunction

  // pointers of the held entries, oldest first
  logic [PTR_W-1:0] entry[DEPTH];
  always_comb
    for (int i = 0; i < DEPTH; i++) entry[i] = slot_ptrs[PTR_W*((int'(head)+i)%DEPTH)+:PTR_W];

  // No D1 lane passes an entry that is still held, and no block older than a written entry is
  // left before the queue, in the instruction buffer or predecode. D1's lanes are older than
  // every entry and are written in the same cycle, ahead of the entries.
  logic lanes_behind;
  logic older_left;
  logic older_second;
  logic push_behind;
  always_comb begin
    lanes_behind = 1'b1;
    older_left   = 1'b0;
    older_second = 1'b0;
    push_behind  = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (d1_valid[k] && i < count && !younger(entry[i], d1_ptr[PTR_W*k+:PTR_W]))
          lanes_behind = 1'b0;
      end
    end
    for (int r = 0; r < 3; r++) begin
      if (ibuf_valid[r] && younger(entry[0], ibuf_ptr[PTR_W*r+:PTR_W])) older_left = 1'b1;
      if (ibuf_valid[r] && younger(entry[1], ibuf_ptr[PTR_W*r+:PTR_W])) older_second = 1'b1;
    end
    if (pd_valid && younger(entry[0], pd_ptr)) older_left = 1'b1;
    if (hold_valid && younger(entry[0], hold_ptr)) older_left = 1'b1;
    if (pd_valid && younger(entry[1], pd_ptr)) older_second = 1'b1;
    if (hold_valid && younger(entry[1], hold_ptr)) older_second = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < count && !younger(push_ptr, entry[i])) push_behind = 1'b0;
    end
  end

  a_lanes_behind_queue :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_behind);
  a_nothing_older_at_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> !older_left && (!write_second || !older_second));
  a_second_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) write_second |-> write && count > 1);
  // a write carries every lane of D1 and every micro-op of each written entry
  a_write_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> $countones(queue_in_valid) ==
          $countones(d1_valid) + int'(write_second ? pair_uops : head_uops));
  // the write places entries by their counts, so a block holds exactly its first lanes
  a_push_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> int'(push_uops) <= UOPS && push_valid == ~({UOPS{1'b1}} << push_uops));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < DEPTH || write);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_behind && !dropped(push_ptr));
  // a block leaves the stage only with no window queued for predecode, so no block older than
  // an entry ever waits in the output queue
  a_push_with_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) push || pass |-> !outq_busy);
  a_pass_alone :
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> count == 0 && d1_valid == 0);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      write || pass |-> queue_count + $countones(queue_in_valid) <= `HF_UOPQ_DEPTH);

  // Fetch delivers the icache block behind the stage's block on pop_known, so the stage's
  // block must then leave unless it is dropped. The prediction of the block after it, which a
  // kept straddle needs, is written by F2 only once while the stage holds it.
  a_known_pop_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_pop_known && !fence_hold && !dropped(stage_ptr) |-> stage_pop);
  a_next_final_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && next_final |-> !(f2_valid && f2_ptr == next_ptr));

  // Micro-ops enter the queue in FTQ order. The newest block written is forgotten when a
  // redirect drops it, because older written blocks that survive are not tracked.
  logic last_valid;
  logic [PTR_W-1:0] last_ptr;
  logic order_ok;
  logic [PTR_W-1:0] newest;
  logic any_in;
  always_comb begin
    order_ok = 1'b1;
    any_in = 1'b0;
    newest = last_ptr;
    for (int j = 0; j < UOPS; j++) begin
      if (queue_in_valid[j]) begin
        logic [PTR_W-1:0] p;
        p = queue_in_uop[`HF_UOP_W*j+`HF_UOP_FTQ_LSB+:PTR_W];
        if ((last_valid || any_in) && younger(newest, p)) order_ok = 1'b0;
        newest = p;
        any_in = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || fence_hold || (rd_valid && rd_all)) begin
      last_valid <= 1'b0;
    end else if (any_in && !dropped(newest)) begin
      last_valid <= 1'b1;
      last_ptr <= newest;
    end else if (dropped(last_ptr)) begin
      last_valid <= 1'b0;
    end
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_hold |-> order_ok);

  int writes;
  int passes;
  int seconds;
  int behind_lanes;
  initial begin
    writes = 0;
    passes = 0;
    seconds = 0;
    behind_lanes = 0;
  end
  always @(posedge clk) begin
    if (rst_n) begin
      writes <= writes + int'(write) + int'(write_second);
      passes <= passes + int'(pass);
      seconds <= seconds + int'(write_second);
      behind_lanes <= behind_lanes + int'(write && d1_valid != 0);
    end
  end
  final begin
    $display(
        "hf_write_queue_checker %m: %0d blocks written from the write queue, %0d passed at once",
        writes, passes);
    $display("hf_write_queue_checker %m: %0d cycles with two blocks, %0d behind D1's lanes",
             seconds, behind_lanes);
  end

endmodule

bind hf_uopc hf_write_queue_checker u_write_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_all(rd_all),
    .rd_keep(rd_keep),
    .rd_flush_self(rd_flush_self),
    .rd_ptr(rd_ptr),
    .fence_hold(fence_hold),
    .push(g_write_queue.u_write_queue.push),
    .push_ptr(g_write_queue.u_write_queue.stage_ptr),
    .push_valid(g_write_queue.u_write_queue.stage_uop_valid),
    .push_uops(g_write_queue.u_write_queue.stage_count),
    .write(g_write_queue.u_write_queue.head_write),
    .write_second(g_write_queue.u_write_queue.second_write),
    .head_uops(g_write_queue.u_write_queue.head_count),
    .pair_uops(g_write_queue.u_write_queue.pair_count),
    .pass(g_write_queue.u_write_queue.pass),
    .count(g_write_queue.u_write_queue.count_reg),
    .head(g_write_queue.u_write_queue.head_reg),
    .slot_ptrs({
      g_write_queue.u_write_queue.ptr_reg[2],
      g_write_queue.u_write_queue.ptr_reg[1],
      g_write_queue.u_write_queue.ptr_reg[0]
    }),
    .outq_busy(outq_busy),
    .d1_valid(d1_valid_reg),
    .d1_ptr(d1_ptr_reg),
    .ibuf_valid(u_ibuf.valid_reg),
    .ibuf_ptr({u_ibuf.ptr_reg[2], u_ibuf.ptr_reg[1], u_ibuf.ptr_reg[0]}),
    .pd_valid(pd_valid),
    .pd_ptr(pd_ptr),
    .hold_valid(pdec_hold_valid),
    .hold_ptr(pdec_hold_ptr),
    .queue_in_valid(queue_in_valid),
    .queue_in_uop(queue_in_uop),
    .queue_count(queue_count),
    .stage_valid(u_deliver.valid_reg),
    .stage_ptr(u_deliver.ptr_reg),
    .stage_pop(uc_pop),
    .stage_pop_known(uc_pop_known),
    .next_final(u_deliver.next_valid_reg),
    .next_ptr(u_deliver.next_ptr),
    .f2_valid(f2_valid),
    .f2_ptr(f2_ptr)
);
