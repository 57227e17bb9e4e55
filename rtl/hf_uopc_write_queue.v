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
    input wire ibuf_empty,
    input wire ibuf_one,
    input wire [`HF_FTQ_PTR_W-1:0] ibuf_head_ptr,
    input wire [`HF_FTQ_PTR_W-1:0] ibuf_next_ptr,
    input wire pd_valid,
    input wire [`HF_FTQ_PTR_W-1:0] pd_ptr,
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
    output wire [`HF_UC_CNT_W-1:0] pair_count,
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
  localparam PAIR_W = $clog2(2 * UOPS + 1);
  localparam SPAN = UOPS + 1;
  localparam ROOM_SPAN = LANES + SPAN;
  localparam [NUM_W-1:0] ONE = 1;
  localparam [NUM_W-1:0] TWO = 2;
  localparam [NUM_W-1:0] THREE = 3;
  localparam [NUM_W-1:0] FULL = DEPTH;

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
  wire held_one = count_reg >= ONE;
  wire held_two = count_reg >= TWO;
  wire held_three = count_reg >= THREE;
  wire [SLOT_W-1:0] tail = slot_plus(head_reg, count_reg);

  // A block that finds the decoders and the queue empty is written at once.
  wire lanes_busy = |d1_valid;
  wire decode_empty = !lanes_busy && ibuf_empty && !pdec_busy && !outq_busy;
  wire pass_open = !held_one && decode_empty && queue_count <= QUEUE_DEPTH - UOPS;
  wire pass = stage_pop && pass_open;
  wire push = stage_pop && !pass_open;

  // D0's head and next block, where predecode's record follows the entries of the
  // instruction buffer. Each age is compared with both and picked after the compare.
  wire d0_valid = !ibuf_empty || pd_valid;

  function behind_d0;
    input [PTR_W-1:0] ptr;
    begin
      behind_d0 = ibuf_empty ? younger(ptr, pd_ptr) : younger(ptr, ibuf_head_ptr);
    end
  endfunction

  function behind_d0_next;
    input [PTR_W-1:0] ptr;
    begin
      behind_d0_next = ibuf_one ? younger(ptr, pd_ptr) : younger(ptr, ibuf_next_ptr);
    end
  endfunction

  // Every block in the decode path and in the queue is older than the block in the delivery
  // stage. An entry is written once every older block has left the decoders or sits in D1,
  // whose lanes go first in the same write. With a block in D0 its head decides, otherwise
  // predecode's hold. An older block never waits in the fetch output queue, because the stage
  // lets no block leave while that queue holds one.
  wire head_behind_d0 = behind_d0(head_ptr);
  wire second_behind_d0 = behind_d0(second_ptr);
  wire third_behind_d0 = behind_d0(third_ptr);
  wire head_behind_hold = !younger(pdec_hold_ptr, head_ptr);
  wire second_behind_hold = !younger(pdec_hold_ptr, second_ptr);
  wire head_older = d0_valid ? head_behind_d0 : pdec_hold_valid && head_behind_hold;
  wire second_older = d0_valid ? second_behind_d0 : pdec_hold_valid && second_behind_hold;

  // Lane and room limits are tested on thermometer codes, in which bit i is set when the number
  // is above i. Such codes add without a carry, and every sum past the eight lanes of a write
  // has the same code.
  function [SPAN-1:0] above;
    input [CNT_W-1:0] number;
    begin
      above = ~({SPAN{1'b1}} << number);
    end
  endfunction

  function [SPAN-1:0] sum_above;
    input [SPAN-1:0] first;
    input [SPAN-1:0] other;
    integer i;
    integer j;
    begin
      sum_above = first | other;
      for (i = 1; i < SPAN; i = i + 1) begin
        for (j = 0; j < i; j = j + 1) begin
          sum_above[i] = sum_above[i] | (first[j] & other[i-1-j]);
        end
      end
    end
  endfunction

  // A sum fits when the queue has that many entries free beyond a base, and bit i of free is
  // set when the base plus i entries are free.
  function fits_free;
    input [SPAN-1:0] taken;
    input [SPAN-1:0] free;
    integer i;
    begin
      fits_free = free[0];
      for (i = 0; i < SPAN - 1; i = i + 1) begin
        if (taken[i] && !free[i+1]) begin
          fits_free = 1'b0;
        end
      end
    end
  endfunction

  // free entries of the micro-op queue
  wire [ROOM_SPAN-1:0] queue_free;

  genvar room;
  generate
    for (room = 0; room < ROOM_SPAN; room = room + 1) begin : g_room
      assign queue_free[room] = queue_count <= QUEUE_DEPTH - room;
    end
  endgenerate

  // D1's lanes are a prefix, so their valid bits are the thermometer code of their number.
  wire [SPAN-1:0] d1_above = {{(SPAN - LANES) {1'b0}}, d1_valid};
  wire [LANES:0] d1_size = {d1_above[LANES-1:0], 1'b1} & ~d1_above[LANES:0];
  wire group_fits = fits_free(d1_above, queue_free[LANES+:SPAN]);

  // Each slot is tested as the head, with the slot after it as the second entry, and the head
  // slot selects the results.
  wire [DEPTH-1:0] slot_head_fits;
  wire [DEPTH-1:0] slot_pair_fits;
  wire [DEPTH-1:0] slot_group_head;
  wire [DEPTH-1:0] slot_group_pair;
  wire [PAIR_W-1:0] slot_pair_uops[0:DEPTH-1];

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire [CNT_W-1:0] own_uops = count_uops_reg[entry];
      wire [CNT_W-1:0] next_uops = count_uops_reg[(entry+1)%DEPTH];

      wire [SPAN-1:0] own_above = above(own_uops);
      wire [SPAN-1:0] pair_above = sum_above(own_above, above(next_uops));
      wire [SPAN-1:0] head_lanes = sum_above(d1_above, own_above);
      wire [SPAN-1:0] pair_lanes = sum_above(d1_above, pair_above);
      wire head_room = fits_free(head_lanes, queue_free[0+:SPAN]);
      wire pair_room = fits_free(pair_lanes, queue_free[0+:SPAN]);

      assign slot_head_fits[entry] = !head_lanes[UOPS] && head_room;
      assign slot_pair_fits[entry] = !pair_lanes[UOPS] && pair_room;
      assign slot_group_head[entry] = fits_free(head_lanes, queue_free[LANES+:SPAN]);
      assign slot_group_pair[entry] = fits_free(pair_lanes, queue_free[LANES+:SPAN]);
      assign slot_pair_uops[entry] = {{(PAIR_W - CNT_W) {1'b0}}, own_uops} +
          {{(PAIR_W - CNT_W) {1'b0}}, next_uops};
    end
  endgenerate

  wire head_write = held_one && !fence_hold && !head_older && slot_head_fits[head_reg];
  wire second_write = head_write && held_two && !second_older && slot_pair_fits[head_reg];

  // The stage's block leaves into a free entry, also into one that a write frees in the cycle.
  // A full queue is no reason of the stage's wait flag, which comes from flops.
  assign open = count_reg != FULL || head_write;

  // second entry behind the head's lanes
  wire [UOPS-1:0] head_valid = valid_reg[head_reg];
  wire [UOPS*UOP_W-1:0] head_uop = uop_reg[head_reg];
  wire [UOPS-1:0] second_valid = valid_reg[second];
  wire [UOPS*UOP_W-1:0] second_uop = uop_reg[second];
  wire [SPAN-1:0] head_above = above(head_count);
  wire [UOPS-1:0] head_covers = head_above[UOPS-1:0];
  wire [UOPS:0] head_size = {head_covers, 1'b1} & ~head_above;

  reg [UOPS-1:0] behind_valid;
  reg [UOPS*UOP_W-1:0] pair_uop;

  always @* begin : place_second
    integer lane;
    integer from;
    behind_valid = {UOPS{1'b0}};
    for (lane = 0; lane < UOPS; lane = lane + 1) begin
      pair_uop[UOP_W*lane+:UOP_W] = {UOP_W{head_covers[lane]}} & head_uop[UOP_W*lane+:UOP_W];
      for (from = 0; from <= lane; from = from + 1) begin
        behind_valid[lane] = behind_valid[lane] | (head_size[lane-from] & second_valid[from]);
        pair_uop[UOP_W*lane+:UOP_W] = pair_uop[UOP_W*lane+:UOP_W] |
            ({UOP_W{head_size[lane-from]}} & second_uop[UOP_W*from+:UOP_W]);
      end
    end
  end

  // both entries behind D1's lanes
  reg [UOPS-1:0] merge_head_valid;
  reg [UOPS-1:0] merge_second_valid;
  reg [UOPS*UOP_W-1:0] merge_uop;

  always @* begin : place_pair
    integer lane;
    integer from;
    merge_head_valid = {UOPS{1'b0}};
    merge_second_valid = {UOPS{1'b0}};
    merge_uop = {(UOPS * UOP_W) {1'b0}};
    for (lane = 0; lane < UOPS; lane = lane + 1) begin
      for (from = 0; from <= lane; from = from + 1) begin
        if (lane - from <= LANES) begin
          merge_head_valid[lane] = merge_head_valid[lane] | (d1_size[lane-from] & head_valid[from]);
          merge_second_valid[lane] = merge_second_valid[lane] |
              (d1_size[lane-from] & behind_valid[from]);
          merge_uop[UOP_W*lane+:UOP_W] = merge_uop[UOP_W*lane+:UOP_W] |
              ({UOP_W{d1_size[lane-from]}} & pair_uop[UOP_W*from+:UOP_W]);
        end
      end
    end
  end

  // The stage's block is written only with no entry held, so the held count selects the data,
  // and the write decisions reach only the valid bits.
  wire [UOPS-1:0] merge_valid = merge_head_valid | (merge_second_valid & {UOPS{second_write}});

  assign write = head_write || pass;
  assign write_live = (head_write && !dropped(head_ptr)) || pass;
  assign write_valid = held_one ? merge_valid : stage_uop_valid;
  assign write_uop = held_one ? merge_uop : stage_uop;
  assign write_count = held_one ? head_count : stage_count;
  assign second_live = second_write && !dropped(second_ptr);
  assign pair_count = slot_pair_uops[head_reg][CNT_W-1:0];

  assign issue_allow = second_write ? slot_group_pair[head_reg] :
      head_write ? slot_group_head[head_reg] : group_fits;

  // D0 issues no block younger than an entry that stays unwritten after this cycle
  wire head_gate = !held_one || head_behind_d0;
  wire second_gate = !held_two || second_behind_d0;
  wire third_gate = !held_three || third_behind_d0;
  wire head_gate_next = !held_one || behind_d0_next(head_ptr);
  wire second_gate_next = !held_two || behind_d0_next(second_ptr);
  wire third_gate_next = !held_three || behind_d0_next(third_ptr);

  assign d0_head_allow = second_write ? third_gate : head_write ? second_gate : head_gate;
  assign d0_next_allow = second_write ? third_gate_next : head_write ? second_gate_next :
      head_gate_next;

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
