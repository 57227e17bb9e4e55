`include "hf_defs.vh"

module hf_lbuf_capture_rules #(
    parameter ISSUE = 0,
    parameter [1:0] NAMED = 2'b00,
    parameter LANE_W = 2,
    parameter LANE_CNT_W = 3,
    parameter T_REFS = 7,
    parameter P_REFS = 8
) (
    input wire fresh,
    input wire emptying,
    input wire emptying_named,
    input wire [1:0] supplied,
    input wire [1:0] block_named,
    input wire [1:0] seg_redirected,
    input wire named_newest,
    input wire [`HF_DEC_W-1:0] c_taken,
    input wire [`HF_DEC_W-1:0] lane_stop,
    input wire [`HF_DEC_W-1:0] stop_below,
    input wire [`HF_DEC_W-1:0] lane_drop,
    input wire [2*`HF_DEC_W-1:0] seg_lanes,
    input wire [1:0] seg_any,
    input wire [1:0] seg_last,
    input wire [1:0] seg_fault,
    input wire [1:0] seg_named,
    input wire [2*LANE_W-1:0] seg_lo,
    input wire [2*LANE_W-1:0] seg_hi,
    input wire [2*LANE_CNT_W-1:0] seg_count,
    input wire [2*`HF_PARCELS-1:0] seg_cfi_end,
    input wire [1:0] seg_jal_valid,
    input wire [2*`HF_OFF_W-1:0] seg_jal_end,
    input wire [2*(`HF_VA_W-1)-1:0] seg_start,
    input wire [1:0] seg_skip,
    input wire [2*`HF_LB_POS_W-1:0] seg_place,
    input wire [2*`HF_FTQ_PTR_W-1:0] seg_ptr,
    input wire [2*`HF_FTQ_PTR_W-1:0] seg_end,
    input wire [1:0] exit_dangle,
    input wire [1:0] exit_taken,
    input wire [1:0] exit_predicted,
    input wire [1:0] exit_backward,
    input wire [1:0] exit_second,
    input wire [2*`HF_OFF_W-1:0] exit_end,
    input wire [2*(`HF_VA_W-1)-1:0] exit_pc,
    input wire [2*(`HF_VA_W-1)-1:0] exit_target,
    input wire [1:0] state,
    input wire [`HF_VA_W-2:0] head,
    input wire [`HF_VA_W-2:0] tail,
    input wire [`HF_LB_REC_W:0] rec_count,
    input wire [`HF_LB_POS_W:0] slot_count,
    input wire first_pending,
    input wire [`HF_FTQ_PTR_W-1:0] newest,
    input wire ovf_valid,
    input wire [`HF_VA_W-2:0] ovf_tail,
    input wire [`HF_VA_W-2:0] ovf_head,
    input wire [3:0] ovf_barred,
    input wire cand_valid,
    input wire [`HF_VA_W-2:0] cand_tail,
    input wire hold,
    input wire [`HF_VA_W-2:0] hold_head,
    input wire [`HF_VA_W-2:0] hold_tail,
    input wire [3:0] hold_count,
    input wire hold_left,
    input wire around,
    input wire outer_valid,
    input wire [`HF_VA_W-2:0] outer_tail,
    input wire [`HF_VA_W-2:0] outer_head,
    input wire [`HF_FTQ_PTR_W-1:0] outer_ptr,
    input wire open,
    input wire [`HF_FTQ_PTR_W-1:0] open_ptr,
    input wire [`HF_VA_W-2:0] open_start,
    input wire open_skip,
    input wire [`HF_LB_POS_W-1:0] open_first,
    input wire [`HF_LB_POS_W-1:0] open_place,
    input wire [`HF_PARCELS-1:0] open_cfi_end,
    input wire open_jal_valid,
    input wire [`HF_OFF_W-1:0] open_jal_end,
    input wire [`HF_FTQ_PTR_W-1:0] tail_ptr,
    input wire [2*T_REFS-1:0] target_lt,
    input wire [2*T_REFS-1:0] target_eq,
    input wire [2*P_REFS-1:0] pc_lt,
    input wire [2*P_REFS-1:0] pc_eq,
    input wire [3:0] start_eq,
    input wire [2*`HF_DEC_W-1:0] lane_pc_eq,
    output reg [1:0] state_next,
    output reg [`HF_VA_W-2:0] head_next,
    output reg [`HF_VA_W-2:0] tail_next,
    output reg [`HF_LB_REC_W:0] rec_count_next,
    output reg [`HF_LB_POS_W:0] slot_count_next,
    output reg first_pending_next,
    output reg [`HF_FTQ_PTR_W-1:0] newest_next,
    output reg ovf_valid_next,
    output reg [`HF_VA_W-2:0] ovf_tail_next,
    output reg [`HF_VA_W-2:0] ovf_head_next,
    output reg [3:0] ovf_barred_next,
    output reg cand_valid_next,
    output reg [`HF_VA_W-2:0] cand_tail_next,
    output reg hold_next,
    output reg [`HF_VA_W-2:0] hold_head_next,
    output reg [`HF_VA_W-2:0] hold_tail_next,
    output reg [3:0] hold_count_next,
    output reg hold_left_next,
    output reg around_next,
    output reg outer_valid_next,
    output reg [`HF_VA_W-2:0] outer_tail_next,
    output reg [`HF_VA_W-2:0] outer_head_next,
    output reg [`HF_FTQ_PTR_W-1:0] outer_ptr_next,
    output reg open_next,
    output reg [`HF_FTQ_PTR_W-1:0] open_ptr_next,
    output reg [`HF_VA_W-2:0] open_start_next,
    output reg open_skip_next,
    output reg [`HF_LB_POS_W-1:0] open_first_next,
    output reg [`HF_LB_POS_W-1:0] open_place_next,
    output reg [`HF_PARCELS-1:0] open_cfi_end_next,
    output reg open_jal_valid_next,
    output reg [`HF_OFF_W-1:0] open_jal_end_next,
    output reg [`HF_FTQ_PTR_W-1:0] tail_ptr_next,
    output reg outer_load,
    output reg hold_started,
    output reg bar_now,
    output reg started_now,
    output reg completed_now,
    output reg emptied_now,
    output reg overflow_now,
    output reg ovf_from,
    output reg [1:0] seg_append,
    output reg [1:0] write_record,
    output reg [1:0] write_second,
    output reg [2*`HF_LB_REC_W-1:0] write_index,
    output reg [2*`HF_LB_R_W-1:0] write_data
);

  localparam LANES = `HF_DEC_W;
  localparam OFF_W = `HF_OFF_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam START_W = `HF_VA_W - 1;
  localparam PARCELS = `HF_PARCELS;
  localparam UOPS = `HF_LB_UOPS;
  localparam POS_W = `HF_LB_POS_W;
  localparam RECORDS = `HF_LB_RECORDS;
  localparam REC_W = `HF_LB_REC_W;
  localparam CNT_W = `HF_UC_CNT_W;
  localparam R_W = `HF_LB_R_W;

  localparam [1:0] EMPTY = 2'd0;
  localparam [1:0] CAPTURING = 2'd1;
  localparam [1:0] CAPTURED = 2'd2;

  `include "hf_ftq_lap.vh"

  // References of the exit compares, which the parent forms from flops for both segments.
  // The second segment meets the first one's exit where the first segment wrote it.
  localparam T_HEAD = 0;
  localparam T_TAIL = 1;
  localparam T_TARGET0 = 2;
  localparam T_PC0 = 3;
  localparam T_OVF_HEAD = 4;
  localparam T_HOLD_HEAD = 5;
  localparam T_OUTER_HEAD = 6;
  localparam P_HEAD = 0;
  localparam P_TAIL = 1;
  localparam P_TARGET0 = 2;
  localparam P_PC0 = 3;
  localparam P_OVF_TAIL = 4;
  localparam P_HOLD_TAIL = 5;
  localparam P_OUTER_TAIL = 6;
  localparam P_CAND_TAIL = 7;

  // where the overflow tail stands: its registers, the body, the first exit or the hold
  localparam [1:0] OVF_REGS = 2'd0;
  localparam [1:0] OVF_BODY = 2'd1;
  localparam [1:0] OVF_EXIT0 = 2'd2;
  localparam [1:0] OVF_HOLD = 2'd3;

  function automatic target_le;
    input integer seg;
    input integer ref_index;
    begin
      target_le = target_lt[T_REFS*seg+ref_index] || target_eq[T_REFS*seg+ref_index];
    end
  endfunction

  function automatic target_ge;
    input integer seg;
    input integer ref_index;
    begin
      target_ge = !target_lt[T_REFS*seg+ref_index];
    end
  endfunction

  function automatic pc_le;
    input integer seg;
    input integer ref_index;
    begin
      pc_le = pc_lt[P_REFS*seg+ref_index] || pc_eq[P_REFS*seg+ref_index];
    end
  endfunction

  function automatic pc_same;
    input integer seg;
    input integer ref_index;
    begin
      pc_same = pc_eq[P_REFS*seg+ref_index];
    end
  endfunction

  // An issue refuses every trigger at the supply rule, and it needs lk_hit, so the body is
  // captured, the hold clear and no emptying under way.
  wire [1:0] supplying = ISSUE ? 2'b11 : supplied;
  wire [1:0] state_in = ISSUE ? CAPTURED : state;
  wire hold_in = !ISSUE && hold;
  wire emptying_in = !ISSUE && emptying;
  wire emptying_named_in = !ISSUE && emptying_named;

  reg abandon_bar;
  reg [START_W-1:0] abandon_head;
  reg [START_W-1:0] abandon_tail;
  reg [2:0] completed_from;

  // bar a loop as an overflow does, for the enclosing-loop rules
  // where the slot count stands: its register, after the first segment's append, or zero
  // after a trigger, with the fills of all three formed from the register
  localparam [1:0] SLOTS_REG = 2'd0;
  localparam [1:0] SLOTS_AFTER0 = 2'd1;
  localparam [1:0] SLOTS_ZERO = 2'd2;
  wire [POS_W:0] seg_uops[0:1];
  assign seg_uops[0] = {{(POS_W + 1 - LANE_CNT_W) {1'b0}}, seg_count[0+:LANE_CNT_W]};
  assign seg_uops[1] = {{(POS_W + 1 - LANE_CNT_W) {1'b0}}, seg_count[LANE_CNT_W+:LANE_CNT_W]};
  wire [POS_W:0] slots_after0 = slot_count + seg_uops[0];

  reg [1:0] ovf_ref;

  task bar_loop;
    input [START_W-1:0] loop_head;
    input [START_W-1:0] loop_tail;
    input [1:0] loop_ref;
    begin
      ovf_ref = loop_ref;
      ovf_valid_next = 1'b1;
      ovf_head_next = loop_head;
      ovf_tail_next = loop_tail;
      ovf_barred_next = 4'd0;
      bar_now = 1'b1;
    end
  endtask

  // segments appended in order, the second seeing the first one's effects
  always @* begin : append
    integer s;
    reg [PTR_W-1:0] ptr;
    reg [PTR_W-1:0] end_ptr;
    reg [LANE_W-1:0] lo;
    reg [LANE_W-1:0] hi;
    reg [START_W-1:0] start;
    reg [START_W-1:0] pc;
    reg [START_W-1:0] target;
    reg [2:0] newest_from;
    reg seg_new;
    reg [POS_W:0] filled;
    reg [POS_W-1:0] count;
    reg complete_here;
    reg [POS_W:0] spare;
    reg [LANE_W-1:0] over_lane;
    reg [LANES-1:0] quit;
    reg [LANES-1:0] upto;
    reg trigger_ok;
    reg examined;
    reg held;
    reg enclosing;
    reg inner;
    reg overlap;
    reg barred;
    reg around_now;
    reg hold_set;
    reg unused_count;
    reg body_exit0;
    reg hold_exit0;
    reg outer_exit0;
    reg cand_exit0;
    reg at_tail;
    reg [1:0] slots_ref;
    integer head_t;
    integer tail_t;
    integer head_p;
    integer tail_p;
    integer k;
    unused_count = 1'b0;
    body_exit0 = 1'b0;
    hold_exit0 = 1'b0;
    outer_exit0 = 1'b0;
    cand_exit0 = 1'b0;
    ovf_ref = OVF_REGS;
    slots_ref = SLOTS_REG;
    spare = {(POS_W + 1) {1'b0}};
    over_lane = {LANE_W{1'b0}};
    upto = {LANES{1'b0}};
    trigger_ok = 1'b0;
    state_next = state_in;
    head_next = head;
    tail_next = tail;
    rec_count_next = rec_count;
    slot_count_next = slot_count;
    first_pending_next = first_pending;
    newest_next = newest;
    ovf_valid_next = ovf_valid;
    ovf_tail_next = ovf_tail;
    ovf_barred_next = ovf_barred;
    cand_valid_next = cand_valid;
    cand_tail_next = cand_tail;
    ovf_head_next = ovf_head;
    hold_next = hold_in;
    hold_head_next = hold_head;
    hold_tail_next = hold_tail;
    hold_count_next = hold_count;
    hold_left_next = hold_left;
    around_next = around;
    outer_valid_next = outer_valid;
    outer_tail_next = outer_tail;
    outer_head_next = outer_head;
    outer_ptr_next = outer_ptr;
    outer_load = 1'b0;
    bar_now = 1'b0;
    abandon_bar = 1'b0;
    abandon_head = head;
    abandon_tail = tail;
    around_now = 1'b0;
    hold_set = 1'b0;
    hold_started = 1'b0;
    open_next = open;
    open_ptr_next = open_ptr;
    open_start_next = open_start;
    open_skip_next = open_skip;
    open_first_next = open_first;
    open_place_next = open_place;
    open_cfi_end_next = open_cfi_end;
    open_jal_valid_next = open_jal_valid;
    open_jal_end_next = open_jal_end;
    started_now = 1'b0;
    completed_now = 1'b0;
    emptied_now = 1'b0;
    tail_ptr_next = tail_ptr;
    newest_from = 3'b001;
    completed_from = 3'b000;
    overflow_now = 1'b0;
    ovf_from = 1'b0;
    filled = {(POS_W + 1) {1'b0}};
    count = {POS_W{1'b0}};
    write_record = 2'b00;
    write_second = 2'b00;
    seg_append = 2'b00;
    write_index = {2 * REC_W{1'b0}};
    write_data = {2 * R_W{1'b0}};

    for (s = 0; s < 2; s = s + 1) begin
      ptr = seg_ptr[PTR_W*s+:PTR_W];
      end_ptr = seg_end[PTR_W*s+:PTR_W];
      lo = seg_lo[LANE_W*s+:LANE_W];
      hi = seg_hi[LANE_W*s+:LANE_W];
      start = seg_start[START_W*s+:START_W];
      pc = exit_pc[START_W*s+:START_W];
      target = exit_target[START_W*s+:START_W];
      seg_new = s == 1 || !(open && ptr == open_ptr);
      complete_here = 1'b0;
      head_t = body_exit0 ? T_TARGET0 : T_HEAD;
      tail_t = body_exit0 ? T_PC0 : T_TAIL;
      head_p = body_exit0 ? P_TARGET0 : P_HEAD;
      tail_p = body_exit0 ? P_PC0 : P_TAIL;
      at_tail = pc_same(s, tail_p);

      // lanes that abandon before their own checks, with the tail of the capture in force
      for (k = 0; k < LANES; k = k + 1) begin
        quit[k] = seg_lanes[LANES*s+k] &&
            (lane_drop[k] || lane_pc_eq[LANES*body_exit0+k] && !c_taken[k]);
      end

      // append
      if (seg_any[s] && state_next == CAPTURING) begin
        if (seg_new) begin
          if (open_next) begin
            state_next = EMPTY;
          end else if (first_pending_next && !start_eq[2*s+body_exit0]) begin
            state_next = EMPTY;
          end else if (rec_count_next == RECORDS[REC_W:0]) begin
            state_next = EMPTY;
            if (!(stop_below[lo] || NAMED[0] && lo != 0) && !quit[lo]) begin
              ovf_valid_next = 1'b1;
              ovf_tail_next = tail_next;
              ovf_head_next = head_next;
              ovf_ref = body_exit0 ? OVF_EXIT0 : OVF_BODY;
              ovf_barred_next = 4'd0;
              overflow_now = 1'b1;
              ovf_from = s[0];
            end
          end else begin
            open_next = 1'b1;
            open_ptr_next = ptr;
            open_start_next = start;
            open_skip_next = seg_skip[s];
            open_first_next = slot_count_next[POS_W-1:0];
            open_place_next = seg_place[POS_W*s+:POS_W];
            open_cfi_end_next = {PARCELS{1'b0}};
            open_jal_valid_next = 1'b0;
            first_pending_next = 1'b0;
          end
        end
        case (slots_ref)
          SLOTS_REG: begin
            filled = slot_count + seg_uops[s];
            spare  = UOPS[POS_W:0] - slot_count;
          end
          SLOTS_AFTER0: begin
            filled = slots_after0 + seg_uops[s];
            spare  = UOPS[POS_W:0] - slots_after0;
          end
          default: begin
            filled = seg_uops[s];
            spare  = UOPS[POS_W:0];
          end
        endcase
        over_lane = lo + spare[LANE_W-1:0];
        for (k = 0; k < LANES; k = k + 1) begin
          upto[k] = k <= over_lane;
        end
        if (state_next == CAPTURING) begin
          newest_next = ptr;
          newest_from = s == 0 ? 3'b010 : 3'b100;
          if (filled > UOPS[POS_W:0]) begin
            state_next = EMPTY;
            if (!(stop_below[over_lane] || NAMED[0] && over_lane != 0 ||
                NAMED[s] && over_lane != lo) && !(|(quit & upto))) begin
              ovf_valid_next = 1'b1;
              ovf_tail_next = tail_next;
              ovf_head_next = head_next;
              ovf_ref = body_exit0 ? OVF_EXIT0 : OVF_BODY;
              ovf_barred_next = 4'd0;
              overflow_now = 1'b1;
              ovf_from = s[0];
            end
          end else if (seg_fault[s] || seg_named[s] || |quit) begin
            state_next = EMPTY;
          end else begin
            seg_append[s] = 1'b1;
            slot_count_next = filled;
            slots_ref = SLOTS_AFTER0;
            open_cfi_end_next = open_cfi_end_next | seg_cfi_end[PARCELS*s+:PARCELS];
            if (!open_jal_valid_next) begin
              open_jal_valid_next = seg_jal_valid[s];
              open_jal_end_next   = seg_jal_end[OFF_W*s+:OFF_W];
            end
          end
        end
        if (seg_append[s] && seg_last[s]) begin
          count = filled[POS_W-1:0] - open_first_next;
          write_record[s] = 1'b1;
          write_index[REC_W*s+:REC_W] = rec_count_next[REC_W-1:0];
          write_data[R_W*s+`HF_LB_R_START+:START_W] = open_start_next;
          write_data[R_W*s+`HF_LB_R_SKIP] = open_skip_next;
          write_data[R_W*s+`HF_LB_R_END+:OFF_W] = exit_end[OFF_W*s+:OFF_W];
          write_data[R_W*s+`HF_LB_R_TAKEN] = exit_taken[s];
          write_data[R_W*s+`HF_LB_R_DANGLE] = exit_dangle[s];
          write_data[R_W*s+`HF_LB_R_CFI_END+:PARCELS] = open_cfi_end_next;
          write_data[R_W*s+`HF_LB_R_JAL_VALID] = open_jal_valid_next;
          write_data[R_W*s+`HF_LB_R_JAL_END+:OFF_W] = open_jal_end_next;
          write_data[R_W*s+`HF_LB_R_FIRST+:POS_W] = open_place_next;
          write_data[R_W*s+`HF_LB_R_COUNT+:CNT_W] = count[CNT_W-1:0];
          unused_count = ^count[POS_W-1:CNT_W];
          rec_count_next = rec_count_next + 1'b1;
          open_next = 1'b0;

          // the second record, found after the lane's own checks
          if (exit_second[s]) begin
            if (rec_count_next == RECORDS[REC_W:0]) begin
              state_next = EMPTY;
              if (!(stop_below[hi] || lane_stop[hi] || NAMED[s])) begin
                ovf_valid_next = 1'b1;
                ovf_tail_next = tail_next;
                ovf_head_next = head_next;
                ovf_ref = body_exit0 ? OVF_EXIT0 : OVF_BODY;
                ovf_barred_next = 4'd0;
                overflow_now = 1'b1;
                ovf_from = s[0];
              end
            end else begin
              write_second[s] = 1'b1;
              rec_count_next = rec_count_next + 1'b1;
              newest_next = end_ptr;
            end
          end
          if (state_next == CAPTURING && exit_predicted[s] && at_tail) begin
            state_next = CAPTURED;
            completed_now = 1'b1;
            completed_from = s == 0 ? 3'b010 : 3'b100;
            complete_here = 1'b1;
            tail_ptr_next = ptr;
          end
        end
      end

      // A trigger with the tail of a fresh body leaves it in place. CTRL[0] is not looked
      // at here but through the discard, because it arrives too late to steer the lanes.
      trigger_ok = seg_any[s] && seg_last[s] && !complete_here && state_next != CAPTURING &&
          !(state_next == CAPTURED && (fresh || completed_now) && at_tail) &&
          exit_predicted[s] && exit_backward[s] && !block_named[s];
      examined = trigger_ok;
      held = hold_next;
      around_now = 1'b0;
      hold_set = 1'b0;
      overlap = state_next == CAPTURED && target_le(s, tail_t) && !pc_lt[P_REFS*s+head_p];
      enclosing = state_next == CAPTURED && target_le(s, head_t) && !pc_le(s, tail_p);
      inner = state_next == CAPTURED && target_ge(s, head_t) && pc_lt[P_REFS*s+tail_p];
      case (ovf_ref)
        OVF_REGS: barred = target_le(s, T_OVF_HEAD) && !pc_lt[P_REFS*s+P_OVF_TAIL];
        OVF_BODY: barred = target_le(s, T_HEAD) && !pc_lt[P_REFS*s+P_TAIL];
        OVF_EXIT0: barred = target_le(s, T_TARGET0) && !pc_lt[P_REFS*s+P_PC0];
        default: barred = target_le(s, T_HOLD_HEAD) && !pc_lt[P_REFS*s+P_HOLD_TAIL];
      endcase
      barred = ovf_valid_next && barred;

      // barred by the overflow tail, which its 16th barred trigger forgets
      if (trigger_ok && barred) begin
        ovf_barred_next = ovf_barred_next + 1'b1;
        if (ovf_barred_next == 4'd0) begin
          ovf_valid_next = 1'b0;
        end
        trigger_ok = 1'b0;
      end

      // a loop around the body: held until no loop-buffer block follows its trigger
      if (trigger_ok && enclosing && (!hold_next ||
          target_ge(s, hold_exit0 ? T_TARGET0 : T_HOLD_HEAD) &&
          pc_le(s, hold_exit0 ? P_PC0 : P_HOLD_TAIL))) begin
        if (hold_next && pc_same(s, hold_exit0 ? P_PC0 : P_HOLD_TAIL)) begin
          if (supplying[s]) begin
            trigger_ok = 1'b0;
          end else begin
            around_now = 1'b1;
          end
        end else if (outer_valid_next && pc_same(s, outer_exit0 ? P_PC0 : P_OUTER_TAIL)) begin
          outer_valid_next = 1'b0;
          if (lap_distance(end_ptr, outer_ptr_next) > RECORDS[PTR_W-1:0]) begin
            // only the first segment's bar meets a later compare
            bar_loop(target, pc, OVF_EXIT0);
            trigger_ok = 1'b0;
          end else if (supplying[s]) begin
            hold_next = 1'b1;
            hold_head_next = target;
            hold_tail_next = pc;
            hold_exit0 = 1'b1;
            hold_count_next = 4'd0;
            hold_left_next = 1'b0;
            hold_set = 1'b1;
            hold_started = 1'b1;
            trigger_ok = 1'b0;
          end else begin
            around_now = 1'b1;
          end
        end else begin
          if (!outer_valid_next) begin
            outer_valid_next = 1'b1;
            outer_tail_next = pc;
            outer_head_next = target;
            outer_exit0 = 1'b1;
            outer_ptr_next = end_ptr;
            outer_load = 1'b1;
          end
          trigger_ok = 1'b0;
        end
      end else if (trigger_ok && (inner || hold_next && (overlap ||
          target_ge(s, hold_exit0 ? T_TARGET0 : T_HOLD_HEAD) &&
          pc_le(s, hold_exit0 ? P_PC0 : P_HOLD_TAIL)))) begin
        trigger_ok = 1'b0;
      end else if (trigger_ok && supplying[s]) begin
        trigger_ok = 1'b0;
      end

      // a captured body is replaced by a loop that overlaps it only when its trigger repeats
      if (trigger_ok && !around_now && overlap &&
          !(cand_valid_next && pc_same(s, cand_exit0 ? P_PC0 : P_CAND_TAIL))) begin
        cand_valid_next = 1'b1;
        cand_tail_next = pc;
        cand_exit0 = 1'b1;
        trigger_ok = 1'b0;
      end

      // Triggers seen while held are counted. A pass with 16 of them has 17 blocks, so the
      // 16th releases the hold and bars the held loop, unless the loop was left and the count
      // spans more than one pass.
      if (examined && held && !trigger_ok && !hold_set &&
          !pc_same(s, hold_exit0 ? P_PC0 : P_HOLD_TAIL)) begin
        hold_count_next = hold_count_next + 1'b1;
        if (hold_count_next == 4'd0) begin
          hold_next = 1'b0;
          if (!hold_left_next) begin
            bar_loop(hold_head_next, hold_tail_next, hold_exit0 ? OVF_EXIT0 : OVF_HOLD);
          end
        end
      end

      // A capture around the body that these lanes abandoned keeps its bar when a younger
      // trigger starts a capture and clears the around flag.
      if (trigger_ok && around_next && (state_in == CAPTURING || started_now) &&
          state_next == EMPTY && !overflow_now) begin
        abandon_bar = 1'b1;
        abandon_head = head_next;
        abandon_tail = tail_next;
      end

      if (trigger_ok) begin
        cand_valid_next = 1'b0;
        hold_next = 1'b0;
        if (!(target_ge(s, outer_exit0 ? T_TARGET0 : T_OUTER_HEAD) &&
            pc_le(s, outer_exit0 ? P_PC0 : P_OUTER_TAIL))) begin
          outer_valid_next = 1'b0;
        end
        around_next = around_now;
        state_next = CAPTURING;
        head_next = target;
        tail_next = pc;
        body_exit0 = 1'b1;
        rec_count_next = {(REC_W + 1) {1'b0}};
        slot_count_next = {(POS_W + 1) {1'b0}};
        slots_ref = SLOTS_ZERO;
        first_pending_next = 1'b1;
        newest_next = end_ptr;
        newest_from = s == 0 ? 3'b010 : 3'b100;
        open_next = 1'b0;
        started_now = 1'b1;
      end
    end

    // a redirect that names a block of the capture, the trigger included
    if ((state_next == CAPTURING || completed_now) &&
        |(newest_from & {seg_redirected, named_newest})) begin
      state_next = EMPTY;
    end
    if (|(completed_from & {seg_redirected, 1'b0})) begin
      completed_now = 1'b0;
    end

    // A body named by the backend or stale goes unless a capture replaced it. Only a named body
    // bars the loop around it. The loop of a stale body is captured again at its next trigger,
    // and the overflow rule bars a pass of it that does not fit.
    if (emptying_in && !started_now) begin
      state_next = EMPTY;
      emptied_now = 1'b1;
      if (around && emptying_named_in) begin
        bar_loop(head_next, tail_next, OVF_BODY);
      end
    end

    if (around_next && (state_in == CAPTURING || started_now) && state_next == EMPTY &&
        !overflow_now && !emptied_now) begin
      bar_loop(head_next, tail_next, OVF_BODY);
    end else if (abandon_bar) begin
      bar_loop(abandon_head, abandon_tail, OVF_BODY);
    end

    if (state_next == EMPTY) begin
      outer_valid_next = 1'b0;
    end
    if (state_next != CAPTURED) begin
      hold_next = 1'b0;
    end

    if (state_next != CAPTURING) begin
      open_next = 1'b0;
    end
    unused_count = unused_count ^ ^spare[POS_W:LANE_W];
  end

endmodule
