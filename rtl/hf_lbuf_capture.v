`include "hf_defs.vh"

module hf_lbuf_capture (
    input wire clk,
    input wire rst_n,
    input wire discard,
    input wire fresh,
    input wire fence_hold,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire be_rd_valid,
    input wire [`HF_RDK_W-1:0] be_rd_kind,
    input wire [`HF_FTQ_PTR_W-1:0] be_rd_ptr,
    input wire [`HF_OFF_W-1:0] be_rd_offset,
    input wire be_commit_valid,
    input wire [`HF_FTQ_PTR_W-1:0] be_commit_ptr,
    input wire stale,
    input wire lk_issue,
    input wire lk_issue_lb,
    input wire [`HF_FTQ_PTR_W-1:0] lk_ptr,
    input wire [`HF_DEC_W-1:0] lane_valid,
    input wire [`HF_DEC_W*`HF_UOP_W-1:0] lane_uop,
    input wire [`HF_DEC_W-1:0] lane_last,
    input wire [`HF_DEC_W*`HF_OFF_W-1:0] lane_start,
    output wire [1:0] state,
    output wire [`HF_LB_REC_W-1:0] last_record,
    output wire started,
    output wire completed,
    output wire body_done,
    output wire emptying,
    output wire emptied,
    output wire hold,
    output wire hold_start,
    output wire [1:0] rec_we,
    output wire [1:0] rec_second,
    output wire [2*(`HF_VA_W-1)-1:0] rec_second_start,
    output wire [2*`HF_LB_REC_W-1:0] rec_widx,
    output wire [2*`HF_LB_R_W-1:0] rec_wdata,
    output wire may_append,
    output wire [`HF_LB_BANKS-1:0] bank_we,
    output wire [`HF_LB_BANKS*`HF_LB_ROW_W-1:0] bank_waddr,
    output wire [`HF_LB_BANKS*`HF_UC_SLOT_W-1:0] bank_wdata
);

  localparam LANES = `HF_DEC_W;
  localparam OFF_W = `HF_OFF_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam PARCELS = `HF_PARCELS;
  localparam POS_W = `HF_LB_POS_W;
  localparam REC_W = `HF_LB_REC_W;
  localparam R_W = `HF_LB_R_W;
  localparam START_W = VA_W - 1;
  localparam LANE_W = 2;
  localparam LANE_CNT_W = LANE_W + 1;

  localparam [1:0] EMPTY = 2'd0;
  localparam [1:0] CAPTURING = 2'd1;
  localparam [1:0] CAPTURED = 2'd2;

  // outcome of one case of the rules, first the parts that only the cases without an issue change
  localparam O_HEAD = 0;
  localparam O_TAIL = O_HEAD + START_W;
  localparam O_REC_COUNT = O_TAIL + START_W;
  localparam O_SLOT_COUNT = O_REC_COUNT + REC_W + 1;
  localparam O_FIRST_PENDING = O_SLOT_COUNT + POS_W + 1;
  localparam O_NEWEST = O_FIRST_PENDING + 1;
  localparam O_CAND_VALID = O_NEWEST + PTR_W;
  localparam O_CAND_TAIL = O_CAND_VALID + 1;
  localparam O_OPEN = O_CAND_TAIL + START_W;
  localparam O_OPEN_PTR = O_OPEN + 1;
  localparam O_OPEN_START = O_OPEN_PTR + PTR_W;
  localparam O_OPEN_SKIP = O_OPEN_START + START_W;
  localparam O_OPEN_FIRST = O_OPEN_SKIP + 1;
  localparam O_OPEN_PLACE = O_OPEN_FIRST + POS_W;
  localparam O_OPEN_CFI_END = O_OPEN_PLACE + POS_W;
  localparam O_OPEN_JAL_VALID = O_OPEN_CFI_END + PARCELS;
  localparam O_OPEN_JAL_END = O_OPEN_JAL_VALID + 1;
  localparam O_TAIL_PTR = O_OPEN_JAL_END + OFF_W;
  localparam O_STARTED = O_TAIL_PTR + PTR_W;
  localparam O_COMPLETED = O_STARTED + 1;
  localparam O_EMPTIED = O_COMPLETED + 1;
  localparam O_OVERFLOW = O_EMPTIED + 1;
  localparam O_OVF_FROM = O_OVERFLOW + 1;
  localparam O_APPEND = O_OVF_FROM + 1;
  localparam O_WRITE_RECORD = O_APPEND + 2;
  localparam O_WRITE_SECOND = O_WRITE_RECORD + 2;
  localparam O_WRITE_INDEX = O_WRITE_SECOND + 2;
  localparam O_WRITE_DATA = O_WRITE_INDEX + 2 * REC_W;

  // then the parts that the case with an issue changes as well
  localparam O_SHARED = O_WRITE_DATA + 2 * R_W;
  localparam O_STATE = O_SHARED;
  localparam O_OVF_VALID = O_STATE + 2;
  localparam O_OVF_TAIL = O_OVF_VALID + 1;
  localparam O_OVF_HEAD = O_OVF_TAIL + START_W;
  localparam O_OVF_BARRED = O_OVF_HEAD + START_W;
  localparam O_BAR = O_OVF_BARRED + 4;
  localparam O_HOLD = O_BAR + 1;
  localparam O_HOLD_STARTED = O_HOLD + 1;
  localparam O_HOLD_HEAD = O_HOLD_STARTED + 1;
  localparam O_HOLD_TAIL = O_HOLD_HEAD + START_W;
  localparam O_HOLD_COUNT = O_HOLD_TAIL + START_W;
  localparam O_HOLD_LEFT = O_HOLD_COUNT + 4;
  localparam O_AROUND = O_HOLD_LEFT + 1;
  localparam O_OUTER_LOAD = O_AROUND + 1;
  localparam O_OUTER_VALID = O_OUTER_LOAD + 1;
  localparam O_OUTER_TAIL = O_OUTER_VALID + 1;
  localparam O_OUTER_HEAD = O_OUTER_TAIL + START_W;
  localparam O_OUTER_PTR = O_OUTER_HEAD + START_W;
  localparam O_W = O_OUTER_PTR + PTR_W;

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_lap.vh"

  // C: the D1 lanes, registered, and the facts of their two blocks
  wire [LANES-1:0] c_valid;
  wire [LANES-1:0] c_taken;
  wire [LANES*START_W-1:0] c_pc;
  wire [LANES*START_W-1:0] c_target;
  wire [LANES*START_W-1:0] c_start;
  wire [LANES-1:0] lane_stop;
  wire [LANES-1:0] stop_below;
  wire [LANES-1:0] lane_drop;
  wire [2*LANES-1:0] seg_lanes;
  wire [2*LANES-1:0] seg_lo_sel;
  wire [2*LANES-1:0] seg_hi_sel;
  wire [1:0] seg_any;
  wire [1:0] seg_last;
  wire [1:0] seg_fault;
  wire [1:0] seg_named;
  wire [2*LANE_W-1:0] seg_lo;
  wire [2*LANE_W-1:0] seg_hi;
  wire [2*LANE_CNT_W-1:0] seg_count;
  wire [2*PARCELS-1:0] seg_cfi_end;
  wire [1:0] seg_jal_valid;
  wire [2*OFF_W-1:0] seg_jal_end;
  wire [2*START_W-1:0] seg_start;
  wire [1:0] seg_skip;
  wire [2*POS_W-1:0] seg_place;
  wire [2*PTR_W-1:0] seg_ptr;
  wire [2*PTR_W-1:0] seg_end;
  wire [1:0] seg_redirected;
  wire [1:0] seg_dropped;
  wire named_first;
  wire named_second;
  wire [1:0] block_named;
  wire [1:0] supplied;
  wire [1:0] exit_dangle;
  wire [1:0] exit_taken;
  wire [1:0] exit_predicted;
  wire [1:0] exit_backward;
  wire [1:0] exit_second;
  wire [2*OFF_W-1:0] exit_end;
  wire [2*START_W-1:0] exit_pc;
  wire [2*START_W-1:0] exit_target;
  wire [1:0] cycle_seg_append;

  hf_lbuf_capture_lanes #(
      .LANE_W(LANE_W),
      .LANE_CNT_W(LANE_CNT_W)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .discard(discard),
      .fence_hold(fence_hold),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .lane_valid(lane_valid),
      .lane_uop(lane_uop),
      .lane_last(lane_last),
      .lane_start(lane_start),
      .lk_issue_lb(lk_issue_lb),
      .lk_ptr(lk_ptr),
      .seg_append(cycle_seg_append),
      .c_valid(c_valid),
      .c_taken(c_taken),
      .c_pc(c_pc),
      .c_target(c_target),
      .c_start(c_start),
      .lane_stop(lane_stop),
      .stop_below(stop_below),
      .lane_drop(lane_drop),
      .seg_lanes(seg_lanes),
      .seg_lo_sel(seg_lo_sel),
      .seg_hi_sel(seg_hi_sel),
      .seg_any(seg_any),
      .seg_last(seg_last),
      .seg_fault(seg_fault),
      .seg_named(seg_named),
      .seg_lo(seg_lo),
      .seg_hi(seg_hi),
      .seg_count(seg_count),
      .seg_cfi_end(seg_cfi_end),
      .seg_jal_valid(seg_jal_valid),
      .seg_jal_end(seg_jal_end),
      .seg_start(seg_start),
      .seg_skip(seg_skip),
      .seg_place(seg_place),
      .seg_ptr(seg_ptr),
      .seg_end(seg_end),
      .seg_redirected(seg_redirected),
      .seg_dropped(seg_dropped),
      .named_first(named_first),
      .named_second(named_second),
      .block_named(block_named),
      .supplied(supplied),
      .exit_dangle(exit_dangle),
      .exit_taken(exit_taken),
      .exit_predicted(exit_predicted),
      .exit_backward(exit_backward),
      .exit_second(exit_second),
      .exit_end(exit_end),
      .exit_pc(exit_pc),
      .exit_target(exit_target),
      .second_start(rec_second_start),
      .bank_we(bank_we),
      .bank_waddr(bank_waddr),
      .bank_wdata(bank_wdata)
  );

  // body state
  reg [1:0] state_reg;
  reg [START_W-1:0] head_reg;
  reg [START_W-1:0] tail_reg;
  reg [REC_W:0] rec_count_reg;
  reg [POS_W:0] slot_count_reg;
  reg first_pending_reg;
  reg [PTR_W-1:0] newest_reg;
  reg ovf_valid_reg;
  reg [START_W-1:0] ovf_tail_reg;
  reg [3:0] ovf_barred_reg;
  reg cand_valid_reg;
  reg [START_W-1:0] cand_tail_reg;
  reg [START_W-1:0] ovf_head_reg;
  reg hold_reg;
  reg [START_W-1:0] hold_head_reg;
  reg [START_W-1:0] hold_tail_reg;
  reg [3:0] hold_count_reg;
  reg hold_left_reg;
  reg around_reg;
  reg outer_valid_reg;
  reg [START_W-1:0] outer_tail_reg;
  reg [START_W-1:0] outer_head_reg;
  reg [PTR_W-1:0] outer_ptr_reg;
  reg outer_done_reg;
  reg hold_exit;
  reg outer_left;

  // block being appended
  reg open_reg;
  reg [PTR_W-1:0] open_ptr_reg;
  reg [START_W-1:0] open_start_reg;
  reg open_skip_reg;
  reg [POS_W-1:0] open_first_reg;
  reg [POS_W-1:0] open_place_reg;
  reg [PARCELS-1:0] open_cfi_end_reg;
  reg open_jal_valid_reg;
  reg [OFF_W-1:0] open_jal_end_reg;

  // an issue of the cycle before has cleared the candidate
  reg issue_lb_reg;
  wire cand_valid = cand_valid_reg && !issue_lb_reg;

  // watch of a completed body until its newest block commits
  reg watch_reg;
  reg [PTR_W-1:0] tail_ptr_reg;
  reg be_valid_reg;
  reg [`HF_RDK_W-1:0] be_kind_reg;
  reg [PTR_W-1:0] be_ptr_reg;
  reg [OFF_W-1:0] be_offset_reg;
  reg commit_valid_reg;
  reg [PTR_W-1:0] commit_ptr_reg;

  // A mispredict of the tail in the completing block is the loop's exit, and the body it
  // completed still describes every block as executed.
  wire tail_exit = be_kind_reg == `HF_RDK_MISPRED && be_ptr_reg == tail_ptr_reg &&
      be_offset_reg == tail_reg[OFF_W-1:0];
  wire watch_named = watch_reg && be_valid_reg && !tail_exit &&
      (be_kind_reg == `HF_RDK_RESTART || !younger(be_ptr_reg, newest_reg));
  wire commit_newest = commit_valid_reg && commit_ptr_reg == newest_reg;

  assign emptying = state_reg == CAPTURED && (watch_named || stale);
  wire emptying_named = state_reg == CAPTURED && watch_named;

  // a redirect that names the newest block of the capture or an older one
  wire named_newest = rd_valid && (rd_all || !younger(rd_ptr, newest_reg));

  // Exit compares of both segments against every value that the rules can compare them
  // with in a cycle: the body, bar, hold, outer and candidate registers and the first
  // segment's exit, which the second segment meets where the first one wrote it. They are
  // made for every lane from flops, once for the four cases, and the one-hot first and last
  // lanes of each segment select them, so that the rules only select among results. The
  // first segment's exit is compared only from later lanes, where the second segment's
  // last lane lies whenever the rules look at such a compare.
  localparam T_REFS = 7;
  localparam P_REFS = 8;
  localparam T_LANE_REFS = 5;
  localparam P_LANE_REFS = 6;
  reg [START_W-1:0] target_ref[0:T_LANE_REFS-1];
  reg [START_W-1:0] pc_ref[0:P_LANE_REFS-1];
  reg [T_LANE_REFS-1:0] lane_target_lt[0:LANES-1];
  reg [T_LANE_REFS-1:0] lane_target_eq[0:LANES-1];
  reg [P_LANE_REFS-1:0] lane_pc_lt[0:LANES-1];
  reg [P_LANE_REFS-1:0] lane_pc_eq_ref[0:LANES-1];
  reg [LANES-1:0] lane_start_eq;
  // a later lane k against an earlier lane j, at [LANES*k+j]
  reg [LANES*LANES-1:0] pair_target_lt_target;
  reg [LANES*LANES-1:0] pair_target_eq_target;
  reg [LANES*LANES-1:0] pair_target_lt_pc;
  reg [LANES*LANES-1:0] pair_target_eq_pc;
  reg [LANES*LANES-1:0] pair_pc_lt_target;
  reg [LANES*LANES-1:0] pair_pc_eq_target;
  reg [LANES*LANES-1:0] pair_pc_lt_pc;
  reg [LANES*LANES-1:0] pair_pc_eq_pc;
  reg [LANES*LANES-1:0] pair_start_eq_target;
  reg [2*T_REFS-1:0] target_lt;
  reg [2*T_REFS-1:0] target_eq;
  reg [2*P_REFS-1:0] pc_lt;
  reg [2*P_REFS-1:0] pc_eq;
  reg [3:0] start_eq;
  reg [2*LANES-1:0] lane_pc_eq;

  always @* begin : lane_compares
    integer k;
    integer j;
    integer r;
    reg [START_W-1:0] target;
    reg [START_W-1:0] pc;
    reg [START_W-1:0] start;
    target_ref[0] = head_reg;
    target_ref[1] = tail_reg;
    target_ref[2] = ovf_head_reg;
    target_ref[3] = hold_head_reg;
    target_ref[4] = outer_head_reg;
    pc_ref[0] = head_reg;
    pc_ref[1] = tail_reg;
    pc_ref[2] = ovf_tail_reg;
    pc_ref[3] = hold_tail_reg;
    pc_ref[4] = outer_tail_reg;
    pc_ref[5] = cand_tail_reg;
    pair_target_lt_target = {LANES * LANES{1'b0}};
    pair_target_eq_target = {LANES * LANES{1'b0}};
    pair_target_lt_pc = {LANES * LANES{1'b0}};
    pair_target_eq_pc = {LANES * LANES{1'b0}};
    pair_pc_lt_target = {LANES * LANES{1'b0}};
    pair_pc_eq_target = {LANES * LANES{1'b0}};
    pair_pc_lt_pc = {LANES * LANES{1'b0}};
    pair_pc_eq_pc = {LANES * LANES{1'b0}};
    pair_start_eq_target = {LANES * LANES{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      target = c_target[START_W*k+:START_W];
      pc = c_pc[START_W*k+:START_W];
      start = c_start[START_W*k+:START_W];
      for (r = 0; r < T_LANE_REFS; r = r + 1) begin
        lane_target_lt[k][r] = target < target_ref[r];
        lane_target_eq[k][r] = target == target_ref[r];
      end
      for (r = 0; r < P_LANE_REFS; r = r + 1) begin
        lane_pc_lt[k][r] = pc < pc_ref[r];
        lane_pc_eq_ref[k][r] = pc == pc_ref[r];
      end
      lane_start_eq[k] = start == head_reg;
      for (j = 0; j < k; j = j + 1) begin
        pair_target_lt_target[LANES*k+j] = target < c_target[START_W*j+:START_W];
        pair_target_eq_target[LANES*k+j] = target == c_target[START_W*j+:START_W];
        pair_target_lt_pc[LANES*k+j] = target < c_pc[START_W*j+:START_W];
        pair_target_eq_pc[LANES*k+j] = target == c_pc[START_W*j+:START_W];
        pair_pc_lt_target[LANES*k+j] = pc < c_target[START_W*j+:START_W];
        pair_pc_eq_target[LANES*k+j] = pc == c_target[START_W*j+:START_W];
        pair_pc_lt_pc[LANES*k+j] = pc < c_pc[START_W*j+:START_W];
        pair_pc_eq_pc[LANES*k+j] = pc == c_pc[START_W*j+:START_W];
        pair_start_eq_target[LANES*k+j] = start == c_target[START_W*j+:START_W];
      end
    end
  end

  // rule references: 0 head, 1 tail, 2 and 3 the first exit, then the lane references
  function automatic [1:0] target_order;
    input integer seg;
    input integer ref_index;
    integer k;
    integer j;
    begin
      target_order = 2'b00;
      for (k = 0; k < LANES; k = k + 1) begin
        if (ref_index == 2 || ref_index == 3) begin
          for (j = 0; j < k; j = j + 1) begin
            if (seg_hi_sel[LANES*seg+k] && seg_hi_sel[j]) begin
              target_order = target_order | (ref_index == 2 ?
                  {pair_target_lt_target[LANES*k+j], pair_target_eq_target[LANES*k+j]} :
                  {pair_target_lt_pc[LANES*k+j], pair_target_eq_pc[LANES*k+j]});
            end
          end
        end else if (seg_hi_sel[LANES*seg+k]) begin
          target_order = target_order | {lane_target_lt[k][ref_index < 2 ? ref_index : ref_index - 2],
              lane_target_eq[k][ref_index < 2 ? ref_index : ref_index - 2]};
        end
      end
    end
  endfunction

  function automatic [1:0] pc_order;
    input integer seg;
    input integer ref_index;
    integer k;
    integer j;
    begin
      pc_order = 2'b00;
      for (k = 0; k < LANES; k = k + 1) begin
        if (ref_index == 2 || ref_index == 3) begin
          for (j = 0; j < k; j = j + 1) begin
            if (seg_hi_sel[LANES*seg+k] && seg_hi_sel[j]) begin
              pc_order = pc_order | (ref_index == 2 ?
                  {pair_pc_lt_target[LANES*k+j], pair_pc_eq_target[LANES*k+j]} :
                  {pair_pc_lt_pc[LANES*k+j], pair_pc_eq_pc[LANES*k+j]});
            end
          end
        end else if (seg_hi_sel[LANES*seg+k]) begin
          pc_order = pc_order | {lane_pc_lt[k][ref_index < 2 ? ref_index : ref_index - 2],
              lane_pc_eq_ref[k][ref_index < 2 ? ref_index : ref_index - 2]};
        end
      end
    end
  endfunction

  always @* begin : exit_compares
    integer s;
    integer r;
    integer k;
    integer j;
    reg [1:0] order;
    for (s = 0; s < 2; s = s + 1) begin
      for (r = 0; r < T_REFS; r = r + 1) begin
        order = target_order(s, r);
        target_lt[T_REFS*s+r] = order[1];
        target_eq[T_REFS*s+r] = order[0];
      end
      for (r = 0; r < P_REFS; r = r + 1) begin
        order = pc_order(s, r);
        pc_lt[P_REFS*s+r] = order[1];
        pc_eq[P_REFS*s+r] = order[0];
      end
      start_eq[2*s] = |(seg_lo_sel[LANES*s+:LANES] & lane_start_eq);
      start_eq[2*s+1] = 1'b0;
      for (k = 0; k < LANES; k = k + 1) begin
        for (j = 0; j < k; j = j + 1) begin
          start_eq[2*s+1] = start_eq[2*s+1] ||
              seg_lo_sel[LANES*s+k] && seg_hi_sel[j] && pair_start_eq_target[LANES*k+j];
        end
      end
    end
    for (k = 0; k < LANES; k = k + 1) begin
      lane_pc_eq[k] = lane_pc_eq_ref[k][1];
      lane_pc_eq[LANES+k] = 1'b0;
      for (j = 0; j < k; j = j + 1) begin
        lane_pc_eq[LANES+k] = lane_pc_eq[LANES+k] || seg_hi_sel[j] && pair_pc_eq_pc[LANES*k+j];
      end
    end
  end

  // The rules of C are formed from flops for four cases, and the late inputs only select the
  // outcome at the registers. Case 0 has no issue from the loop buffer and no redirect in C,
  // case 2 a redirect that names both blocks of the group, case 3 one that names the second
  // block alone, and case 1 an issue. No lane can overflow in case 1, and the overflow is the
  // only use of the redirect in the rules.
  genvar gc;
  generate
    for (gc = 0; gc < 4; gc = gc + 1) begin : g_case
      wire [O_W-1:0] outcome;

      hf_lbuf_capture_rules #(
          .ISSUE(gc == 1),
          .NAMED(gc == 2 ? 2'b11 : gc == 3 ? 2'b10 : 2'b00),
          .LANE_W(LANE_W),
          .LANE_CNT_W(LANE_CNT_W),
          .T_REFS(T_REFS),
          .P_REFS(P_REFS)
      ) u_rules (
          .fresh(fresh),
          .emptying(emptying),
          .emptying_named(emptying_named),
          .supplied(supplied),
          .block_named(block_named),
          .seg_redirected(seg_redirected),
          .named_newest(named_newest),
          .c_taken(c_taken),
          .lane_stop(lane_stop),
          .stop_below(stop_below),
          .lane_drop(lane_drop),
          .seg_lanes(seg_lanes),
          .seg_any(seg_any),
          .seg_last(seg_last),
          .seg_fault(seg_fault),
          .seg_named(seg_named),
          .seg_lo(seg_lo),
          .seg_hi(seg_hi),
          .seg_count(seg_count),
          .seg_cfi_end(seg_cfi_end),
          .seg_jal_valid(seg_jal_valid),
          .seg_jal_end(seg_jal_end),
          .seg_start(seg_start),
          .seg_skip(seg_skip),
          .seg_place(seg_place),
          .seg_ptr(seg_ptr),
          .seg_end(seg_end),
          .exit_dangle(exit_dangle),
          .exit_taken(exit_taken),
          .exit_predicted(exit_predicted),
          .exit_backward(exit_backward),
          .exit_second(exit_second),
          .exit_end(exit_end),
          .exit_pc(exit_pc),
          .exit_target(exit_target),
          .state(state_reg),
          .head(head_reg),
          .tail(tail_reg),
          .rec_count(rec_count_reg),
          .slot_count(slot_count_reg),
          .first_pending(first_pending_reg),
          .newest(newest_reg),
          .ovf_valid(ovf_valid_reg),
          .ovf_tail(ovf_tail_reg),
          .ovf_head(ovf_head_reg),
          .ovf_barred(ovf_barred_reg),
          .cand_valid(cand_valid),
          .cand_tail(cand_tail_reg),
          .hold(hold_reg),
          .hold_head(hold_head_reg),
          .hold_tail(hold_tail_reg),
          .hold_count(hold_count_reg),
          .hold_left(hold_left_reg),
          .around(around_reg),
          .outer_valid(outer_valid_reg),
          .outer_tail(outer_tail_reg),
          .outer_head(outer_head_reg),
          .outer_ptr(outer_ptr_reg),
          .open(open_reg),
          .open_ptr(open_ptr_reg),
          .open_start(open_start_reg),
          .open_skip(open_skip_reg),
          .open_first(open_first_reg),
          .open_place(open_place_reg),
          .open_cfi_end(open_cfi_end_reg),
          .open_jal_valid(open_jal_valid_reg),
          .open_jal_end(open_jal_end_reg),
          .tail_ptr(tail_ptr_reg),
          .target_lt(target_lt),
          .target_eq(target_eq),
          .pc_lt(pc_lt),
          .pc_eq(pc_eq),
          .start_eq(start_eq),
          .lane_pc_eq(lane_pc_eq),
          .state_next(outcome[O_STATE+:2]),
          .head_next(outcome[O_HEAD+:START_W]),
          .tail_next(outcome[O_TAIL+:START_W]),
          .rec_count_next(outcome[O_REC_COUNT+:REC_W+1]),
          .slot_count_next(outcome[O_SLOT_COUNT+:POS_W+1]),
          .first_pending_next(outcome[O_FIRST_PENDING]),
          .newest_next(outcome[O_NEWEST+:PTR_W]),
          .ovf_valid_next(outcome[O_OVF_VALID]),
          .ovf_tail_next(outcome[O_OVF_TAIL+:START_W]),
          .ovf_head_next(outcome[O_OVF_HEAD+:START_W]),
          .ovf_barred_next(outcome[O_OVF_BARRED+:4]),
          .cand_valid_next(outcome[O_CAND_VALID]),
          .cand_tail_next(outcome[O_CAND_TAIL+:START_W]),
          .hold_next(outcome[O_HOLD]),
          .hold_head_next(outcome[O_HOLD_HEAD+:START_W]),
          .hold_tail_next(outcome[O_HOLD_TAIL+:START_W]),
          .hold_count_next(outcome[O_HOLD_COUNT+:4]),
          .hold_left_next(outcome[O_HOLD_LEFT]),
          .around_next(outcome[O_AROUND]),
          .outer_valid_next(outcome[O_OUTER_VALID]),
          .outer_tail_next(outcome[O_OUTER_TAIL+:START_W]),
          .outer_head_next(outcome[O_OUTER_HEAD+:START_W]),
          .outer_ptr_next(outcome[O_OUTER_PTR+:PTR_W]),
          .open_next(outcome[O_OPEN]),
          .open_ptr_next(outcome[O_OPEN_PTR+:PTR_W]),
          .open_start_next(outcome[O_OPEN_START+:START_W]),
          .open_skip_next(outcome[O_OPEN_SKIP]),
          .open_first_next(outcome[O_OPEN_FIRST+:POS_W]),
          .open_place_next(outcome[O_OPEN_PLACE+:POS_W]),
          .open_cfi_end_next(outcome[O_OPEN_CFI_END+:PARCELS]),
          .open_jal_valid_next(outcome[O_OPEN_JAL_VALID]),
          .open_jal_end_next(outcome[O_OPEN_JAL_END+:OFF_W]),
          .tail_ptr_next(outcome[O_TAIL_PTR+:PTR_W]),
          .outer_load(outcome[O_OUTER_LOAD]),
          .hold_started(outcome[O_HOLD_STARTED]),
          .bar_now(outcome[O_BAR]),
          .started_now(outcome[O_STARTED]),
          .completed_now(outcome[O_COMPLETED]),
          .emptied_now(outcome[O_EMPTIED]),
          .overflow_now(outcome[O_OVERFLOW]),
          .ovf_from(outcome[O_OVF_FROM]),
          .seg_append(outcome[O_APPEND+:2]),
          .write_record(outcome[O_WRITE_RECORD+:2]),
          .write_second(outcome[O_WRITE_SECOND+:2]),
          .write_index(outcome[O_WRITE_INDEX+:2*REC_W]),
          .write_data(outcome[O_WRITE_DATA+:2*R_W])
      );
    end
  endgenerate

  // The redirect bits select the outcome without an issue. The case with an issue appends
  // nothing and starts, completes and overflows no capture, so lk_issue_lb selects at the
  // registers only the state, the overflow tail, the hold, the outer candidate and the around
  // flag, and it gates the other body registers, the open block and the writes.
  wire [O_W-1:0] base_next = named_first ? g_case[2].outcome :
      named_second ? g_case[3].outcome : g_case[0].outcome;
  wire [O_W-1:0] cycle_next = {
    lk_issue_lb ? g_case[1].outcome[O_W-1:O_SHARED] : base_next[O_W-1:O_SHARED],
    base_next[O_SHARED-1:0]
  };
  wire unused_issue_case = ^g_case[1].outcome[O_SHARED-1:0];

  wire [1:0] cycle_state_next = cycle_next[O_STATE+:2];
  wire body_write = !lk_issue_lb && base_next[O_STATE+:2] != EMPTY;
  wire cycle_open_next = !lk_issue_lb && cycle_next[O_OPEN];
  assign cycle_seg_append = lk_issue_lb ? 2'b00 : cycle_next[O_APPEND+:2];
  wire cycle_started_now = !lk_issue_lb && cycle_next[O_STARTED];
  wire cycle_completed_now = !lk_issue_lb && cycle_next[O_COMPLETED];
  wire cycle_emptied_now = cycle_next[O_EMPTIED];
  wire cycle_overflow_now = cycle_next[O_OVERFLOW];
  wire cycle_hold_started = cycle_next[O_HOLD_STARTED];
  wire cycle_outer_load = cycle_next[O_OUTER_LOAD];

  // A redirect in C that drops the overflowing lane drops every younger lane as well. It
  // arrives late, so it only keeps the overflow tail as it was.
  wire ovf_dropped = cycle_overflow_now && seg_dropped[cycle_next[O_OVF_FROM]];

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= EMPTY;
      open_reg <= 1'b0;
      ovf_valid_reg <= 1'b0;
      around_reg <= 1'b0;
      hold_count_reg <= 4'd0;
      hold_left_reg <= 1'b1;
    end else if (discard) begin
      state_reg <= EMPTY;
      open_reg  <= 1'b0;
    end else begin
      state_reg <= cycle_state_next;
      open_reg <= cycle_open_next;
      around_reg <= cycle_next[O_AROUND];
      if (hold_exit && !cycle_hold_started) begin
        hold_count_reg <= 4'd0;
        hold_left_reg  <= 1'b1;
      end else begin
        hold_count_reg <= cycle_next[O_HOLD_COUNT+:4];
        hold_left_reg  <= cycle_next[O_HOLD_LEFT];
      end
      if (!ovf_dropped) begin
        ovf_valid_reg <= cycle_next[O_OVF_VALID];
      end
    end
  end

  always @(posedge clk) begin
    if (!discard && |c_valid && body_write) begin
      head_reg <= cycle_next[O_HEAD+:START_W];
      tail_reg <= cycle_next[O_TAIL+:START_W];
      rec_count_reg <= cycle_next[O_REC_COUNT+:REC_W+1];
      slot_count_reg <= cycle_next[O_SLOT_COUNT+:POS_W+1];
      first_pending_reg <= cycle_next[O_FIRST_PENDING];
      newest_reg <= cycle_next[O_NEWEST+:PTR_W];
    end
    // The open block's fields load with every group of lanes rather than wait for the rules'
    // open decision. A closed block leaves them unread until the next block opens, which
    // sets them all, the end of its first jump at its first append.
    if (!discard && |c_valid) begin
      open_ptr_reg <= cycle_next[O_OPEN_PTR+:PTR_W];
      open_start_reg <= cycle_next[O_OPEN_START+:START_W];
      open_skip_reg <= cycle_next[O_OPEN_SKIP];
      open_first_reg <= cycle_next[O_OPEN_FIRST+:POS_W];
      open_place_reg <= cycle_next[O_OPEN_PLACE+:POS_W];
      open_cfi_end_reg <= cycle_next[O_OPEN_CFI_END+:PARCELS];
      open_jal_valid_reg <= cycle_next[O_OPEN_JAL_VALID];
      open_jal_end_reg <= cycle_next[O_OPEN_JAL_END+:OFF_W];
    end
    if (!discard && (cycle_overflow_now && !ovf_dropped || cycle_next[O_BAR])) begin
      ovf_tail_reg <= cycle_next[O_OVF_TAIL+:START_W];
      ovf_head_reg <= cycle_next[O_OVF_HEAD+:START_W];
    end
    if (!discard) begin
      hold_head_reg <= cycle_next[O_HOLD_HEAD+:START_W];
      hold_tail_reg <= cycle_next[O_HOLD_TAIL+:START_W];
    end
    if (!discard && !ovf_dropped) begin
      ovf_barred_reg <= cycle_next[O_OVF_BARRED+:4];
    end
    if (!discard) begin
      cand_tail_reg <= cycle_next[O_CAND_TAIL+:START_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      watch_reg <= 1'b0;
    end else if (body_done) begin
      watch_reg <= 1'b1;
    end else if (cycle_started_now || cycle_emptied_now || commit_newest) begin
      watch_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (body_done) begin
      tail_ptr_reg <= cycle_next[O_TAIL_PTR+:PTR_W];
    end
  end

  // backend redirect and commit ports, registered
  always @(posedge clk) begin
    if (!rst_n) begin
      be_valid_reg <= 1'b0;
      commit_valid_reg <= 1'b0;
    end else begin
      be_valid_reg <= be_rd_valid;
      commit_valid_reg <= be_commit_valid;
    end
  end

  always @(posedge clk) begin
    if (be_rd_valid) begin
      be_kind_reg <= be_rd_kind;
      be_ptr_reg <= be_rd_ptr;
      be_offset_reg <= be_rd_offset;
    end
    if (be_commit_valid) begin
      commit_ptr_reg <= be_commit_ptr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      hold_reg <= 1'b0;
    end else begin
      hold_reg <= cycle_next[O_HOLD];
    end
  end

  // exits of the held loop and of the outer candidate's loop
  always @* begin : loop_exits
    integer k;
    hold_exit  = 1'b0;
    outer_left = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      if (c_valid[k] && !c_taken[k] && c_pc[START_W*k+:START_W] == hold_tail_reg) begin
        hold_exit = hold_reg;
      end
      if (c_valid[k] && !c_taken[k] && c_pc[START_W*k+:START_W] == outer_tail_reg) begin
        outer_left = 1'b1;
      end
    end
  end

  // The candidate goes once fetch is 32 blocks past its trigger, which no pass that fits
  // reaches before its next trigger is examined. Every compare with its pointer then stays
  // within one lap. A redirect cannot name it after its block has committed.
  wire outer_far = lk_issue && younger(lk_ptr, outer_ptr_reg) &&
      lap_distance(lk_ptr, outer_ptr_reg) > 7'd32;
  wire outer_named = rd_valid && !outer_done_reg && (rd_all || !younger(rd_ptr, outer_ptr_reg));

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      outer_valid_reg <= 1'b0;
    end else if (cycle_outer_load) begin
      outer_valid_reg <= 1'b1;
    end else begin
      outer_valid_reg <= cycle_next[O_OUTER_VALID] && !outer_left && !outer_far && !outer_named;
    end
  end

  always @(posedge clk) begin
    if (cycle_outer_load) begin
      outer_done_reg <= 1'b0;
    end else if (commit_valid_reg && commit_ptr_reg == outer_ptr_reg) begin
      outer_done_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cycle_outer_load && !discard) begin
      outer_tail_reg <= cycle_next[O_OUTER_TAIL+:START_W];
      outer_head_reg <= cycle_next[O_OUTER_HEAD+:START_W];
      outer_ptr_reg  <= cycle_next[O_OUTER_PTR+:PTR_W];
    end
  end

  // candidate trigger, cleared by an issue with lk_issue_lb through issue_lb_reg
  always @(posedge clk) begin
    if (!rst_n || discard) begin
      cand_valid_reg <= 1'b0;
    end else begin
      cand_valid_reg <= cycle_next[O_CAND_VALID];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_lb_reg <= 1'b0;
    end else begin
      issue_lb_reg <= lk_issue_lb;
    end
  end

  assign state = state_reg;
  assign may_append = |c_valid && (state_reg == CAPTURING || |seg_last);
  assign last_record = rec_count_reg[REC_W-1:0] - 1'b1;
  assign started = cycle_started_now && !discard;
  assign completed = cycle_completed_now && !discard;
  assign body_done = cycle_completed_now && cycle_state_next == CAPTURED && !discard;
  assign emptied = cycle_emptied_now && !discard;
  assign hold = hold_reg;
  assign hold_start = cycle_hold_started && !discard;
  // The record writes are those of the case without an issue. The other case writes none, and
  // hf_lbuf drops the writes that lk_issue_lb cancels, which can only be of records 0 and 1.
  assign rec_we = discard ? 2'b00 : cycle_next[O_WRITE_RECORD+:2];
  assign rec_second = discard ? 2'b00 : cycle_next[O_WRITE_SECOND+:2];
  assign rec_widx = cycle_next[O_WRITE_INDEX+:2*REC_W];
  assign rec_wdata = cycle_next[O_WRITE_DATA+:2*R_W];

endmodule
