`include "hf_defs.vh"

module hf_uopc_ibuf (
    input wire clk,
    input wire rst_n,
    input wire pd_valid,
    output wire pd_ready,
    input wire [`HF_FTQ_PTR_W-1:0] pd_ptr,
    input wire [`HF_VA_W-1:0] pd_pc,
    input wire [`HF_PARCELS-1:0] pd_start,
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

  localparam DEPTH = 4;
  localparam SLOT_W = 2;
  localparam CNT_W = 3;
  localparam LANES = `HF_DEC_W;
  localparam PARCELS = `HF_PARCELS;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam BASE_W = VA_W - 5;
  localparam OFF_W = `HF_OFF_W;
  localparam INSN_W = `HF_INSN_W;
  localparam XC_W = `HF_XC_W;
  localparam LAST = PARCELS - 1;

  wire unused_pd_offset = pd_pc[0];

  `include "hf_ftq_ptr.vh"

  `include "hf_ftq_drop.vh"

  function [4:0] count_ones;
    input [PARCELS-1:0] bits;
    integer b;
    begin
      count_ones = 5'd0;
      for (b = 0; b < PARCELS; b = b + 1) begin
        count_ones = count_ones + {4'd0, bits[b]};
      end
    end
  endfunction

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

  // block entries, contiguous from the head
  reg [SLOT_W-1:0] head_reg;
  reg [DEPTH-1:0] valid_reg;
  reg [PTR_W-1:0] ptr_reg[0:DEPTH-1];
  reg [BASE_W-1:0] base_reg[0:DEPTH-1];
  reg [OFF_W-1:0] start_reg[0:DEPTH-1];
  reg [PARCELS-1:0] rem_reg[0:DEPTH-1];
  reg [PARCELS*INSN_W-1:0] insn_reg[0:DEPTH-1];
  reg [PARCELS-1:0] fault_reg[0:DEPTH-1];
  reg [XC_W-1:0] cause_reg[0:DEPTH-1];
  reg [DEPTH-1:0] tval_reg;
  reg [OFF_W-1:0] end_reg[0:DEPTH-1];
  reg [DEPTH-1:0] taken_reg;
  reg [DEPTH-1:0] straddle_taken_reg;

  reg [CNT_W-1:0] count;

  always @* begin : occupancy
    integer r;
    count = {CNT_W{1'b0}};
    for (r = 0; r < DEPTH; r = r + 1) begin
      count = count + {{CNT_W - 1{1'b0}}, valid_reg[r]};
    end
  end

  assign pd_ready = !(&valid_reg);
  assign empty = !(|valid_reg);

  wire write = pd_valid && pd_ready && !fence_hold;
  wire [SLOT_W-1:0] tail = head_reg + count[SLOT_W-1:0];

  // head and next block
  wire [SLOT_W-1:0] head_slot = head_reg;
  wire [SLOT_W-1:0] next_slot = head_reg + 1'b1;
  wire [OFF_W-1:0] head_end = end_reg[head_slot];
  wire head_taken = taken_reg[head_slot];

  // The queue credit, the fence and a redirect that keeps the head block gate the lanes
  // and the updates last, off the selection path. The held block issues a cycle later,
  // as it did when its end came from the FTQ, because issuing it in the redirect cycle
  // changed the icache miss pattern of fetch for the worse.
  wire head_present = valid_reg[head_slot];
  wire head_named = rd_valid && !rd_all && rd_keep && !rd_flush_self && head_present &&
      rd_ptr == ptr_reg[head_slot];
  wire go = !fence_hold && issue_allow && !head_named;
  wire next_ready = valid_reg[next_slot];

  wire [PARCELS-1:0] elig_head = head_present ? rem_reg[head_slot] & up_to(head_end) : 0;
  wire [4:0] head_count = count_ones(elig_head);
  wire head_fits = head_present && head_count <= LANES;
  wire [PARCELS-1:0] elig_next = head_fits && next_ready ? rem_reg[next_slot] & up_to(
      end_reg[next_slot]
  ) : 0;
  wire [4:0] next_room = LANES - head_count;
  wire [4:0] next_count = count_ones(elig_next);
  wire next_fits = head_fits && next_ready && next_count <= next_room;

  wire head_ready = go && head_present;
  wire head_done = go && head_fits;
  wire next_done = go && next_fits;

  // lane positions by prefix count
  reg [4:0] head_rank[0:PARCELS-1];
  reg [4:0] next_rank[0:PARCELS-1];
  reg [PARCELS-1:0] head_issue;
  reg [PARCELS-1:0] next_issue;
  reg [PARCELS-1:0] head_exit;
  reg [PARCELS-1:0] next_exit;

  always @* begin : rank_scan
    integer p;
    for (p = 0; p < PARCELS; p = p + 1) begin
      head_rank[p] = count_ones(elig_head & ((16'd1 << p) - 16'd1));
      next_rank[p] = count_ones(elig_next & ((16'd1 << p) - 16'd1));
      head_issue[p] = elig_head[p] && head_rank[p] < LANES;
      next_issue[p] = elig_next[p] && next_rank[p] < next_room;
      head_exit[p] = head_taken && !fault_reg[head_slot][p] &&
          {1'b0, p[OFF_W-1:0]} + {4'd0, insn_reg[head_slot][INSN_W*p+:2] == 2'b11} ==
          {1'b0, head_end};
      next_exit[p] = taken_reg[next_slot] && !fault_reg[next_slot][p] &&
          {1'b0, p[OFF_W-1:0]} + {4'd0, insn_reg[next_slot][INSN_W*p+:2] == 2'b11} ==
          {1'b0, end_reg[next_slot]};
    end

    // a 32-bit instruction at parcel 15 is also the exit that the next block predicts
    head_exit[LAST] = head_exit[LAST] || (straddle_taken_reg[head_slot] &&
        !fault_reg[head_slot][LAST] && insn_reg[head_slot][INSN_W*LAST+:2] == 2'b11);
    next_exit[LAST] = next_exit[LAST] || (straddle_taken_reg[next_slot] &&
        !fault_reg[next_slot][LAST] && insn_reg[next_slot][INSN_W*LAST+:2] == 2'b11);
  end

  // lane mux
  reg [4:0] lane_rank;
  reg [LANES-1:0] lane_valid;
  reg [LANES*INSN_W-1:0] lane_insn;
  reg [LANES*VA_W-1:0] lane_pc;
  reg [LANES*PTR_W-1:0] lane_ptr;
  reg [LANES-1:0] lane_fault;
  reg [LANES*XC_W-1:0] lane_cause;
  reg [LANES-1:0] lane_tval_next;
  reg [LANES-1:0] lane_pred_taken;
  reg [LANES-1:0] lane_last;
  reg [LANES*OFF_W-1:0] lane_start;

  always @* begin : lane_select
    integer p;
    integer k;
    lane_valid = {LANES{1'b0}};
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
      if (head_fits && k[4:0] + 5'd1 == head_count) begin
        lane_last[k] = 1'b1;
      end
      if (next_fits && k[4:0] + 5'd1 == head_count + next_count) begin
        lane_last[k] = 1'b1;
      end
      lane_rank = k[4:0] - head_count;
      for (p = 0; p < PARCELS; p = p + 1) begin
        if (head_issue[p] && head_rank[p] == k[4:0]) begin
          lane_valid[k] = 1'b1;
          lane_insn[INSN_W*k+:INSN_W] = insn_reg[head_slot][INSN_W*p+:INSN_W];
          lane_pc[VA_W*k+:VA_W] = {base_reg[head_slot], p[OFF_W-1:0], 1'b0};
          lane_ptr[PTR_W*k+:PTR_W] = ptr_reg[head_slot];
          lane_fault[k] = fault_reg[head_slot][p];
          lane_cause[XC_W*k+:XC_W] = cause_reg[head_slot];
          lane_tval_next[k] = tval_reg[head_slot];
          lane_pred_taken[k] = head_exit[p];
          lane_start[OFF_W*k+:OFF_W] = start_reg[head_slot];
        end
        if (next_issue[p] && k[4:0] >= head_count && next_rank[p] == lane_rank) begin
          lane_valid[k] = 1'b1;
          lane_insn[INSN_W*k+:INSN_W] = insn_reg[next_slot][INSN_W*p+:INSN_W];
          lane_pc[VA_W*k+:VA_W] = {base_reg[next_slot], p[OFF_W-1:0], 1'b0};
          lane_ptr[PTR_W*k+:PTR_W] = ptr_reg[next_slot];
          lane_fault[k] = fault_reg[next_slot][p];
          lane_cause[XC_W*k+:XC_W] = cause_reg[next_slot];
          lane_tval_next[k] = tval_reg[next_slot];
          lane_pred_taken[k] = next_exit[p];
          lane_start[OFF_W*k+:OFF_W] = start_reg[next_slot];
        end
      end
    end
  end

  // incoming block fields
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

  // valid bits; the redirect only clears them, the written entry by its own pointer
  reg [DEPTH-1:0] written;
  reg [DEPTH-1:0] freed;
  reg [DEPTH-1:0] kill;
  reg [LANES-1:0] lane_kill;

  // one process calls the drop function, so that its variables have one driver
  always @* begin : valid_scan
    integer r;
    integer k;
    for (k = 0; k < LANES; k = k + 1) begin
      lane_kill[k] = dropped(lane_ptr[PTR_W*k+:PTR_W]);
    end
    for (r = 0; r < DEPTH; r = r + 1) begin
      written[r] = write && tail == r[SLOT_W-1:0];
      freed[r] = (head_done && head_slot == r[SLOT_W-1:0]) ||
          (next_done && next_slot == r[SLOT_W-1:0]);
      kill[r] = written[r] ? dropped(pd_ptr) : dropped(ptr_reg[r]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      head_reg  <= {SLOT_W{1'b0}};
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      head_reg  <= head_reg + (head_done ? (next_done ? 2'd2 : 2'd1) : 2'd0);
      valid_reg <= (valid_reg & ~freed | written) & ~kill;
    end
  end

  // entry contents
  always @(posedge clk) begin
    if (head_ready) begin
      rem_reg[head_slot] <= rem_reg[head_slot] & ~head_issue;
    end
    if (head_done && next_ready) begin
      rem_reg[next_slot] <= rem_reg[next_slot] & ~next_issue;
    end
    if (write) begin
      ptr_reg[tail]   <= pd_ptr;
      base_reg[tail]  <= pd_pc[VA_W-1:5];
      start_reg[tail] <= pd_pc[OFF_W:1];
      rem_reg[tail]   <= pd_start;
      insn_reg[tail]  <= pd_insn;
      fault_reg[tail] <= pd_fault;
      cause_reg[tail] <= in_cause;
      tval_reg[tail]  <= |(pd_tval_next & pd_fault);
      end_reg[tail]   <= pd_end;
      taken_reg[tail] <= pd_taken;
      straddle_taken_reg[tail] <= pd_straddle_taken;
    end
  end

  // D1 lane registers

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      d1_valid_reg <= {LANES{1'b0}};
    end else begin
      d1_valid_reg <= go ? lane_valid & ~lane_kill : {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (go && |lane_valid) begin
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
