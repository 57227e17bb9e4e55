`include "hf_defs.vh"

module hf_uopc_write_queue #(
    parameter DEPTH = 3
) (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fence_hold,
    input wire stage_valid,
    input wire stage_pop,
    input wire [`HF_FTQ_PTR_W-1:0] stage_ptr,
    input wire [`HF_UC_BLOCK_UOPS-1:0] stage_uop_valid,
    input wire [`HF_UC_BLOCK_UOPS*`HF_UOP_W-1:0] stage_uop,
    input wire [`HF_UC_CNT_W-1:0] stage_count,
    input wire take_final,
    input wire [`HF_FTQ_PTR_W-1:0] take_ptr,
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input wire [`HF_DEC_W-1:0] d1_valid,
    input wire [3:0] d1_count,
    input wire ibuf_empty,
    input wire d0_valid,
    input wire [`HF_FTQ_PTR_W-1:0] d0_head_ptr,
    input wire [`HF_FTQ_PTR_W-1:0] d0_next_ptr,
    input wire pdec_busy,
    input wire pdec_hold_valid,
    input wire [`HF_FTQ_PTR_W-1:0] pdec_hold_ptr,
    input wire outq_busy,
    input wire [5:0] queue_count,
    output wire open,
    output wire take_open,
    output wire write,
    output wire write_live,
    output wire [`HF_UC_BLOCK_UOPS-1:0] write_valid,
    output wire [`HF_UC_BLOCK_UOPS*`HF_UOP_W-1:0] write_uop,
    output wire [`HF_UC_CNT_W-1:0] write_count,
    output wire second_live,
    output wire [`HF_UC_CNT_W-1:0] second_count,
    output wire issue_allow,
    output wire d0_head_allow,
    output wire d0_next_allow
);

  localparam UOPS = `HF_UC_BLOCK_UOPS;
  localparam UOP_W = `HF_UOP_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam CNT_W = `HF_UC_CNT_W;
  localparam QUEUE_DEPTH = `HF_UOPQ_DEPTH;
  localparam LANES = `HF_DEC_W;
  localparam SLOT_W = $clog2(DEPTH);
  localparam NUM_W = $clog2(DEPTH + 1);
  localparam [NUM_W-1:0] FULL = DEPTH;
  localparam [NUM_W-1:0] TWO = 2;

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  function [SLOT_W-1:0] slot_after;
    input [SLOT_W-1:0] slot;
    begin
      slot_after = slot == DEPTH - 1 ? {SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  function [SLOT_W-1:0] slot_plus;
    input [SLOT_W-1:0] slot;
    input [NUM_W-1:0] steps;
    integer i;
    begin
      slot_plus = slot;
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (i < steps) begin
          slot_plus = slot_after(slot_plus);
        end
      end
    end
  endfunction

  // entries in delivery order from the head
  reg [SLOT_W-1:0] head_reg;
  reg [NUM_W-1:0] count_reg;
  reg [PTR_W-1:0] ptr_reg[0:DEPTH-1];
  reg [UOPS-1:0] valid_reg[0:DEPTH-1];
  reg [UOPS*UOP_W-1:0] uop_reg[0:DEPTH-1];
  reg [CNT_W-1:0] count_uops_reg[0:DEPTH-1];

  wire [SLOT_W-1:0] second = slot_after(head_reg);
  wire [SLOT_W-1:0] third = slot_after(second);
  wire [PTR_W-1:0] head_ptr = ptr_reg[head_reg];
  wire [PTR_W-1:0] second_ptr = ptr_reg[second];
  wire [PTR_W-1:0] third_ptr = ptr_reg[third];
  wire [CNT_W-1:0] head_count = count_uops_reg[head_reg];
  assign second_count = count_uops_reg[second];
  wire held_one = count_reg != {NUM_W{1'b0}};
  wire held_two = count_reg > {{(NUM_W - 1) {1'b0}}, 1'b1};
  wire held_three = count_reg > TWO;
  wire [SLOT_W-1:0] tail = slot_plus(head_reg, count_reg);

  // A block that finds the decoders and the queue empty is written at once.
  wire lanes_busy = |d1_valid;
  wire decode_empty = !lanes_busy && ibuf_empty && !pdec_busy && !outq_busy;
  wire pass_open = !held_one && decode_empty && queue_count <= QUEUE_DEPTH - UOPS;
  wire pass = stage_pop && pass_open;
  wire push = stage_pop && !pass_open;

  // Every block in the decode path and in the queue is older than the block in the delivery
  // stage. An entry is written once no older block is left before the decoders but D1's lanes,
  // which are written with it: the head block of D0 is younger, and, with no block in D0, the
  // predecode hold holds none older. An older block never waits in the fetch output queue,
  // because the stage lets no block leave while that queue holds one.
  function older_left;
    input [PTR_W-1:0] ptr;
    begin
      older_left = d0_valid ? younger(ptr, d0_head_ptr) :
          pdec_hold_valid && !younger(pdec_hold_ptr, ptr);
    end
  endfunction

  // D1's lanes go first in the queue write, then the head, then the second entry, each whole.
  wire [4:0] head_lanes = {1'b0, d1_count} + {{(5 - CNT_W) {1'b0}}, head_count};
  wire [4:0] both_lanes = head_lanes + {{(5 - CNT_W) {1'b0}}, second_count};
  wire [6:0] head_room = {1'b0, queue_count} + {2'b0, head_lanes};
  wire [6:0] both_room = {1'b0, queue_count} + {2'b0, both_lanes};
  wire head_older = older_left(head_ptr);
  wire second_older = older_left(second_ptr);
  wire head_write = held_one && !fence_hold && !head_older && head_lanes <= UOPS &&
      head_room <= QUEUE_DEPTH;
  wire second_write = head_write && held_two && !second_older && both_lanes <= UOPS &&
      both_room <= QUEUE_DEPTH;

  // The stage's block leaves into a free entry, also into one that a write frees in the cycle.
  // A full queue is no reason of the stage's wait flag, which comes from flops.
  assign open = count_reg != FULL || head_write;

  // entries shifted behind D1's lanes, from flops only
  wire [UOPS-1:0] head_valid = valid_reg[head_reg];
  wire [UOPS*UOP_W-1:0] head_uop = uop_reg[head_reg];
  wire [UOPS-1:0] second_valid = valid_reg[second];
  wire [UOPS*UOP_W-1:0] second_uop = uop_reg[second];
  reg [UOPS-1:0] merge_valid;
  reg [UOPS*UOP_W-1:0] merge_uop;

  always @* begin : merge
    integer lane;
    integer from;
    merge_valid = {UOPS{1'b0}};
    merge_uop   = {(UOPS * UOP_W) {1'b0}};
    for (lane = 0; lane < UOPS; lane = lane + 1) begin
      for (from = 0; from <= lane; from = from + 1) begin
        if (lane - from == {28'd0, d1_count}) begin
          merge_valid[lane] = head_valid[from];
          merge_uop[UOP_W*lane+:UOP_W] = head_uop[UOP_W*from+:UOP_W];
        end
      end
      for (from = 0; from <= lane; from = from + 1) begin
        if (second_write && lane - from == {27'd0, head_lanes}) begin
          merge_valid[lane] = second_valid[from];
          merge_uop[UOP_W*lane+:UOP_W] = second_uop[UOP_W*from+:UOP_W];
        end
      end
    end
  end

  assign write = head_write || pass;
  assign write_live = (head_write && !dropped(head_ptr)) || pass;
  assign write_valid = head_write ? merge_valid : stage_uop_valid;
  assign write_uop = head_write ? merge_uop : stage_uop;
  assign write_count = head_write ? head_count : stage_count;
  assign second_live = second_write && !dropped(second_ptr);

  // D1's lanes are written with the entries, and D0's group reaches the queue behind them
  wire [6:0] written_room = second_write ? both_room : head_write ? head_room :
      {1'b0, queue_count} + {3'd0, d1_count};
  assign issue_allow = written_room <= QUEUE_DEPTH - LANES;

  // D0 issues no block younger than an entry that stays unwritten after this cycle
  wire gate_valid = second_write ? held_three : head_write ? held_two : held_one;
  wire [PTR_W-1:0] gate_ptr = second_write ? third_ptr : head_write ? second_ptr : head_ptr;

  assign d0_head_allow = !gate_valid || younger(gate_ptr, d0_head_ptr);
  assign d0_next_allow = !gate_valid || younger(gate_ptr, d0_next_ptr);

  // The block handed over to the stage in this cycle will find its final prediction and a
  // free entry in its first stage cycle, as far as registers tell. Fetch holds the icache
  // block behind it in IF1 otherwise.
  wire [NUM_W:0] filled = {1'b0, count_reg} + {{NUM_W{1'b0}}, stage_valid};
  assign take_open = (take_final || f2_ptr == take_ptr) && filled < DEPTH;

  // A redirect drops a suffix of the entries, so the survivors are counted from the head.
  // The block pushed in a cycle is younger than every entry and is never pushed with a drop.
  reg [DEPTH-1:0] alive;
  reg [NUM_W-1:0] kept;

  always @* begin : survivors
    integer i;
    reg [SLOT_W-1:0] slot;
    kept = {NUM_W{1'b0}};
    slot = head_reg;
    for (i = 0; i < DEPTH; i = i + 1) begin
      alive[i] = i < count_reg && !dropped(ptr_reg[slot]);
      kept = kept + {{(NUM_W - 1) {1'b0}}, alive[i]};
      slot = slot_after(slot);
    end
  end

  wire head_leaves = head_write && alive[0];
  wire second_leaves = second_write && alive[1];
  wire [NUM_W-1:0] left = kept - {{(NUM_W - 1) {1'b0}}, head_leaves} -
      {{(NUM_W - 1) {1'b0}}, second_leaves};

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      head_reg  <= {SLOT_W{1'b0}};
      count_reg <= {NUM_W{1'b0}};
    end else begin
      head_reg  <= second_leaves ? third : head_leaves ? second : head_reg;
      count_reg <= left + {{(NUM_W - 1) {1'b0}}, push};
    end
  end

  // The free entry at the tail follows the stage's block while the stage holds one, so the
  // late pop only steps the count. No entry moves.
  wire tail_load = stage_valid && open;

  always @(posedge clk) begin
    if (tail_load) begin
      ptr_reg[tail] <= stage_ptr;
      valid_reg[tail] <= stage_uop_valid;
      uop_reg[tail] <= stage_uop;
      count_uops_reg[tail] <= stage_count;
    end
  end

endmodule
