`include "hf_defs.vh"

module hf_lbuf_capture_lanes #(
    parameter LANE_W = 2,
    parameter LANE_CNT_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire discard,
    input wire fence_hold,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire [`HF_DEC_W-1:0] lane_valid,
    input wire [`HF_DEC_W*`HF_UOP_W-1:0] lane_uop,
    input wire [`HF_DEC_W-1:0] lane_last,
    input wire [`HF_DEC_W*`HF_OFF_W-1:0] lane_start,
    input wire lk_issue_lb,
    input wire [`HF_FTQ_PTR_W-1:0] lk_ptr,
    input wire [1:0] seg_append,
    output wire [`HF_DEC_W-1:0] c_valid,
    output wire [`HF_DEC_W-1:0] c_taken,
    output wire [`HF_DEC_W*(`HF_VA_W-1)-1:0] c_pc,
    output wire [`HF_DEC_W*(`HF_VA_W-1)-1:0] c_target,
    output wire [`HF_DEC_W*(`HF_VA_W-1)-1:0] c_start,
    output wire [`HF_DEC_W-1:0] lane_stop,
    output wire [`HF_DEC_W-1:0] stop_below,
    output wire [`HF_DEC_W-1:0] lane_drop,
    output wire [2*`HF_DEC_W-1:0] seg_lanes,
    output wire [2*`HF_DEC_W-1:0] seg_lo_sel,
    output wire [2*`HF_DEC_W-1:0] seg_hi_sel,
    output wire [1:0] seg_any,
    output wire [1:0] seg_last,
    output wire [1:0] seg_fault,
    output wire [1:0] seg_named,
    output wire [2*LANE_W-1:0] seg_lo,
    output wire [2*LANE_W-1:0] seg_hi,
    output wire [2*LANE_CNT_W-1:0] seg_count,
    output wire [2*`HF_PARCELS-1:0] seg_cfi_end,
    output wire [1:0] seg_jal_valid,
    output wire [2*`HF_OFF_W-1:0] seg_jal_end,
    output wire [2*(`HF_VA_W-1)-1:0] seg_start,
    output wire [1:0] seg_skip,
    output wire [2*`HF_LB_POS_W-1:0] seg_place,
    output wire [2*`HF_FTQ_PTR_W-1:0] seg_ptr,
    output wire [2*`HF_FTQ_PTR_W-1:0] seg_end,
    output wire [1:0] seg_redirected,
    output wire [1:0] seg_dropped,
    output wire named_first,
    output wire named_second,
    output wire [1:0] block_named,
    output wire [1:0] supplied,
    output wire [1:0] exit_dangle,
    output wire [1:0] exit_taken,
    output wire [1:0] exit_predicted,
    output wire [1:0] exit_backward,
    output wire [1:0] exit_second,
    output wire [2*`HF_OFF_W-1:0] exit_end,
    output wire [2*(`HF_VA_W-1)-1:0] exit_pc,
    output wire [2*(`HF_VA_W-1)-1:0] exit_target,
    output wire [2*(`HF_VA_W-1)-1:0] second_start,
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
  localparam START_W = VA_W - 1;

  // stored slot fields
  localparam S_OP = OFF_W;
  localparam S_IMM = S_OP + `HF_UOP_IMM_LSB - `HF_UOP_OP_LSB;
  localparam S_RVC = S_OP + `HF_UOP_RVC - `HF_UOP_OP_LSB;
  localparam S_CFI = S_OP + `HF_UOP_CFI_LSB - `HF_UOP_OP_LSB;
  localparam S_XCPT = S_OP + `HF_UOP_PRED_TAKEN - `HF_UOP_OP_LSB;

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  function automatic [PTR_W-1:0] ptr_next;
    input [PTR_W-1:0] ptr;
    begin
      ptr_next = ptr[IDX_W-1:0] == LAST_INDEX ? {~ptr[PTR_W-1], {IDX_W{1'b0}}} : ptr + 1'b1;
    end
  endfunction

  // C: the D1 lanes, registered
  reg [LANES-1:0] c_valid_reg;
  reg [LANES-1:0] c_named_reg;
  reg [LANES-1:0] c_dropped_reg;
  reg [LANES-1:0] c_taken_reg;
  reg [OFF_W-1:0] c_start_reg[0:LANES-1];
  reg [SLOT_W-1:0] c_slot_reg[0:LANES-1];
  reg [START_W-1:0] c_pc_reg[0:LANES-1];
  reg [PTR_W-1:0] c_ptr_reg[0:LANES-1];

  // facts of each lane, formed in D1 and registered with it
  wire [SLOT_W-1:0] d1_slot[0:LANES-1];
  wire [START_W-1:0] d1_pc[0:LANES-1];
  wire [LANES-1:0] d1_first;
  wire [LANES-1:0] d1_named;
  reg [OFF_W:0] d1_end[0:LANES-1];
  reg [CFI_W-1:0] d1_kind[0:LANES-1];
  reg [START_W-1:0] d1_target[0:LANES-1];
  reg [LANES-1:0] d1_backward;
  reg [OFF_W:0] c_end_reg[0:LANES-1];
  reg [START_W-1:0] c_target_reg[0:LANES-1];
  reg [START_W-OFF_W-1:0] c_window_next_reg[0:LANES-1];
  reg [PTR_W-1:0] c_ptr_next_reg[0:LANES-1];
  reg [LANES-1:0] c_backward_reg;
  reg [LANES-1:0] c_skip_reg;

  wire [LANES-1:0] unused_lane;
  reg [LANES-1:0] unused_target;

  always @* begin : d1_lane_facts
    integer k;
    reg [IMM_W-1:0] imm;
    reg [VA_W-1:0] sum;
    for (k = 0; k < LANES; k = k + 1) begin
      d1_end[k] = {1'b0, d1_slot[k][OFF_W-1:0]} + {{OFF_W{1'b0}}, !d1_slot[k][S_RVC]};
      d1_kind[k] = d1_slot[k][S_CFI+:CFI_W];
      imm = d1_slot[k][S_IMM+:IMM_W];
      sum = {d1_pc[k], 1'b0} + {{(VA_W - IMM_W) {imm[IMM_W-1]}}, imm};
      d1_target[k] = sum[VA_W-1:1];
      unused_target[k] = sum[0];
      d1_backward[k] = (d1_kind[k] == `HF_CFI_BR || d1_kind[k] == `HF_CFI_JAL) &&
          (imm[IMM_W-1] || imm == {IMM_W{1'b0}});
    end
  end

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      wire [UOP_W-1:0] uop = lane_uop[UOP_W*gl+:UOP_W];
      wire [PTR_W-1:0] ptr = uop[`HF_UOP_FTQ_LSB+:PTR_W];
      wire named_now = rd_valid && (rd_all || !younger(rd_ptr, ptr));
      wire dropped_now = dropped(ptr);
      wire same_block = ptr == lane_uop[`HF_UOP_FTQ_LSB+:PTR_W];
      wire [SLOT_W-1:0] slot = {
        uop[UOP_W-1:`HF_UOP_PRED_TAKEN+1], uop[`HF_UOP_PRED_TAKEN-1:`HF_UOP_OP_LSB], uop[OFF_W:1]
      };

      assign unused_lane[gl] = uop[0];
      assign d1_slot[gl] = slot;
      assign d1_pc[gl] = uop[VA_W-1:1];
      assign d1_first[gl] = same_block;
      assign d1_named[gl] = named_now;

      always @(posedge clk) begin
        if (!rst_n || fence_hold) begin
          c_valid_reg[gl] <= 1'b0;
        end else begin
          c_valid_reg[gl] <= lane_valid[gl];
        end
      end

      always @(posedge clk) begin
        if (lane_valid[gl]) begin
          c_named_reg[gl] <= named_now;
          c_dropped_reg[gl] <= dropped_now;
          c_taken_reg[gl] <= uop[`HF_UOP_PRED_TAKEN];
          c_start_reg[gl] <= lane_start[OFF_W*gl+:OFF_W];
          c_slot_reg[gl] <= slot;
          c_pc_reg[gl] <= uop[VA_W-1:1];
          c_ptr_reg[gl] <= ptr;
          c_end_reg[gl] <= d1_end[gl];
          c_target_reg[gl] <= d1_target[gl];
          c_window_next_reg[gl] <= d1_pc[gl][START_W-1:OFF_W] + 1'b1;
          c_ptr_next_reg[gl] <= ptr_next(ptr);
          c_backward_reg[gl] <= d1_backward[gl];
          c_skip_reg[gl] <= slot[OFF_W-1:0] != lane_start[OFF_W*gl+:OFF_W];
        end
      end

      assign c_pc[START_W*gl+:START_W] = c_pc_reg[gl];
      assign c_target[START_W*gl+:START_W] = c_target_reg[gl];
      assign c_start[START_W*gl+:START_W] = {c_pc_reg[gl][START_W-1:OFF_W], c_start_reg[gl]};
    end
  endgenerate

  assign c_valid = c_valid_reg;
  assign c_taken = c_taken_reg;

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

  // Segments: the lanes of lane 0's block, then those of the block after it. They are
  // formed in D1 from the lanes entering C, so that C starts the capture rules from flops.
  reg [LANES-1:0] d1_lanes_of[0:1];
  reg [1:0] d1_any;
  reg [1:0] d1_last;
  reg [1:0] d1_fault;
  reg [1:0] d1_named_seg;
  reg [1:0] d1_second;
  reg [LANE_W-1:0] d1_lo[0:1];
  reg [LANE_W-1:0] d1_hi[0:1];
  reg [LANE_CNT_W-1:0] d1_count[0:1];
  reg [PARCELS-1:0] d1_cfi_end[0:1];
  reg [1:0] d1_jal_valid;
  reg [OFF_W-1:0] d1_jal_end[0:1];

  always @* begin : d1_segments
    integer s;
    integer k;
    for (k = 0; k < LANES; k = k + 1) begin
      d1_lanes_of[0][k] = lane_valid[k] && lane_valid[0] && d1_first[k];
      d1_lanes_of[1][k] = lane_valid[k] && !d1_lanes_of[0][k];
    end
    for (s = 0; s < 2; s = s + 1) begin
      d1_any[s] = |d1_lanes_of[s];
      d1_last[s] = |(d1_lanes_of[s] & lane_last);
      d1_fault[s] = 1'b0;
      d1_named_seg[s] = |(d1_lanes_of[s] & d1_named);
      d1_lo[s] = {LANE_W{1'b0}};
      d1_hi[s] = {LANE_W{1'b0}};
      d1_count[s] = {LANE_CNT_W{1'b0}};
      d1_cfi_end[s] = {PARCELS{1'b0}};
      d1_jal_valid[s] = 1'b0;
      d1_jal_end[s] = {OFF_W{1'b0}};
      for (k = LANES - 1; k >= 0; k = k - 1) begin
        if (d1_lanes_of[s][k]) begin
          d1_lo[s] = k[LANE_W-1:0];
          d1_count[s] = d1_count[s] + 1'b1;
          if (d1_slot[k][S_XCPT]) begin
            d1_fault[s] = 1'b1;
          end
          if (d1_kind[k] != `HF_CFI_NONE && !d1_end[k][OFF_W]) begin
            d1_cfi_end[s][d1_end[k][OFF_W-1:0]] = 1'b1;
          end
          if ((d1_kind[k] == `HF_CFI_JAL || d1_kind[k] == `HF_CFI_CALL) && !d1_end[k][OFF_W]) begin
            d1_jal_valid[s] = 1'b1;
            d1_jal_end[s]   = d1_end[k][OFF_W-1:0];
          end
        end
      end
      for (k = 0; k < LANES; k = k + 1) begin
        if (d1_lanes_of[s][k]) begin
          d1_hi[s] = k[LANE_W-1:0];
        end
      end
      // a straddling transfer predicted taken is the exit of the block after it
      d1_second[s] = d1_last[s] && d1_end[d1_hi[s]][OFF_W] &&
          lane_uop[UOP_W*d1_hi[s]+`HF_UOP_PRED_TAKEN];
    end
  end

  // The segment registers clear with the lanes, and a segment with no lanes points its first
  // and last lane at lane 0, as the encoded lane numbers do.
  reg [LANES-1:0] lanes_of[0:1];
  reg [1:0] any;
  reg [1:0] last;
  reg [1:0] fault;
  reg [1:0] named;
  reg [1:0] second_of;
  reg [LANE_W-1:0] lo[0:1];
  reg [LANE_W-1:0] hi[0:1];
  reg [LANES-1:0] lo_sel[0:1];
  reg [LANES-1:0] hi_sel[0:1];
  reg [LANE_CNT_W-1:0] count[0:1];
  reg [PARCELS-1:0] cfi_end[0:1];
  reg [1:0] jal_valid;
  reg [OFF_W-1:0] jal_end[0:1];

  always @(posedge clk) begin : segment_regs
    integer s;
    for (s = 0; s < 2; s = s + 1) begin
      if (!rst_n || fence_hold) begin
        lanes_of[s] <= {LANES{1'b0}};
        lo[s] <= {LANE_W{1'b0}};
        hi[s] <= {LANE_W{1'b0}};
        lo_sel[s] <= {{LANES - 1{1'b0}}, 1'b1};
        hi_sel[s] <= {{LANES - 1{1'b0}}, 1'b1};
        count[s] <= {LANE_CNT_W{1'b0}};
        cfi_end[s] <= {PARCELS{1'b0}};
        jal_end[s] <= {OFF_W{1'b0}};
        any[s] <= 1'b0;
        last[s] <= 1'b0;
        fault[s] <= 1'b0;
        named[s] <= 1'b0;
        second_of[s] <= 1'b0;
        jal_valid[s] <= 1'b0;
      end else begin
        lanes_of[s] <= d1_lanes_of[s];
        lo[s] <= d1_lo[s];
        hi[s] <= d1_hi[s];
        lo_sel[s] <= {{LANES - 1{1'b0}}, 1'b1} << d1_lo[s];
        hi_sel[s] <= {{LANES - 1{1'b0}}, 1'b1} << d1_hi[s];
        count[s] <= d1_count[s];
        cfi_end[s] <= d1_cfi_end[s];
        jal_end[s] <= d1_jal_end[s];
        any[s] <= d1_any[s];
        last[s] <= d1_last[s];
        fault[s] <= d1_fault[s];
        named[s] <= d1_named_seg[s];
        second_of[s] <= d1_second[s];
        jal_valid[s] <= d1_jal_valid[s];
      end
    end
  end

  assign seg_any = any;
  assign seg_last = last;
  assign seg_fault = fault;
  assign seg_named = named;
  assign seg_jal_valid = jal_valid;

  // exit facts at the last lane and start facts at the first lane of each segment
  reg [OFF_W:0] hi_end[0:1];
  reg [1:0] hi_taken;
  reg [1:0] hi_backward;
  reg [START_W-1:0] hi_pc[0:1];
  reg [START_W-1:0] hi_target[0:1];
  reg [START_W-OFF_W-1:0] hi_window_next[0:1];
  reg [START_W-1:0] lo_pc[0:1];
  reg [OFF_W-1:0] lo_start[0:1];
  reg [1:0] lo_skip;
  reg [PTR_W-1:0] lo_ptr[0:1];
  reg [PTR_W-1:0] lo_ptr_next[0:1];
  reg [POS_W-1:0] lo_place[0:1];

  always @* begin : lane_selects
    integer s;
    integer k;
    for (s = 0; s < 2; s = s + 1) begin
      hi_end[s] = {OFF_W + 1{1'b0}};
      hi_taken[s] = 1'b0;
      hi_backward[s] = 1'b0;
      hi_pc[s] = {START_W{1'b0}};
      hi_target[s] = {START_W{1'b0}};
      hi_window_next[s] = {START_W - OFF_W{1'b0}};
      lo_pc[s] = {START_W{1'b0}};
      lo_start[s] = {OFF_W{1'b0}};
      lo_skip[s] = 1'b0;
      lo_ptr[s] = {PTR_W{1'b0}};
      lo_ptr_next[s] = {PTR_W{1'b0}};
      lo_place[s] = {POS_W{1'b0}};
      for (k = 0; k < LANES; k = k + 1) begin
        hi_end[s] = hi_end[s] | ({OFF_W + 1{hi_sel[s][k]}} & c_end_reg[k]);
        hi_taken[s] = hi_taken[s] | (hi_sel[s][k] && c_taken_reg[k]);
        hi_backward[s] = hi_backward[s] | (hi_sel[s][k] && c_backward_reg[k]);
        hi_pc[s] = hi_pc[s] | ({START_W{hi_sel[s][k]}} & c_pc_reg[k]);
        hi_target[s] = hi_target[s] | ({START_W{hi_sel[s][k]}} & c_target_reg[k]);
        hi_window_next[s] = hi_window_next[s] |
            ({START_W - OFF_W{hi_sel[s][k]}} & c_window_next_reg[k]);
        lo_pc[s] = lo_pc[s] | ({START_W{lo_sel[s][k]}} & c_pc_reg[k]);
        lo_start[s] = lo_start[s] | ({OFF_W{lo_sel[s][k]}} & c_start_reg[k]);
        lo_skip[s] = lo_skip[s] | (lo_sel[s][k] && c_skip_reg[k]);
        lo_ptr[s] = lo_ptr[s] | ({PTR_W{lo_sel[s][k]}} & c_ptr_reg[k]);
        lo_ptr_next[s] = lo_ptr_next[s] | ({PTR_W{lo_sel[s][k]}} & c_ptr_next_reg[k]);
        lo_place[s] = lo_place[s] | ({POS_W{lo_sel[s][k]}} & lane_place[k]);
      end
    end
  end

  wire [PTR_W-1:0] ptr_of[0:1];

  genvar gs;
  generate
    for (gs = 0; gs < 2; gs = gs + 1) begin : g_seg
      // A straddling transfer predicted taken is the exit of the block after it, which holds
      // no micro-op and follows the segment as a second record with the next pointer. Its
      // start is the window after the straddling micro-op's own.
      assign exit_dangle[gs] = hi_end[gs][OFF_W];
      assign exit_end[OFF_W*gs+:OFF_W] = hi_end[gs][OFF_W] ? {OFF_W{1'b1}} :
          hi_end[gs][OFF_W-1:0];
      assign exit_taken[gs] = hi_taken[gs] && !hi_end[gs][OFF_W];
      assign exit_predicted[gs] = hi_taken[gs];
      assign exit_backward[gs] = hi_backward[gs];
      assign exit_pc[START_W*gs+:START_W] = hi_pc[gs];
      assign exit_target[START_W*gs+:START_W] = hi_target[gs];
      assign seg_start[START_W*gs+:START_W] = {lo_pc[gs][START_W-1:OFF_W], lo_start[gs]};
      assign seg_skip[gs] = lo_skip[gs];
      assign seg_lanes[LANES*gs+:LANES] = lanes_of[gs];
      assign seg_lo_sel[LANES*gs+:LANES] = lo_sel[gs];
      assign seg_hi_sel[LANES*gs+:LANES] = hi_sel[gs];
      assign seg_lo[LANE_W*gs+:LANE_W] = lo[gs];
      assign seg_hi[LANE_W*gs+:LANE_W] = hi[gs];
      assign seg_count[LANE_CNT_W*gs+:LANE_CNT_W] = count[gs];
      assign seg_cfi_end[PARCELS*gs+:PARCELS] = cfi_end[gs];
      assign seg_jal_end[OFF_W*gs+:OFF_W] = jal_end[gs];
      assign seg_place[POS_W*gs+:POS_W] = lo_place[gs];
      assign seg_ptr[PTR_W*gs+:PTR_W] = ptr_of[gs];
      assign seg_end[PTR_W*gs+:PTR_W] = second_of[gs] ? lo_ptr_next[gs] : ptr_of[gs];
      assign exit_second[gs] = second_of[gs];
      assign second_start[START_W*gs+:START_W] = {hi_window_next[gs], {OFF_W{1'b0}}};
    end
  endgenerate

  // the pointer of a segment is that of its first lane
  assign ptr_of[0] = c_ptr_reg[0];
  assign ptr_of[1] = lo_ptr[1];

  // A lane that a redirect names and keeps, or that holds a fault, abandons the capture after
  // its own checks. A lane dropped in D1 and a tail that is not taken abandon it before them,
  // so neither a wrong path nor the code after a loop's last iteration sets the overflow tail.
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

  // A redirect that names these blocks or older ones abandons the capture at the end of
  // the cycle. It arrives late, so it never decides where the lanes of the cycle go. It names
  // either both blocks of the group, the second alone, or neither.
  assign seg_redirected = {
    rd_valid && (rd_all || !younger(rd_ptr, seg_end[PTR_W+:PTR_W])),
    rd_valid && (rd_all || !younger(rd_ptr, seg_end[0+:PTR_W]))
  };
  assign named_first = c_valid_reg[0] && rd_valid && (rd_all || !younger(rd_ptr, ptr_of[0]));
  assign named_second = any[1] && rd_valid && (rd_all || !younger(rd_ptr, ptr_of[1]));
  assign seg_dropped = {dropped(ptr_of[1]), dropped(ptr_of[0])};

  // block of the last lanes in C when it has no last lane yet, and whether it was named
  reg trail_reg;
  reg [PTR_W-1:0] trail_ptr_reg;
  reg trail_named_reg;

  wire named_trail = rd_valid && (rd_all || !younger(rd_ptr, trail_ptr_reg));

  // a block named while any of its lanes was in D1 or C is no trigger
  wire trail_continues = trail_reg && c_valid_reg[0] && c_ptr_reg[0] == trail_ptr_reg;
  assign block_named = {named[1], named[0] || (trail_continues && trail_named_reg)};

  wire last_seg = any[1];
  wire trail_open = any[last_seg] && !last[last_seg];
  wire trail_named_next = block_named[last_seg] || seg_redirected[last_seg];

  // a redirect that drops the block ends it, so lanes with its pointer later are a new block
  wire [PTR_W-1:0] trail_ptr_next = |c_valid_reg ? ptr_of[last_seg] : trail_ptr_reg;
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

  // Last loop-buffer block issued, which may still read its record. An issue is registered
  // on its own and stands for the pointer in the next cycle, when it is the newest.
  reg issued_valid_reg;
  reg [PTR_W-1:0] issued_ptr_reg;
  reg issue_new_reg;
  reg [PTR_W-1:0] issue_ptr_reg;
  wire issued_valid = issue_new_reg || issued_valid_reg;
  wire [PTR_W-1:0] issued_ptr = issue_new_reg ? issue_ptr_reg : issued_ptr_reg;

  // A trigger starts no capture while a younger loop-buffer block may read its record.
  assign supplied = {
    issued_valid && younger(issued_ptr, ptr_of[1]),
    issued_valid && younger(issued_ptr, ptr_of[0])
  };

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
      if ((seg_append[0] && lanes_of[0][k] || seg_append[1] && lanes_of[1][k]) && !discard) begin
        we[position[BANK_W-1:0]] = 1'b1;
      end
    end
  end

  assign bank_we = we;
  assign bank_waddr = waddr;
  assign bank_wdata = wdata;

endmodule
