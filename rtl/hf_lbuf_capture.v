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
  localparam UOP_W = `HF_UOP_W;
  localparam OFF_W = `HF_OFF_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam IDX_W = `HF_FTQ_IDX_W;
  localparam [IDX_W-1:0] LAST_INDEX = `HF_FTQ_DEPTH - 1;
  localparam VA_W = `HF_VA_W;
  localparam SLOT_W = `HF_UC_SLOT_W;
  localparam CFI_W = `HF_CFI_W;
  localparam PARCELS = `HF_PARCELS;
  localparam IMM_W = `HF_UOP_IMM_W;
  localparam UOPS = `HF_LB_UOPS;
  localparam POS_W = `HF_LB_POS_W;
  localparam BANKS = `HF_LB_BANKS;
  localparam BANK_W = 3;
  localparam ROW_W = `HF_LB_ROW_W;
  localparam RECORDS = `HF_LB_RECORDS;
  localparam REC_W = `HF_LB_REC_W;
  localparam CNT_W = `HF_UC_CNT_W;
  localparam R_W = `HF_LB_R_W;
  localparam START_W = VA_W - 1;
  localparam LANE_W = 2;
  localparam LANE_CNT_W = LANE_W + 1;

  localparam [1:0] EMPTY = 2'd0;
  localparam [1:0] CAPTURING = 2'd1;
  localparam [1:0] CAPTURED = 2'd2;

  // stored slot fields
  localparam S_OP = OFF_W;
  localparam S_IMM = S_OP + `HF_UOP_IMM_LSB - `HF_UOP_OP_LSB;
  localparam S_RVC = S_OP + `HF_UOP_RVC - `HF_UOP_OP_LSB;
  localparam S_CFI = S_OP + `HF_UOP_CFI_LSB - `HF_UOP_OP_LSB;
  localparam S_XCPT = S_OP + `HF_UOP_PRED_TAKEN - `HF_UOP_OP_LSB;

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // blocks from one pointer to a younger one, at most 95
  localparam [PTR_W-1:0] DEPTH_PTR = `HF_FTQ_DEPTH;
  function automatic [PTR_W-1:0] ptr_gap;
    input [PTR_W-1:0] from;
    input [PTR_W-1:0] to;
    begin
      ptr_gap = {1'b0, to[IDX_W-1:0]} - {1'b0, from[IDX_W-1:0]} +
          (from[PTR_W-1] == to[PTR_W-1] ? {PTR_W{1'b0}} : DEPTH_PTR);
    end
  endfunction

  function automatic [PTR_W-1:0] ptr_next;
    input [PTR_W-1:0] ptr;
    begin
      ptr_next = ptr[IDX_W-1:0] == LAST_INDEX ? {~ptr[PTR_W-1], {IDX_W{1'b0}}} : ptr + 1'b1;
    end
  endfunction

  // C: the D1 lanes, registered
  reg [LANES-1:0] c_valid_reg;
  reg [LANES-1:0] c_last_reg;
  reg [LANES-1:0] c_named_reg;
  reg [LANES-1:0] c_dropped_reg;
  reg [LANES-1:0] c_first_reg;
  reg [LANES-1:0] c_taken_reg;
  reg [OFF_W-1:0] c_start_reg[0:LANES-1];
  reg [SLOT_W-1:0] c_slot_reg[0:LANES-1];
  reg [START_W-1:0] c_pc_reg[0:LANES-1];
  reg [PTR_W-1:0] c_ptr_reg[0:LANES-1];

  wire [LANES-1:0] unused_lane;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      wire [UOP_W-1:0] uop = lane_uop[UOP_W*gl+:UOP_W];
      wire [PTR_W-1:0] ptr = uop[`HF_UOP_FTQ_LSB+:PTR_W];
      wire named_now = rd_valid && (rd_all || !younger(rd_ptr, ptr));
      wire dropped_now = dropped(ptr);
      wire same_block = ptr == lane_uop[`HF_UOP_FTQ_LSB+:PTR_W];

      assign unused_lane[gl] = uop[0];

      always @(posedge clk) begin
        if (!rst_n || fence_hold) begin
          c_valid_reg[gl] <= 1'b0;
        end else begin
          c_valid_reg[gl] <= lane_valid[gl];
        end
      end

      always @(posedge clk) begin
        if (lane_valid[gl]) begin
          c_last_reg[gl] <= lane_last[gl];
          c_named_reg[gl] <= named_now;
          c_dropped_reg[gl] <= dropped_now;
          c_first_reg[gl] <= same_block;
          c_taken_reg[gl] <= uop[`HF_UOP_PRED_TAKEN];
          c_start_reg[gl] <= lane_start[OFF_W*gl+:OFF_W];
          c_slot_reg[gl] <= {
            uop[UOP_W-1:`HF_UOP_PRED_TAKEN+1],
            uop[`HF_UOP_PRED_TAKEN-1:`HF_UOP_OP_LSB],
            uop[OFF_W:1]
          };
          c_pc_reg[gl] <= uop[VA_W-1:1];
          c_ptr_reg[gl] <= ptr;
        end
      end
    end
  endgenerate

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

  // block of the last lanes in C when it has no last lane yet, and whether it was named
  reg trail_reg;
  reg [PTR_W-1:0] trail_ptr_reg;
  reg trail_named_reg;

  // Last loop-buffer block issued, which may still read its record. An issue is registered
  // on its own and stands for the pointer in the next cycle, when it is the newest.
  reg issued_valid_reg;
  reg [PTR_W-1:0] issued_ptr_reg;
  reg issue_lb_reg;
  reg issue_new_reg;
  reg [PTR_W-1:0] issue_ptr_reg;
  wire issued_valid = issue_new_reg || issued_valid_reg;
  wire [PTR_W-1:0] issued_ptr = issue_new_reg ? issue_ptr_reg : issued_ptr_reg;

  // an issue of the cycle before has cleared the candidate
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

  // lane facts
  reg [OFF_W:0] lane_end[0:LANES-1];
  reg [CFI_W-1:0] lane_kind[0:LANES-1];

  always @* begin : lane_facts
    integer k;
    for (k = 0; k < LANES; k = k + 1) begin
      lane_end[k]  = {1'b0, c_slot_reg[k][OFF_W-1:0]} + {{OFF_W{1'b0}}, !c_slot_reg[k][S_RVC]};
      lane_kind[k] = c_slot_reg[k][S_CFI+:CFI_W];
    end
  end

  // The slots are a ring that every lane in C advances by one, appended or not, so a lane's
  // slot never depends on the capture decisions of its own cycle.
  localparam [POS_W:0] RING = UOPS;
  reg [POS_W-1:0] place_reg;
  reg [POS_W-1:0] lane_place [0:LANES-1];
  reg [POS_W-1:0] place_next;

  always @* begin : places
    integer k;
    reg [POS_W:0] sum;
    sum = {1'b0, place_reg};
    for (k = 0; k < LANES; k = k + 1) begin
      sum = {1'b0, place_reg} + k[POS_W:0];
      lane_place[k] = sum >= RING ? sum[POS_W-1:0] - RING[POS_W-1:0] : sum[POS_W-1:0];
    end
    sum = {1'b0, place_reg};
    for (k = 0; k < LANES; k = k + 1) begin
      sum = sum + {{POS_W{1'b0}}, c_valid_reg[k]};
    end
    place_next = sum >= RING ? sum[POS_W-1:0] - RING[POS_W-1:0] : sum[POS_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      place_reg <= {POS_W{1'b0}};
    end else if (|c_valid_reg) begin
      place_reg <= place_next;
    end
  end

  // segments: the lanes of lane 0's block, then those of the block after it
  reg [LANES-1:0] seg_lanes[0:1];
  reg [1:0] seg_any;
  reg [1:0] seg_last;
  reg [1:0] seg_fault;
  reg [1:0] seg_named;
  reg [LANE_W-1:0] seg_lo[0:1];
  reg [LANE_W-1:0] seg_hi[0:1];
  reg [LANE_CNT_W-1:0] seg_count[0:1];
  reg [PARCELS-1:0] seg_cfi_end[0:1];
  reg [1:0] seg_jal_valid;
  reg [OFF_W-1:0] seg_jal_end[0:1];

  always @* begin : segments
    integer s;
    integer k;
    for (k = 0; k < LANES; k = k + 1) begin
      seg_lanes[0][k] = c_valid_reg[k] && c_valid_reg[0] && c_first_reg[k];
      seg_lanes[1][k] = c_valid_reg[k] && !seg_lanes[0][k];
    end
    for (s = 0; s < 2; s = s + 1) begin
      seg_any[s] = |seg_lanes[s];
      seg_last[s] = |(seg_lanes[s] & c_last_reg);
      seg_fault[s] = 1'b0;
      seg_named[s] = |(seg_lanes[s] & c_named_reg);
      seg_lo[s] = {LANE_W{1'b0}};
      seg_hi[s] = {LANE_W{1'b0}};
      seg_count[s] = {LANE_CNT_W{1'b0}};
      seg_cfi_end[s] = {PARCELS{1'b0}};
      seg_jal_valid[s] = 1'b0;
      seg_jal_end[s] = {OFF_W{1'b0}};
      for (k = LANES - 1; k >= 0; k = k - 1) begin
        if (seg_lanes[s][k]) begin
          seg_lo[s] = k[LANE_W-1:0];
          seg_count[s] = seg_count[s] + 1'b1;
          if (c_slot_reg[k][S_XCPT]) begin
            seg_fault[s] = 1'b1;
          end
          if (lane_kind[k] != `HF_CFI_NONE && !lane_end[k][OFF_W]) begin
            seg_cfi_end[s][lane_end[k][OFF_W-1:0]] = 1'b1;
          end
          if ((lane_kind[k] == `HF_CFI_JAL || lane_kind[k] == `HF_CFI_CALL) &&
              !lane_end[k][OFF_W]) begin
            seg_jal_valid[s] = 1'b1;
            seg_jal_end[s]   = lane_end[k][OFF_W-1:0];
          end
        end
      end
      for (k = 0; k < LANES; k = k + 1) begin
        if (seg_lanes[s][k]) begin
          seg_hi[s] = k[LANE_W-1:0];
        end
      end
    end
  end

  // exit facts at the last lane and start facts at the first lane of each segment
  wire [1:0] exit_dangle;
  wire [1:0] exit_taken;
  wire [1:0] exit_predicted;
  wire [1:0] exit_backward;
  wire [OFF_W-1:0] exit_end[0:1];
  wire [START_W-1:0] exit_pc[0:1];
  wire [START_W-1:0] exit_target[0:1];
  wire [START_W-1:0] seg_start[0:1];
  wire [1:0] seg_skip;

  genvar gs;
  generate
    for (gs = 0; gs < 2; gs = gs + 1) begin : g_seg
      wire [SLOT_W-1:0] hi_slot = c_slot_reg[seg_hi[gs]];
      wire [SLOT_W-1:0] lo_slot = c_slot_reg[seg_lo[gs]];
      wire [OFF_W:0] hi_end = lane_end[seg_hi[gs]];
      wire [CFI_W-1:0] hi_kind = lane_kind[seg_hi[gs]];
      wire [IMM_W-1:0] hi_imm = hi_slot[S_IMM+:IMM_W];
      wire [START_W-1:0] lo_pc = c_pc_reg[seg_lo[gs]];
      wire [OFF_W-1:0] lo_start = c_start_reg[seg_lo[gs]];
      wire [VA_W-1:0] hi_pc = {c_pc_reg[seg_hi[gs]], 1'b0};
      wire [VA_W-1:0] target = hi_pc + {{(VA_W - IMM_W) {hi_imm[IMM_W-1]}}, hi_imm};
      wire unused_bits = ^hi_slot ^ ^lo_slot ^ ^lo_pc[OFF_W-1:0] ^ target[0];

      assign exit_dangle[gs] = hi_end[OFF_W];
      assign exit_end[gs] = hi_end[OFF_W] ? {OFF_W{1'b1}} : hi_end[OFF_W-1:0];
      assign exit_taken[gs] = c_taken_reg[seg_hi[gs]] && !hi_end[OFF_W];
      assign exit_predicted[gs] = c_taken_reg[seg_hi[gs]];
      assign exit_backward[gs] = (hi_kind == `HF_CFI_BR || hi_kind == `HF_CFI_JAL) &&
          (hi_imm[IMM_W-1] || hi_imm == {IMM_W{1'b0}});
      assign exit_pc[gs] = c_pc_reg[seg_hi[gs]];
      assign exit_target[gs] = target[VA_W-1:1];
      assign seg_start[gs] = {lo_pc[START_W-1:OFF_W], lo_start};
      assign seg_skip[gs] = lo_slot[OFF_W-1:0] != lo_start;
    end
  endgenerate

  // the pointer of a segment is that of its first lane
  wire [PTR_W-1:0] seg_ptr0 = c_ptr_reg[0];
  wire [PTR_W-1:0] seg_ptr1 = c_ptr_reg[seg_lo[1]];

  // A straddling transfer predicted taken is the exit of the block after it, which holds no
  // micro-op and follows the segment as a second record with the next pointer.
  wire [1:0] exit_second = seg_last & exit_dangle & exit_predicted;

  // its start, from the straddling micro-op's own window, which the block lies in
  wire [START_W-OFF_W-1:0] second_window0 = exit_pc[0][START_W-1:OFF_W] + 1'b1;
  wire [START_W-OFF_W-1:0] second_window1 = exit_pc[1][START_W-1:OFF_W] + 1'b1;
  wire [PTR_W-1:0] seg_end0 = exit_second[0] ? ptr_next(seg_ptr0) : seg_ptr0;
  wire [PTR_W-1:0] seg_end1 = exit_second[1] ? ptr_next(seg_ptr1) : seg_ptr1;

  // A redirect that names these blocks or older ones abandons the capture at the end of
  // the cycle. It arrives late, so it never decides where the lanes of the cycle go.
  wire named_newest = rd_valid && (rd_all || !younger(rd_ptr, newest_reg));
  wire [1:0] seg_redirected = {
    rd_valid && (rd_all || !younger(rd_ptr, seg_end1)),
    rd_valid && (rd_all || !younger(rd_ptr, seg_end0))
  };

  wire named_trail = rd_valid && (rd_all || !younger(rd_ptr, trail_ptr_reg));

  // A lane that a redirect names and keeps, or that holds a fault, abandons the capture after
  // its own checks. A lane dropped in D1 and a tail that is not taken abandon it before them,
  // so neither a wrong path nor the code after a loop's last iteration sets the overflow tail.
  // A drop in C arrives late, so it only keeps the overflow tail as it was (ovf_dropped).
  // lane_stop and stop_below hold only the parts from flops. A redirect in C names a lane
  // when it points at the lane's block or an older one, so it names either both blocks of the
  // group, the second alone, or neither, and its part of these stops is given as one of the
  // cases of the rules below.
  wire [LANES-1:0] lane_stop;
  wire [LANES-1:0] stop_below;
  wire [LANES-1:0] lane_drop;
  genvar gk;

  generate
    for (gk = 0; gk < LANES; gk = gk + 1) begin : g_stop
      assign lane_stop[gk] = c_valid_reg[gk] && (c_named_reg[gk] || c_slot_reg[gk][S_XCPT]);
      assign lane_drop[gk] = c_valid_reg[gk] && c_dropped_reg[gk];
      if (gk == 0) begin : g_first
        assign stop_below[gk] = 1'b0;
      end else begin : g_later
        assign stop_below[gk] = stop_below[gk-1] || lane_stop[gk-1];
      end
    end
  endgenerate

  // the youngest lane has no younger lane to stop
  wire unused_last_stop = lane_stop[LANES-1];

  wire named_first = c_valid_reg[0] && rd_valid && (rd_all || !younger(rd_ptr, seg_ptr0));
  wire named_second = seg_any[1] && rd_valid && (rd_all || !younger(rd_ptr, seg_ptr1));

  // a block named while any of its lanes was in D1 or C is no trigger
  wire trail_continues = trail_reg && c_valid_reg[0] && c_ptr_reg[0] == trail_ptr_reg;
  wire [1:0] block_named = {seg_named[1], seg_named[0] || (trail_continues && trail_named_reg)};

  // A trigger starts no capture while a younger loop-buffer block may read its record.
  wire [1:0] supplied = {
    issued_valid && younger(issued_ptr, seg_ptr1),
    issued_valid && younger(issued_ptr, seg_ptr0)
  };

  // The rules of C are formed from flops for four cases, and the late inputs only select the
  // outcome at the registers. Case 0 has no issue from the loop buffer and no redirect in C,
  // case 2 a redirect that names both blocks of the group, case 3 one that names the second
  // block alone, and case 1 an issue. That issue is younger than every lane in C and refuses
  // each trigger at the supply rule. It needs lk_hit, so in case 1 the body is captured, the
  // hold clear and no emptying under way, and no lane can overflow, which is the only use of
  // the redirect in the rules.
  genvar gc;
  generate
    for (gc = 0; gc < 4; gc = gc + 1) begin : g_case
      wire [1:0] supplying = gc == 1 ? 2'b11 : supplied;
      wire [1:0] state_in = gc == 1 ? CAPTURED : state_reg;
      wire hold_in = gc != 1 && hold_reg;
      wire emptying_in = gc != 1 && emptying;
      wire [1:0] named_in = gc == 2 ? 2'b11 : gc == 3 ? 2'b10 : 2'b00;

      // segments appended in order, the second seeing the first one's effects
      reg [1:0] state_next;
      reg [START_W-1:0] head_next;
      reg [START_W-1:0] tail_next;
      reg [REC_W:0] rec_count_next;
      reg [POS_W:0] slot_count_next;
      reg first_pending_next;
      reg [PTR_W-1:0] newest_next;
      reg ovf_valid_next;
      reg [START_W-1:0] ovf_tail_next;
      reg [3:0] ovf_barred_next;
      reg cand_valid_next;
      reg [START_W-1:0] cand_tail_next;
      reg [START_W-1:0] ovf_head_next;
      reg hold_next;
      reg [START_W-1:0] hold_head_next;
      reg [START_W-1:0] hold_tail_next;
      reg [3:0] hold_count_next;
      reg hold_left_next;
      reg around_next;
      reg outer_valid_next;
      reg [START_W-1:0] outer_tail_next;
      reg [START_W-1:0] outer_head_next;
      reg [PTR_W-1:0] outer_ptr_next;
      reg outer_load;
      reg hold_started;
      reg bar_now;
      reg abandon_bar;
      reg [START_W-1:0] abandon_head;
      reg [START_W-1:0] abandon_tail;
      reg open_next;
      reg [PTR_W-1:0] open_ptr_next;
      reg [START_W-1:0] open_start_next;
      reg open_skip_next;
      reg [POS_W-1:0] open_first_next;
      reg [POS_W-1:0] open_place_next;
      reg [PARCELS-1:0] open_cfi_end_next;
      reg open_jal_valid_next;
      reg [OFF_W-1:0] open_jal_end_next;
      reg started_now;
      reg completed_now;
      reg emptied_now;
      reg [PTR_W-1:0] tail_ptr_next;
      reg overflow_now;
      reg ovf_from;
      reg [1:0] write_record;
      reg [1:0] write_second;
      reg [REC_W-1:0] write_index[0:1];
      reg [R_W-1:0] write_data[0:1];
      reg [1:0] seg_append;
      reg [2:0] completed_from;

      // bar a loop as an overflow does, for the enclosing-loop rules
      task bar_loop;
        input [START_W-1:0] head;
        input [START_W-1:0] tail;
        begin
          ovf_valid_next = 1'b1;
          ovf_head_next = head;
          ovf_tail_next = tail;
          ovf_barred_next = 4'd0;
          bar_now = 1'b1;
        end
      endtask

      always @* begin : append
        integer s;
        reg [PTR_W-1:0] seg_ptr;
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
        reg around;
        reg inner;
        reg overlap;
        reg barred;
        reg around_now;
        reg hold_set;
        reg unused_count;
        integer k;
        unused_count = 1'b0;
        spare = {(POS_W + 1) {1'b0}};
        over_lane = {LANE_W{1'b0}};
        upto = {LANES{1'b0}};
        trigger_ok = 1'b0;
        state_next = state_in;
        head_next = head_reg;
        tail_next = tail_reg;
        rec_count_next = rec_count_reg;
        slot_count_next = slot_count_reg;
        first_pending_next = first_pending_reg;
        newest_next = newest_reg;
        ovf_valid_next = ovf_valid_reg;
        ovf_tail_next = ovf_tail_reg;
        ovf_barred_next = ovf_barred_reg;
        cand_valid_next = cand_valid;
        cand_tail_next = cand_tail_reg;
        ovf_head_next = ovf_head_reg;
        hold_next = hold_in;
        hold_head_next = hold_head_reg;
        hold_tail_next = hold_tail_reg;
        hold_count_next = hold_count_reg;
        hold_left_next = hold_left_reg;
        around_next = around_reg;
        outer_valid_next = outer_valid_reg;
        outer_tail_next = outer_tail_reg;
        outer_head_next = outer_head_reg;
        outer_ptr_next = outer_ptr_reg;
        outer_load = 1'b0;
        bar_now = 1'b0;
        abandon_bar = 1'b0;
        abandon_head = head_reg;
        abandon_tail = tail_reg;
        around_now = 1'b0;
        hold_set = 1'b0;
        hold_started = 1'b0;
        open_next = open_reg;
        open_ptr_next = open_ptr_reg;
        open_start_next = open_start_reg;
        open_skip_next = open_skip_reg;
        open_first_next = open_first_reg;
        open_place_next = open_place_reg;
        open_cfi_end_next = open_cfi_end_reg;
        open_jal_valid_next = open_jal_valid_reg;
        open_jal_end_next = open_jal_end_reg;
        started_now = 1'b0;
        completed_now = 1'b0;
        emptied_now = 1'b0;
        tail_ptr_next = tail_ptr_reg;
        newest_from = 3'b001;
        completed_from = 3'b000;
        overflow_now = 1'b0;
        ovf_from = 1'b0;
        filled = {(POS_W + 1) {1'b0}};
        count = {POS_W{1'b0}};
        write_record = 2'b00;
        write_second = 2'b00;
        seg_append = 2'b00;
        for (s = 0; s < 2; s = s + 1) begin
          write_index[s] = {REC_W{1'b0}};
          write_data[s]  = {R_W{1'b0}};
        end

        for (s = 0; s < 2; s = s + 1) begin
          seg_ptr = s == 0 ? seg_ptr0 : seg_ptr1;
          seg_new = s == 1 || !(open_reg && seg_ptr == open_ptr_reg);
          complete_here = 1'b0;

          // lanes that abandon before their own checks, with the tail of the capture in force
          for (k = 0; k < LANES; k = k + 1) begin
            quit[k] = seg_lanes[s][k] &&
                (lane_drop[k] || c_pc_reg[k] == tail_next && !c_taken_reg[k]);
          end

          // append
          if (seg_any[s] && state_next == CAPTURING) begin
            if (seg_new) begin
              if (open_next) begin
                state_next = EMPTY;
              end else if (first_pending_next && seg_start[s] != head_next) begin
                state_next = EMPTY;
              end else if (rec_count_next == RECORDS[REC_W:0]) begin
                state_next = EMPTY;
                if (!(stop_below[seg_lo[s]] || named_in[0] && seg_lo[s] != 0) &&
                    !quit[seg_lo[s]]) begin
                  ovf_valid_next = 1'b1;
                  ovf_tail_next = tail_next;
                  ovf_head_next = head_next;
                  ovf_barred_next = 4'd0;
                  overflow_now = 1'b1;
                  ovf_from = s[0];
                end
              end else begin
                open_next = 1'b1;
                open_ptr_next = seg_ptr;
                open_start_next = seg_start[s];
                open_skip_next = seg_skip[s];
                open_first_next = slot_count_next[POS_W-1:0];
                open_place_next = lane_place[seg_lo[s]];
                open_cfi_end_next = {PARCELS{1'b0}};
                open_jal_valid_next = 1'b0;
                first_pending_next = 1'b0;
              end
            end
            filled = slot_count_next + {{(POS_W + 1 - LANE_CNT_W) {1'b0}}, seg_count[s]};
            spare = UOPS[POS_W:0] - slot_count_next;
            over_lane = seg_lo[s] + spare[LANE_W-1:0];
            for (k = 0; k < LANES; k = k + 1) begin
              upto[k] = k <= over_lane;
            end
            if (state_next == CAPTURING) begin
              newest_next = seg_ptr;
              newest_from = s == 0 ? 3'b010 : 3'b100;
              if (filled > UOPS[POS_W:0]) begin
                state_next = EMPTY;
                if (!(stop_below[over_lane] || named_in[0] && over_lane != 0 ||
                    named_in[s] && over_lane != seg_lo[s]) && !(|(quit & upto))) begin
                  ovf_valid_next = 1'b1;
                  ovf_tail_next = tail_next;
                  ovf_head_next = head_next;
                  ovf_barred_next = 4'd0;
                  overflow_now = 1'b1;
                  ovf_from = s[0];
                end
              end else if (seg_fault[s] || seg_named[s] || |quit) begin
                state_next = EMPTY;
              end else begin
                seg_append[s] = 1'b1;
                slot_count_next = filled;
                open_cfi_end_next = open_cfi_end_next | seg_cfi_end[s];
                if (!open_jal_valid_next) begin
                  open_jal_valid_next = seg_jal_valid[s];
                  open_jal_end_next   = seg_jal_end[s];
                end
              end
            end
            if (seg_append[s] && seg_last[s]) begin
              count = filled[POS_W-1:0] - open_first_next;
              write_record[s] = 1'b1;
              write_index[s] = rec_count_next[REC_W-1:0];
              write_data[s][`HF_LB_R_START+:START_W] = open_start_next;
              write_data[s][`HF_LB_R_SKIP] = open_skip_next;
              write_data[s][`HF_LB_R_END+:OFF_W] = exit_end[s];
              write_data[s][`HF_LB_R_TAKEN] = exit_taken[s];
              write_data[s][`HF_LB_R_DANGLE] = exit_dangle[s];
              write_data[s][`HF_LB_R_CFI_END+:PARCELS] = open_cfi_end_next;
              write_data[s][`HF_LB_R_JAL_VALID] = open_jal_valid_next;
              write_data[s][`HF_LB_R_JAL_END+:OFF_W] = open_jal_end_next;
              write_data[s][`HF_LB_R_FIRST+:POS_W] = open_place_next;
              write_data[s][`HF_LB_R_COUNT+:CNT_W] = count[CNT_W-1:0];
              unused_count = ^count[POS_W-1:CNT_W];
              rec_count_next = rec_count_next + 1'b1;
              open_next = 1'b0;

              // the second record, found after the lane's own checks
              if (exit_second[s]) begin
                if (rec_count_next == RECORDS[REC_W:0]) begin
                  state_next = EMPTY;
                  if (!(stop_below[seg_hi[s]] || lane_stop[seg_hi[s]] || named_in[s])) begin
                    ovf_valid_next = 1'b1;
                    ovf_tail_next = tail_next;
                    ovf_head_next = head_next;
                    ovf_barred_next = 4'd0;
                    overflow_now = 1'b1;
                    ovf_from = s[0];
                  end
                end else begin
                  write_second[s] = 1'b1;
                  rec_count_next = rec_count_next + 1'b1;
                  newest_next = s == 0 ? seg_end0 : seg_end1;
                end
              end
              if (state_next == CAPTURING && exit_predicted[s] && exit_pc[s] == tail_next) begin
                state_next = CAPTURED;
                completed_now = 1'b1;
                completed_from = s == 0 ? 3'b010 : 3'b100;
                complete_here = 1'b1;
                tail_ptr_next = seg_ptr;
              end
            end
          end

          // A trigger with the tail of a fresh body leaves it in place. CTRL[0] is not looked
          // at here but through the discard, because it arrives too late to steer the lanes.
          trigger_ok = seg_any[s] && seg_last[s] && !complete_here && state_next != CAPTURING &&
              !(state_next == CAPTURED && (fresh || completed_now) && exit_pc[s] == tail_next) &&
              exit_predicted[s] && exit_backward[s] && !block_named[s];
          examined = trigger_ok;
          held = hold_next;
          around_now = 1'b0;
          hold_set = 1'b0;
          overlap = state_next == CAPTURED && exit_target[s] <= tail_next &&
              exit_pc[s] >= head_next;
          around = state_next == CAPTURED && exit_target[s] <= head_next && exit_pc[s] > tail_next;
          inner = state_next == CAPTURED && exit_target[s] >= head_next && exit_pc[s] < tail_next;
          barred = ovf_valid_next && exit_target[s] <= ovf_head_next && exit_pc[s] >= ovf_tail_next;

          // barred by the overflow tail, which its 16th barred trigger forgets
          if (trigger_ok && barred) begin
            ovf_barred_next = ovf_barred_next + 1'b1;
            if (ovf_barred_next == 4'd0) begin
              ovf_valid_next = 1'b0;
            end
            trigger_ok = 1'b0;
          end

          // a loop around the body: held until no loop-buffer block follows its trigger
          if (trigger_ok && around && (!hold_next || exit_target[s] >= hold_head_next &&
              exit_pc[s] <= hold_tail_next)) begin
            if (hold_next && exit_pc[s] == hold_tail_next) begin
              if (supplying[s]) begin
                trigger_ok = 1'b0;
              end else begin
                around_now = 1'b1;
              end
            end else if (outer_valid_next && outer_tail_next == exit_pc[s]) begin
              outer_valid_next = 1'b0;
              if (ptr_gap(outer_ptr_next, s == 0 ? seg_end0 : seg_end1) > RECORDS[PTR_W-1:0]) begin
                bar_loop(exit_target[s], exit_pc[s]);
                trigger_ok = 1'b0;
              end else if (supplying[s]) begin
                hold_next = 1'b1;
                hold_head_next = exit_target[s];
                hold_tail_next = exit_pc[s];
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
                outer_tail_next = exit_pc[s];
                outer_head_next = exit_target[s];
                outer_ptr_next = s == 0 ? seg_end0 : seg_end1;
                outer_load = 1'b1;
              end
              trigger_ok = 1'b0;
            end
          end else if (trigger_ok && (inner || hold_next && (overlap ||
              exit_target[s] >= hold_head_next && exit_pc[s] <= hold_tail_next))) begin
            trigger_ok = 1'b0;
          end else if (trigger_ok && supplying[s]) begin
            trigger_ok = 1'b0;
          end

          // a captured body is replaced by a loop that overlaps it only when its trigger repeats
          if (trigger_ok && !around_now && overlap &&
              !(cand_valid_next && cand_tail_next == exit_pc[s])) begin
            cand_valid_next = 1'b1;
            cand_tail_next = exit_pc[s];
            trigger_ok = 1'b0;
          end

          // Triggers seen while held are counted. A pass with 16 of them has 17 blocks, so the
          // 16th releases the hold and bars the held loop, unless the loop was left and the count
          // spans more than one pass.
          if (examined && held && !trigger_ok && !hold_set && exit_pc[s] != hold_tail_next) begin
            hold_count_next = hold_count_next + 1'b1;
            if (hold_count_next == 4'd0) begin
              hold_next = 1'b0;
              if (!hold_left_next) begin
                bar_loop(hold_head_next, hold_tail_next);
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
            if (!(exit_target[s] >= outer_head_next && exit_pc[s] <= outer_tail_next)) begin
              outer_valid_next = 1'b0;
            end
            around_next = around_now;
            state_next = CAPTURING;
            head_next = exit_target[s];
            tail_next = exit_pc[s];
            rec_count_next = {(REC_W + 1) {1'b0}};
            slot_count_next = {(POS_W + 1) {1'b0}};
            first_pending_next = 1'b1;
            newest_next = s == 0 ? seg_end0 : seg_end1;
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
        if (|(completed_from &{seg_redirected, 1'b0})) begin
          completed_now = 1'b0;
        end

        // a body named by the backend or stale goes unless a capture replaced it
        if (emptying_in && !started_now) begin
          state_next = EMPTY;
          emptied_now = 1'b1;
          if (around_reg) begin
            bar_loop(head_next, tail_next);
          end
        end

        if (around_next && (state_in == CAPTURING || started_now) && state_next == EMPTY &&
            !overflow_now && !emptied_now) begin
          bar_loop(head_next, tail_next);
        end else if (abandon_bar) begin
          bar_loop(abandon_head, abandon_tail);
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

      // the outcome takes these from the case without an issue only
      wire unused_case = ^newest_next ^ ^open_ptr_next ^ ovf_from ^ ^tail_ptr_next ^
          ^write_record ^ ^write_second ^ ^write_index[0] ^ ^write_index[1] ^ ^write_data[0] ^
          ^write_data[1];
    end
  endgenerate

  // outcome without an issue
  wire base_around_next = named_first ? g_case[2].around_next :
      named_second ? g_case[3].around_next : g_case[0].around_next;
  wire base_bar_now = named_first ? g_case[2].bar_now :
      named_second ? g_case[3].bar_now : g_case[0].bar_now;
  wire [START_W-1:0] base_cand_tail_next = named_first ? g_case[2].cand_tail_next :
      named_second ? g_case[3].cand_tail_next : g_case[0].cand_tail_next;
  wire base_cand_valid_next = named_first ? g_case[2].cand_valid_next :
      named_second ? g_case[3].cand_valid_next : g_case[0].cand_valid_next;
  wire base_completed_now = named_first ? g_case[2].completed_now :
      named_second ? g_case[3].completed_now : g_case[0].completed_now;
  wire base_emptied_now = named_first ? g_case[2].emptied_now :
      named_second ? g_case[3].emptied_now : g_case[0].emptied_now;
  wire base_first_pending_next = named_first ? g_case[2].first_pending_next :
      named_second ? g_case[3].first_pending_next : g_case[0].first_pending_next;
  wire [START_W-1:0] base_head_next = named_first ? g_case[2].head_next :
      named_second ? g_case[3].head_next : g_case[0].head_next;
  wire [3:0] base_hold_count_next = named_first ? g_case[2].hold_count_next :
      named_second ? g_case[3].hold_count_next : g_case[0].hold_count_next;
  wire [START_W-1:0] base_hold_head_next = named_first ? g_case[2].hold_head_next :
      named_second ? g_case[3].hold_head_next : g_case[0].hold_head_next;
  wire base_hold_left_next = named_first ? g_case[2].hold_left_next :
      named_second ? g_case[3].hold_left_next : g_case[0].hold_left_next;
  wire base_hold_next = named_first ? g_case[2].hold_next :
      named_second ? g_case[3].hold_next : g_case[0].hold_next;
  wire base_hold_started = named_first ? g_case[2].hold_started :
      named_second ? g_case[3].hold_started : g_case[0].hold_started;
  wire [START_W-1:0] base_hold_tail_next = named_first ? g_case[2].hold_tail_next :
      named_second ? g_case[3].hold_tail_next : g_case[0].hold_tail_next;
  wire [PTR_W-1:0] base_newest_next = named_first ? g_case[2].newest_next :
      named_second ? g_case[3].newest_next : g_case[0].newest_next;
  wire [PARCELS-1:0] base_open_cfi_end_next = named_first ? g_case[2].open_cfi_end_next :
      named_second ? g_case[3].open_cfi_end_next : g_case[0].open_cfi_end_next;
  wire [POS_W-1:0] base_open_first_next = named_first ? g_case[2].open_first_next :
      named_second ? g_case[3].open_first_next : g_case[0].open_first_next;
  wire [OFF_W-1:0] base_open_jal_end_next = named_first ? g_case[2].open_jal_end_next :
      named_second ? g_case[3].open_jal_end_next : g_case[0].open_jal_end_next;
  wire base_open_jal_valid_next = named_first ? g_case[2].open_jal_valid_next :
      named_second ? g_case[3].open_jal_valid_next : g_case[0].open_jal_valid_next;
  wire base_open_next = named_first ? g_case[2].open_next :
      named_second ? g_case[3].open_next : g_case[0].open_next;
  wire [POS_W-1:0] base_open_place_next = named_first ? g_case[2].open_place_next :
      named_second ? g_case[3].open_place_next : g_case[0].open_place_next;
  wire [PTR_W-1:0] base_open_ptr_next = named_first ? g_case[2].open_ptr_next :
      named_second ? g_case[3].open_ptr_next : g_case[0].open_ptr_next;
  wire base_open_skip_next = named_first ? g_case[2].open_skip_next :
      named_second ? g_case[3].open_skip_next : g_case[0].open_skip_next;
  wire [START_W-1:0] base_open_start_next = named_first ? g_case[2].open_start_next :
      named_second ? g_case[3].open_start_next : g_case[0].open_start_next;
  wire [START_W-1:0] base_outer_head_next = named_first ? g_case[2].outer_head_next :
      named_second ? g_case[3].outer_head_next : g_case[0].outer_head_next;
  wire base_outer_load = named_first ? g_case[2].outer_load :
      named_second ? g_case[3].outer_load : g_case[0].outer_load;
  wire [PTR_W-1:0] base_outer_ptr_next = named_first ? g_case[2].outer_ptr_next :
      named_second ? g_case[3].outer_ptr_next : g_case[0].outer_ptr_next;
  wire [START_W-1:0] base_outer_tail_next = named_first ? g_case[2].outer_tail_next :
      named_second ? g_case[3].outer_tail_next : g_case[0].outer_tail_next;
  wire base_outer_valid_next = named_first ? g_case[2].outer_valid_next :
      named_second ? g_case[3].outer_valid_next : g_case[0].outer_valid_next;
  wire base_overflow_now = named_first ? g_case[2].overflow_now :
      named_second ? g_case[3].overflow_now : g_case[0].overflow_now;
  wire [3:0] base_ovf_barred_next = named_first ? g_case[2].ovf_barred_next :
      named_second ? g_case[3].ovf_barred_next : g_case[0].ovf_barred_next;
  wire base_ovf_from = named_first ? g_case[2].ovf_from :
      named_second ? g_case[3].ovf_from : g_case[0].ovf_from;
  wire [START_W-1:0] base_ovf_head_next = named_first ? g_case[2].ovf_head_next :
      named_second ? g_case[3].ovf_head_next : g_case[0].ovf_head_next;
  wire [START_W-1:0] base_ovf_tail_next = named_first ? g_case[2].ovf_tail_next :
      named_second ? g_case[3].ovf_tail_next : g_case[0].ovf_tail_next;
  wire base_ovf_valid_next = named_first ? g_case[2].ovf_valid_next :
      named_second ? g_case[3].ovf_valid_next : g_case[0].ovf_valid_next;
  wire [REC_W:0] base_rec_count_next = named_first ? g_case[2].rec_count_next :
      named_second ? g_case[3].rec_count_next : g_case[0].rec_count_next;
  wire [1:0] base_seg_append = named_first ? g_case[2].seg_append :
      named_second ? g_case[3].seg_append : g_case[0].seg_append;
  wire [POS_W:0] base_slot_count_next = named_first ? g_case[2].slot_count_next :
      named_second ? g_case[3].slot_count_next : g_case[0].slot_count_next;
  wire base_started_now = named_first ? g_case[2].started_now :
      named_second ? g_case[3].started_now : g_case[0].started_now;
  wire [1:0] base_state_next = named_first ? g_case[2].state_next :
      named_second ? g_case[3].state_next : g_case[0].state_next;
  wire [START_W-1:0] base_tail_next = named_first ? g_case[2].tail_next :
      named_second ? g_case[3].tail_next : g_case[0].tail_next;
  wire [PTR_W-1:0] base_tail_ptr_next = named_first ? g_case[2].tail_ptr_next :
      named_second ? g_case[3].tail_ptr_next : g_case[0].tail_ptr_next;
  wire [R_W-1:0] base_write_data0 = named_first ? g_case[2].write_data[0] :
      named_second ? g_case[3].write_data[0] : g_case[0].write_data[0];
  wire [R_W-1:0] base_write_data1 = named_first ? g_case[2].write_data[1] :
      named_second ? g_case[3].write_data[1] : g_case[0].write_data[1];
  wire [REC_W-1:0] base_write_index0 = named_first ? g_case[2].write_index[0] :
      named_second ? g_case[3].write_index[0] : g_case[0].write_index[0];
  wire [REC_W-1:0] base_write_index1 = named_first ? g_case[2].write_index[1] :
      named_second ? g_case[3].write_index[1] : g_case[0].write_index[1];
  wire [1:0] base_write_record = named_first ? g_case[2].write_record :
      named_second ? g_case[3].write_record : g_case[0].write_record;
  wire [1:0] base_write_second = named_first ? g_case[2].write_second :
      named_second ? g_case[3].write_second : g_case[0].write_second;

  // Outcome of the cycle. The case with an issue appends nothing and starts, completes and
  // overflows no capture, so the body registers, the open block, the record writes and the
  // slot writes take the case without an issue, gated where they would change.
  wire [1:0] cycle_state_next = lk_issue_lb ? g_case[1].state_next : base_state_next;
  wire body_write = !lk_issue_lb && base_state_next != EMPTY;
  wire cycle_open_next = !lk_issue_lb && base_open_next;
  wire [1:0] cycle_seg_append = lk_issue_lb ? 2'b00 : base_seg_append;
  wire cycle_started_now = !lk_issue_lb && base_started_now;
  wire cycle_completed_now = !lk_issue_lb && base_completed_now;
  wire cycle_emptied_now = base_emptied_now;
  wire cycle_overflow_now = base_overflow_now;
  wire cycle_ovf_from = base_ovf_from;

  // the overflow tail, the hold and the outer candidate, which both cases change
  wire cycle_ovf_valid_next = lk_issue_lb ? g_case[1].ovf_valid_next : base_ovf_valid_next;
  wire [START_W-1:0] cycle_ovf_tail_next =
      lk_issue_lb ? g_case[1].ovf_tail_next : base_ovf_tail_next;
  wire [START_W-1:0] cycle_ovf_head_next =
      lk_issue_lb ? g_case[1].ovf_head_next : base_ovf_head_next;
  wire [3:0] cycle_ovf_barred_next =
      lk_issue_lb ? g_case[1].ovf_barred_next : base_ovf_barred_next;
  wire cycle_bar_now = lk_issue_lb ? g_case[1].bar_now : base_bar_now;
  wire cycle_hold_next = lk_issue_lb ? g_case[1].hold_next : base_hold_next;
  wire cycle_hold_started = lk_issue_lb ? g_case[1].hold_started : base_hold_started;
  wire [START_W-1:0] cycle_hold_head_next =
      lk_issue_lb ? g_case[1].hold_head_next : base_hold_head_next;
  wire [START_W-1:0] cycle_hold_tail_next =
      lk_issue_lb ? g_case[1].hold_tail_next : base_hold_tail_next;
  wire [3:0] cycle_hold_count_next =
      lk_issue_lb ? g_case[1].hold_count_next : base_hold_count_next;
  wire cycle_hold_left_next = lk_issue_lb ? g_case[1].hold_left_next : base_hold_left_next;
  wire cycle_around_next = lk_issue_lb ? g_case[1].around_next : base_around_next;
  wire cycle_outer_load = lk_issue_lb ? g_case[1].outer_load : base_outer_load;
  wire cycle_outer_valid_next =
      lk_issue_lb ? g_case[1].outer_valid_next : base_outer_valid_next;
  wire [START_W-1:0] cycle_outer_tail_next =
      lk_issue_lb ? g_case[1].outer_tail_next : base_outer_tail_next;
  wire [START_W-1:0] cycle_outer_head_next =
      lk_issue_lb ? g_case[1].outer_head_next : base_outer_head_next;
  wire [PTR_W-1:0] cycle_outer_ptr_next =
      lk_issue_lb ? g_case[1].outer_ptr_next : base_outer_ptr_next;

  // a redirect in C that drops the overflowing lane drops every younger lane as well
  wire ovf_dropped = cycle_overflow_now && dropped(cycle_ovf_from ? seg_ptr1 : seg_ptr0);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= EMPTY;
      open_reg <= 1'b0;
      ovf_valid_reg <= 1'b0;
    end else if (discard) begin
      state_reg <= EMPTY;
      open_reg  <= 1'b0;
    end else begin
      state_reg <= cycle_state_next;
      open_reg <= cycle_open_next;
      if (!ovf_dropped) begin
        ovf_valid_reg <= cycle_ovf_valid_next;
      end
    end
  end

  always @(posedge clk) begin
    if (!discard && |c_valid_reg && body_write) begin
      head_reg <= base_head_next;
      tail_reg <= base_tail_next;
      rec_count_reg <= base_rec_count_next;
      slot_count_reg <= base_slot_count_next;
      first_pending_reg <= base_first_pending_next;
      newest_reg <= base_newest_next;
    end
    if (!discard && |c_valid_reg && cycle_open_next) begin
      open_ptr_reg <= base_open_ptr_next;
      open_start_reg <= base_open_start_next;
      open_skip_reg <= base_open_skip_next;
      open_first_reg <= base_open_first_next;
      open_place_reg <= base_open_place_next;
      open_cfi_end_reg <= base_open_cfi_end_next;
      open_jal_valid_reg <= base_open_jal_valid_next;
      open_jal_end_reg <= base_open_jal_end_next;
    end
    if (!discard && (cycle_overflow_now && !ovf_dropped || cycle_bar_now)) begin
      ovf_tail_reg <= cycle_ovf_tail_next;
      ovf_head_reg <= cycle_ovf_head_next;
    end
    if (!discard) begin
      hold_head_reg <= cycle_hold_head_next;
      hold_tail_reg <= cycle_hold_tail_next;
      around_reg <= cycle_around_next;
    end
    if (!discard && hold_exit && !cycle_hold_started) begin
      hold_count_reg <= 4'd0;
      hold_left_reg  <= 1'b1;
    end else if (!discard) begin
      hold_count_reg <= cycle_hold_count_next;
      hold_left_reg  <= cycle_hold_left_next;
    end
    if (!discard && !ovf_dropped) begin
      ovf_barred_reg <= cycle_ovf_barred_next;
    end
    if (!discard) begin
      cand_tail_reg <= base_cand_tail_next;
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
      tail_ptr_reg <= base_tail_ptr_next;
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
      hold_reg <= cycle_hold_next;
    end
  end

  // exits of the held loop and of the outer candidate's loop
  always @* begin : loop_exits
    integer k;
    hold_exit  = 1'b0;
    outer_left = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      if (c_valid_reg[k] && !c_taken_reg[k] && c_pc_reg[k] == hold_tail_reg) begin
        hold_exit = hold_reg;
      end
      if (c_valid_reg[k] && !c_taken_reg[k] && c_pc_reg[k] == outer_tail_reg) begin
        outer_left = 1'b1;
      end
    end
  end

  // The candidate goes once fetch is 32 blocks past its trigger, which no pass that fits
  // reaches before its next trigger is examined. Every compare with its pointer then stays
  // within one lap. A redirect cannot name it after its block has committed.
  wire outer_far = lk_issue && younger(lk_ptr, outer_ptr_reg) &&
      ptr_gap(outer_ptr_reg, lk_ptr) > 7'd32;
  wire outer_named = rd_valid && !outer_done_reg && (rd_all || !younger(rd_ptr, outer_ptr_reg));

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      outer_valid_reg <= 1'b0;
    end else if (cycle_outer_load) begin
      outer_valid_reg <= 1'b1;
    end else begin
      outer_valid_reg <= cycle_outer_valid_next && !outer_left && !outer_far && !outer_named;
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
      outer_tail_reg <= cycle_outer_tail_next;
      outer_head_reg <= cycle_outer_head_next;
      outer_ptr_reg  <= cycle_outer_ptr_next;
    end
  end

  // candidate trigger, cleared by an issue with lk_issue_lb through issue_lb_reg
  always @(posedge clk) begin
    if (!rst_n || discard) begin
      cand_valid_reg <= 1'b0;
    end else begin
      cand_valid_reg <= base_cand_valid_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_lb_reg <= 1'b0;
    end else begin
      issue_lb_reg <= lk_issue_lb;
    end
  end

  // the last issued loop-buffer block
  reg [LANES-1:0] lane_passed;
  always @* begin : passed
    integer k;
    for (k = 0; k < LANES; k = k + 1) begin
      lane_passed[k] = c_valid_reg[k] && !younger(issued_ptr, c_ptr_reg[k]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fence_hold || (rd_valid && rd_all)) begin
      issue_new_reg <= 1'b0;
      issued_valid_reg <= 1'b0;
    end else begin
      issue_new_reg <= lk_issue_lb;
      issued_valid_reg <= issued_valid && !(|lane_passed);
    end
  end

  wire last_seg = seg_any[1];
  wire trail_open = seg_any[last_seg] && !seg_last[last_seg];
  wire trail_named_next = block_named[last_seg] || seg_redirected[last_seg];

  // a redirect that drops the block ends it, so lanes with its pointer later are a new block
  wire [PTR_W-1:0] trail_ptr_next = |c_valid_reg ? (last_seg ? seg_ptr1 : seg_ptr0) : trail_ptr_reg;
  wire trail_dropped = dropped(trail_ptr_next);

  always @(posedge clk) begin
    if (!rst_n || fence_hold || trail_dropped) begin
      trail_reg <= 1'b0;
    end else if (|c_valid_reg) begin
      trail_reg <= trail_open;
    end
  end

  always @(posedge clk) begin
    if (|c_valid_reg && trail_open) begin
      trail_ptr_reg   <= trail_ptr_next;
      trail_named_reg <= trail_named_next;
    end else if (!(|c_valid_reg) && trail_reg && named_trail) begin
      trail_named_reg <= 1'b1;
    end
  end

  wire issued_dropped = issued_valid && dropped(issued_ptr);

  always @(posedge clk) begin
    if (lk_issue_lb) begin
      issue_ptr_reg <= lk_ptr;
    end
    if (issued_dropped) begin
      issued_ptr_reg <= rd_ptr;
    end else if (issue_new_reg) begin
      issued_ptr_reg <= issue_ptr_reg;
    end
  end

  // Slot writes at the ring places of the lanes. The lanes of a cycle lie in different banks,
  // so row and data come from every valid lane and only the enables wait for the appends.
  reg [BANKS-1:0] we;
  reg [BANKS*ROW_W-1:0] waddr;
  reg [BANKS*SLOT_W-1:0] wdata;

  always @* begin : slot_writes
    integer k;
    reg [POS_W-1:0] position;
    we = {BANKS{1'b0}};
    waddr = {BANKS * ROW_W{1'b0}};
    wdata = {BANKS * SLOT_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      position = lane_place[k];
      if (c_valid_reg[k]) begin
        waddr[ROW_W*position[BANK_W-1:0]+:ROW_W] = position[POS_W-1:BANK_W];
        wdata[SLOT_W*position[BANK_W-1:0]+:SLOT_W] = c_slot_reg[k];
      end
      if ((cycle_seg_append[0] && seg_lanes[0][k] || cycle_seg_append[1] && seg_lanes[1][k]) &&
          !discard) begin
        we[position[BANK_W-1:0]] = 1'b1;
      end
    end
  end

  assign state = state_reg;
  assign may_append = |c_valid_reg && (state_reg == CAPTURING || |(c_valid_reg & c_last_reg));
  assign last_record = rec_count_reg[REC_W-1:0] - 1'b1;
  assign started = cycle_started_now && !discard;
  assign completed = cycle_completed_now && !discard;
  assign body_done = cycle_completed_now && cycle_state_next == CAPTURED && !discard;
  assign emptied = cycle_emptied_now && !discard;
  assign hold = hold_reg;
  assign hold_start = cycle_hold_started && !discard;
  // The record writes are those of the case without an issue. The other case writes none, and
  // hf_lbuf drops the writes that lk_issue_lb cancels, which can only be of records 0 and 1.
  assign rec_we = discard ? 2'b00 : base_write_record;
  assign rec_second = discard ? 2'b00 : base_write_second;
  assign rec_second_start = {second_window1, {OFF_W{1'b0}}, second_window0, {OFF_W{1'b0}}};
  assign rec_widx = {base_write_index1, base_write_index0};
  assign rec_wdata = {base_write_data1, base_write_data0};
  assign bank_we = we;
  assign bank_waddr = waddr;
  assign bank_wdata = wdata;

endmodule
