`include "hf_defs.vh"

module hf_uopc_ibuf (
    input wire clk,
    input wire rst_n,
    input wire pd_valid,
    output wire pd_ready,
    input wire [`HF_FTQ_PTR_W-1:0] pd_ptr,
    input wire [`HF_VA_W-1:0] pd_pc,
    input wire [`HF_PARCELS-1:0] pd_start,
    input wire [`HF_PARCELS*`HF_OFF_W-1:0] pd_rank,
    input wire [`HF_PARCELS*`HF_INSN_W-1:0] pd_insn,
    input wire [`HF_PARCELS-1:0] pd_fault,
    input wire [`HF_PARCELS*`HF_XC_W-1:0] pd_cause,
    input wire [`HF_PARCELS-1:0] pd_tval_next,
    input wire pd_straddle_taken,
    input wire [`HF_OFF_W-1:0] pd_end,
    input wire pd_taken,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fence_hold,
    input wire issue_allow,
    input wire head_allow,
    input wire next_allow,
    output wire held_one,
    output wire [`HF_FTQ_PTR_W-1:0] held_head_ptr,
    output wire [`HF_FTQ_PTR_W-1:0] held_next_ptr,
    output reg [`HF_DEC_W-1:0] d1_valid_reg,
    output reg [`HF_DEC_W*`HF_INSN_W-1:0] d1_insn_reg,
    output reg [`HF_DEC_W*`HF_VA_W-1:0] d1_pc_reg,
    output reg [`HF_DEC_W*`HF_FTQ_PTR_W-1:0] d1_ptr_reg,
    output reg [`HF_DEC_W-1:0] d1_fault_reg,
    output reg [`HF_DEC_W*`HF_XC_W-1:0] d1_cause_reg,
    output reg [`HF_DEC_W-1:0] d1_tval_next_reg,
    output reg [`HF_DEC_W-1:0] d1_pred_taken_reg,
    output reg [`HF_DEC_W-1:0] d1_last_reg,
    output reg [`HF_DEC_W*`HF_OFF_W-1:0] d1_start_reg,
    output wire empty
);

  localparam DEPTH = 3;
  localparam SLOT_W = 2;
  localparam CNT_W = 2;
  localparam LANES = `HF_DEC_W;
  localparam PARCELS = `HF_PARCELS;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam WIN_W = `HF_WIN_OFF_W;
  localparam BASE_W = VA_W - WIN_W;
  localparam OFF_W = `HF_OFF_W;
  localparam INSN_W = `HF_INSN_W;
  localparam XC_W = `HF_XC_W;
  localparam LAST = PARCELS - 1;
  localparam RANK_W = OFF_W;
  localparam NUM_W = OFF_W + 1;

  wire unused_pd_offset = pd_pc[0];

  `include "hf_ftq_ptr.vh"

  // parcels at or before the end
  function [PARCELS-1:0] up_to;
    input [OFF_W-1:0] last;
    integer b;
    begin
      up_to = {PARCELS{1'b0}};
      for (b = 0; b < PARCELS; b = b + 1) begin
        up_to[b] = b[OFF_W-1:0] <= last;
      end
    end
  endfunction

  // entry index modulo the depth of three; the sum is at most five, and subtracting
  // three leaves the same two low bits as adding one
  function [SLOT_W-1:0] slot_after;
    input [SLOT_W-1:0] slot;
    input [SLOT_W:0] steps;
    reg [SLOT_W:0] sum;
    begin
      sum = {1'b0, slot} + steps;
      slot_after = sum >= DEPTH ? sum[SLOT_W-1:0] + 1'b1 : sum[SLOT_W-1:0];
    end
  endfunction

  // the late redirect valid enters after the pointer compare
  function drop_by;
    input older_than_named;
    input same_as_named;
    begin
      drop_by = rd_valid && (rd_all || older_than_named ||
                             (same_as_named && (rd_flush_self || !rd_keep)));
    end
  endfunction

  // Block entries, contiguous from the head. The record register of predecode counts as
  // the block after the youngest entry, so the two hold four blocks.
  reg [SLOT_W-1:0] head_reg;
  reg [DEPTH-1:0] valid_reg;
  reg [PTR_W-1:0] ptr_reg[0:DEPTH-1];
  reg [BASE_W-1:0] base_reg[0:DEPTH-1];
  reg [OFF_W-1:0] start_reg[0:DEPTH-1];
  reg [PARCELS-1:0] rem_reg[0:DEPTH-1];
  reg [PARCELS*RANK_W-1:0] rank_reg[0:DEPTH-1];
  reg [NUM_W-1:0] total_reg[0:DEPTH-1];
  reg [NUM_W-1:0] issued_reg[0:DEPTH-1];
  reg [PARCELS*INSN_W-1:0] insn_reg[0:DEPTH-1];
  reg [PARCELS-1:0] fault_reg[0:DEPTH-1];
  reg [XC_W-1:0] cause_reg[0:DEPTH-1];
  reg [DEPTH-1:0] tval_reg;
  reg [OFF_W-1:0] end_reg[0:DEPTH-1];
  reg [DEPTH-1:0] taken_reg;
  reg [DEPTH-1:0] straddle_taken_reg;

  wire [CNT_W-1:0] count = {1'b0, valid_reg[0]} + {1'b0, valid_reg[1]} + {1'b0, valid_reg[2]};
  wire none_held = !(|valid_reg);
  wire one_held = count == 2'd1;

  // the outputs leave flops of their own, away from the fan-out of the valid bits and the
  // head, which is kept one-hot for them
  reg ready_reg;
  reg empty_reg;
  reg one_reg;
  reg [DEPTH-1:0] head_hot_reg;

  assign pd_ready = ready_reg;
  assign empty = empty_reg;

  wire write = pd_valid && pd_ready && !fence_hold;
  wire [SLOT_W-1:0] tail = slot_after(head_reg, {1'b0, count});

  // Predecode passes the rank of every parcel among the block's instruction starts, and
  // the count up to the final end follows from the rank at the end.
  wire [PARCELS*RANK_W-1:0] in_rank = pd_rank;
  wire [RANK_W-1:0] end_rank = pd_rank[RANK_W*pd_end+:RANK_W];
  wire [NUM_W-1:0] in_total = {1'b0, end_rank} + {{NUM_W - 1{1'b0}}, pd_start[pd_end]};
  wire [PARCELS-1:0] in_elig = pd_start & up_to(pd_end);

  reg [XC_W-1:0] in_cause;

  always @* begin : cause_merge
    integer p;
    in_cause = {XC_W{1'b0}};
    for (p = 0; p < PARCELS; p = p + 1) begin
      if (pd_fault[p]) begin
        in_cause = in_cause | pd_cause[XC_W*p+:XC_W];
      end
    end
  end

  wire in_tval = |(pd_tval_next & pd_fault);

  // head and next block: the record when no entry is valid, the record after one entry
  wire [SLOT_W-1:0] head_slot = head_reg;
  wire [SLOT_W-1:0] next_slot = slot_after(head_reg, 3'd1);
  wire head_in = none_held;
  wire next_in = one_held;

  wire head_present = head_in ? pd_valid : 1'b1;
  wire next_ready = next_in ? pd_valid : !none_held && !one_held;

  wire [PTR_W-1:0] head_ptr = head_in ? pd_ptr : held_head_ptr;
  wire [PTR_W-1:0] next_ptr = next_in ? pd_ptr : held_next_ptr;
  wire [BASE_W-1:0] head_base = head_in ? pd_pc[VA_W-1:WIN_W] : base_reg[head_slot];
  wire [BASE_W-1:0] next_base = next_in ? pd_pc[VA_W-1:WIN_W] : base_reg[next_slot];
  wire [OFF_W-1:0] head_start = head_in ? pd_pc[OFF_W:1] : start_reg[head_slot];
  wire [OFF_W-1:0] next_start = next_in ? pd_pc[OFF_W:1] : start_reg[next_slot];
  wire [PARCELS-1:0] head_rem = head_in ? in_elig : rem_reg[head_slot];
  wire [PARCELS-1:0] next_rem = next_in ? in_elig : rem_reg[next_slot];
  wire [PARCELS*RANK_W-1:0] head_ranks = head_in ? in_rank : rank_reg[head_slot];
  wire [PARCELS*RANK_W-1:0] next_ranks = next_in ? in_rank : rank_reg[next_slot];
  wire [NUM_W-1:0] head_total = head_in ? in_total : total_reg[head_slot];
  wire [NUM_W-1:0] next_total = next_in ? in_total : total_reg[next_slot];
  wire [NUM_W-1:0] head_issued = head_in ? {NUM_W{1'b0}} : issued_reg[head_slot];
  wire [NUM_W-1:0] next_issued = next_in ? {NUM_W{1'b0}} : issued_reg[next_slot];
  wire [PARCELS*INSN_W-1:0] head_insn = head_in ? pd_insn : insn_reg[head_slot];
  wire [PARCELS*INSN_W-1:0] next_insn = next_in ? pd_insn : insn_reg[next_slot];
  wire [PARCELS-1:0] head_fault = head_in ? pd_fault : fault_reg[head_slot];
  wire [PARCELS-1:0] next_fault = next_in ? pd_fault : fault_reg[next_slot];
  wire [XC_W-1:0] head_cause = head_in ? in_cause : cause_reg[head_slot];
  wire [XC_W-1:0] next_cause = next_in ? in_cause : cause_reg[next_slot];
  wire head_tval = head_in ? in_tval : tval_reg[head_slot];
  wire next_tval = next_in ? in_tval : tval_reg[next_slot];
  wire [OFF_W-1:0] head_end = head_in ? pd_end : end_reg[head_slot];
  wire [OFF_W-1:0] next_end = next_in ? pd_end : end_reg[next_slot];
  wire head_taken = head_in ? pd_taken : taken_reg[head_slot];
  wire next_taken = next_in ? pd_taken : taken_reg[next_slot];
  wire head_straddle = head_in ? pd_straddle_taken : straddle_taken_reg[head_slot];
  wire next_straddle = next_in ? pd_straddle_taken : straddle_taken_reg[next_slot];

  wire [NUM_W-1:0] head_count = head_present ? head_total - head_issued : 0;
  wire head_fits = head_present && head_count <= LANES;
  wire next_open = head_fits && next_ready;
  wire [NUM_W-1:0] next_count = next_total - next_issued;
  wire [NUM_W-1:0] next_room = LANES - head_count;
  wire next_fits = next_open && next_count <= next_room;

  // The queue credit, the fence and a redirect that keeps the head block gate the lanes
  // and the updates last, off the selection path. The held block issues a cycle later,
  // as it did when its end came from the FTQ, because issuing it in the redirect cycle
  // changed the icache miss pattern of fetch for the worse.
  wire head_same = rd_ptr == head_ptr;
  wire next_same = rd_ptr == next_ptr;
  wire head_named = rd_valid && !rd_all && rd_keep && !rd_flush_self && head_present && head_same;
  wire issue_open = !fence_hold && issue_allow;
  wire go = issue_open && !head_named;

  // A block is issued only when the write queue of the delivery stage holds no older
  // block. The next block is younger than the head, so it is allowed only with it.
  wire head_go = go && head_allow;
  wire next_go = head_go && next_allow;
  wire head_ready = head_go && head_present;
  wire head_done = head_go && head_fits;
  wire next_done = next_go && next_fits;
  wire next_joins = head_done && next_go && next_ready;

  // D0's blocks as held here, without the record, so that these outputs leave flops
  reg [PTR_W-1:0] hot_head_ptr;
  reg [PTR_W-1:0] hot_next_ptr;

  always @* begin : held_select
    integer r;
    hot_head_ptr = {PTR_W{1'b0}};
    hot_next_ptr = {PTR_W{1'b0}};
    for (r = 0; r < DEPTH; r = r + 1) begin
      hot_head_ptr = hot_head_ptr | ({PTR_W{head_hot_reg[r]}} & ptr_reg[r]);
      hot_next_ptr = hot_next_ptr | ({PTR_W{head_hot_reg[r]}} & ptr_reg[(r+1)%DEPTH]);
    end
  end

  assign held_one = one_reg;
  assign held_head_ptr = hot_head_ptr;
  assign held_next_ptr = hot_next_ptr;

  // rank of each remaining parcel within what is left of its block
  reg [RANK_W-1:0] head_pos[0:PARCELS-1];
  reg [NUM_W-1:0] next_pos[0:PARCELS-1];
  reg [PARCELS-1:0] head_issue;
  reg [PARCELS-1:0] next_issue;
  reg [PARCELS-1:0] head_exit;
  reg [PARCELS-1:0] next_exit;

  always @* begin : position_scan
    integer p;
    for (p = 0; p < PARCELS; p = p + 1) begin
      head_pos[p] = head_ranks[RANK_W*p+:RANK_W] - head_issued[RANK_W-1:0];
      next_pos[p] = {1'b0, next_ranks[RANK_W*p+:RANK_W]} - next_issued + head_count;
      head_issue[p] = head_present && head_rem[p] && {1'b0, head_pos[p]} < LANES;
      next_issue[p] = next_open && next_rem[p] && next_pos[p] < LANES;
      head_exit[p] = head_taken && !head_fault[p] &&
          {1'b0, p[OFF_W-1:0]} + {{OFF_W{1'b0}}, head_insn[INSN_W*p+:2] == 2'b11} == {1'b0, head_end};
      next_exit[p] = next_taken && !next_fault[p] &&
          {1'b0, p[OFF_W-1:0]} + {{OFF_W{1'b0}}, next_insn[INSN_W*p+:2] == 2'b11} == {1'b0, next_end};
    end

    // a 32-bit instruction at the last parcel is also the exit that the next block predicts
    head_exit[LAST] = head_exit[LAST] || (head_straddle && !head_fault[LAST] &&
        head_insn[INSN_W*LAST+:2] == 2'b11);
    next_exit[LAST] = next_exit[LAST] || (next_straddle && !next_fault[LAST] &&
        next_insn[INSN_W*LAST+:2] == 2'b11);
  end

  // lane mux, one-hot by position
  reg [LANES-1:0] lane_valid;
  reg [LANES-1:0] lane_head;
  reg [LANES-1:0] lane_next;
  reg [LANES*INSN_W-1:0] lane_insn;
  reg [LANES*VA_W-1:0] lane_pc;
  reg [LANES*PTR_W-1:0] lane_ptr;
  reg [LANES-1:0] lane_fault;
  reg [LANES*XC_W-1:0] lane_cause;
  reg [LANES-1:0] lane_tval_next;
  reg [LANES-1:0] lane_pred_taken;
  reg [LANES-1:0] lane_last;
  reg [LANES*OFF_W-1:0] lane_start;
  reg [OFF_W-1:0] lane_offset;
  reg head_pick;
  reg next_pick;

  always @* begin : lane_select
    integer p;
    integer k;
    lane_valid = {LANES{1'b0}};
    lane_head = {LANES{1'b0}};
    lane_next = {LANES{1'b0}};
    lane_insn = {LANES * INSN_W{1'b0}};
    lane_pc = {LANES * VA_W{1'b0}};
    lane_ptr = {LANES * PTR_W{1'b0}};
    lane_fault = {LANES{1'b0}};
    lane_cause = {LANES * XC_W{1'b0}};
    lane_tval_next = {LANES{1'b0}};
    lane_pred_taken = {LANES{1'b0}};
    lane_last = {LANES{1'b0}};
    lane_start = {LANES * OFF_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      lane_offset = {OFF_W{1'b0}};
      for (p = 0; p < PARCELS; p = p + 1) begin
        head_pick = head_issue[p] && head_pos[p] == k[RANK_W-1:0];
        next_pick = next_issue[p] && next_pos[p] == k[NUM_W-1:0];
        if (head_pick) begin
          lane_head[k] = 1'b1;
        end
        if (next_pick) begin
          lane_next[k] = 1'b1;
        end
        if (head_pick || next_pick) begin
          lane_offset = lane_offset | p[OFF_W-1:0];
        end
        lane_insn[INSN_W*k+:INSN_W] = lane_insn[INSN_W*k+:INSN_W] |
            ({INSN_W{head_pick}} & head_insn[INSN_W*p+:INSN_W]) |
            ({INSN_W{next_pick}} & next_insn[INSN_W*p+:INSN_W]);
        lane_fault[k] = lane_fault[k] | (head_pick && head_fault[p]) | (next_pick && next_fault[p]);
        lane_pred_taken[k] = lane_pred_taken[k] | (head_pick && head_exit[p]) |
            (next_pick && next_exit[p]);
      end
      lane_valid[k] = lane_head[k] || lane_next[k];
      lane_pc[VA_W*k+:VA_W] = {lane_next[k] ? next_base : head_base, lane_offset, 1'b0};
      lane_ptr[PTR_W*k+:PTR_W] = lane_next[k] ? next_ptr : head_ptr;
      lane_cause[XC_W*k+:XC_W] = lane_next[k] ? next_cause : head_cause;
      lane_tval_next[k] = lane_next[k] ? next_tval : head_tval;
      lane_start[OFF_W*k+:OFF_W] = lane_next[k] ? next_start : head_start;
      lane_last[k] = (head_fits && k[NUM_W-1:0] + 1'b1 == head_count) ||
          (next_fits && k[NUM_W-1:0] + 1'b1 == head_count + next_count);
    end
  end

  // What is left of the head and next blocks after this cycle's issue. The record, as
  // either, is written with what is left of it, and is not written when nothing is.
  wire [PARCELS-1:0] head_rem_left = head_ready ? head_rem & ~head_issue : head_rem;
  wire [NUM_W-1:0] head_issued_left = head_ready ? head_issued + LANES[NUM_W-1:0] : head_issued;
  wire [PARCELS-1:0] next_rem_left = next_joins ? next_rem & ~next_issue : next_rem;
  wire [NUM_W-1:0] next_issued_left = next_joins ? next_issued + next_room : next_issued;
  wire [PARCELS-1:0] in_rem_left = head_in ? head_rem_left : next_in ? next_rem_left : in_elig;
  wire [NUM_W-1:0] in_issued_left = head_in ? head_issued_left : next_in ? next_issued_left :
      {NUM_W{1'b0}};
  wire in_done = (head_in && head_done) || (next_in && next_done);

  // valid bits; the redirect only clears them, the written entry by its own pointer
  reg [DEPTH-1:0] written;
  reg [DEPTH-1:0] freed;
  reg [DEPTH-1:0] kill;
  reg [LANES-1:0] lane_kill;
  reg head_drop;
  reg next_drop;
  reg [SLOT_W-1:0] head_step;

  // one process calls the functions, so that their variables have one driver
  always @* begin : valid_scan
    integer r;
    integer k;
    head_drop = drop_by(younger(head_ptr, rd_ptr), head_same);
    next_drop = drop_by(younger(next_ptr, rd_ptr), next_same);
    for (k = 0; k < LANES; k = k + 1) begin
      lane_kill[k] = lane_next[k] ? next_drop : head_drop;
    end
    for (r = 0; r < DEPTH; r = r + 1) begin
      written[r] = write && !in_done && tail == r[SLOT_W-1:0];
      freed[r] = (head_done && !head_in && head_slot == r[SLOT_W-1:0]) ||
          (next_done && !next_in && next_slot == r[SLOT_W-1:0]);
      kill[r] = written[r] ? drop_by(younger(pd_ptr, rd_ptr), pd_ptr == rd_ptr) :
          drop_by(younger(ptr_reg[r], rd_ptr), ptr_reg[r] == rd_ptr);
    end
    head_step = {1'b0, head_done && !head_in} + {1'b0, next_done && !next_in && !head_in};
  end

  wire [DEPTH-1:0] valid_next = (valid_reg & ~freed | written) & ~kill;
  wire [SLOT_W-1:0] head_after = slot_after(head_reg, {1'b0, head_step});

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      head_reg  <= {SLOT_W{1'b0}};
      head_hot_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      valid_reg <= {DEPTH{1'b0}};
      ready_reg <= 1'b1;
      empty_reg <= 1'b1;
      one_reg   <= 1'b0;
    end else begin
      head_reg  <= head_after;
      head_hot_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1} << head_after;
      valid_reg <= valid_next;
      ready_reg <= !(&valid_next);
      empty_reg <= !(|valid_next);
      one_reg   <= {1'b0, valid_next[0]} + {1'b0, valid_next[1]} + {1'b0, valid_next[2]} == 2'd1;
    end
  end

  // entry contents; a block that does not fit issues its first instructions and stays
  always @(posedge clk) begin
    if (head_ready && !head_in) begin
      rem_reg[head_slot] <= head_rem_left;
      issued_reg[head_slot] <= head_issued_left;
    end
    if (next_joins && !next_in) begin
      rem_reg[next_slot] <= next_rem_left;
      issued_reg[next_slot] <= next_issued_left;
    end
    if (write) begin
      ptr_reg[tail] <= pd_ptr;
      base_reg[tail] <= pd_pc[VA_W-1:WIN_W];
      start_reg[tail] <= pd_pc[OFF_W:1];
      rem_reg[tail] <= in_rem_left;
      rank_reg[tail] <= in_rank;
      total_reg[tail] <= in_total;
      issued_reg[tail] <= in_issued_left;
      insn_reg[tail] <= pd_insn;
      fault_reg[tail] <= pd_fault;
      cause_reg[tail] <= in_cause;
      tval_reg[tail] <= in_tval;
      end_reg[tail] <= pd_end;
      taken_reg[tail] <= pd_taken;
      straddle_taken_reg[tail] <= pd_straddle_taken;
    end
  end

  // D1 lane registers; the data loads on the queue credit alone, so that the late
  // redirect reaches only the valid bits
  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      d1_valid_reg <= {LANES{1'b0}};
    end else begin
      d1_valid_reg <= (lane_head & {LANES{head_go}} | lane_next & {LANES{next_go}}) & ~lane_kill;
    end
  end

  always @(posedge clk) begin
    if (issue_open && |lane_valid) begin
      d1_insn_reg <= lane_insn;
      d1_pc_reg <= lane_pc;
      d1_ptr_reg <= lane_ptr;
      d1_fault_reg <= lane_fault;
      d1_cause_reg <= lane_cause;
      d1_tval_next_reg <= lane_tval_next;
      d1_pred_taken_reg <= lane_pred_taken;
      d1_last_reg <= lane_last;
      d1_start_reg <= lane_start;
    end
  end

endmodule
