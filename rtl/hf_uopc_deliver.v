`include "hf_defs.vh"

module hf_uopc_deliver (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fence_hold,
    input wire take,
    input wire [`HF_FTQ_PTR_W-1:0] take_ptr,
    input wire [`HF_VA_W-1:0] take_va,
    input wire [`HF_OFF_W-1:0] take_end,
    input wire [`HF_UC_BLOCK_UOPS-1:0] line_mask,
    input wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] line_uops,
    input wire [`HF_OFF_W-1:0] line_end,
    input wire line_skip,
    input wire line_dangle,
    input wire [`HF_PARCELS-1:0] line_cfi_end,
    input wire line_jal_valid,
    input wire [`HF_OFF_W-1:0] line_jal_end,
    input wire line_taken,
    input wire [`HF_VA_W-1:0] line_target,
    input wire head_skip,
    input wire head_forbid,
    input wire ue_final,
    input wire [`HF_OFF_W-1:0] ue_end,
    input wire ue_taken,
    input wire [`HF_VA_W-1:0] ue_target,
    input wire [`HF_CFI_W-1:0] ue_cfi,
    input wire un_final,
    input wire [`HF_OFF_W-1:0] un_end,
    input wire un_taken,
    input wire [`HF_VA_W-1:0] un_target,
    input wire [`HF_CFI_W-1:0] un_cfi,
    input wire f2_valid,
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input wire [`HF_OFF_W-1:0] f2_end,
    input wire f2_taken,
    input wire [`HF_VA_W-1:0] f2_target,
    input wire [`HF_CFI_W-1:0] f2_cfi,
    input wire decode_busy,
    input wire [3:0] d1_count,
    input wire pd_valid,
    input wire [`HF_FTQ_PTR_W-1:0] pd_ptr,
    input wire [5:0] queue_count,
    input wire [3:0] queue_show,
    input wire rename_ready,
    input wire outq_busy,
    input wire leave_open,
    output wire busy,
    output wire waiting,
    output wire pop,
    output wire pop_known,
    output wire fail,
    output wire dangle,
    output wire straddle_valid,
    output wire [`HF_FTQ_PTR_W-1:0] straddle_ptr,
    output wire [`HF_CFI_W-1:0] straddle_cfi,
    output wire [`HF_VA_W-1:0] straddle_target,
    output wire sw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] sw_ptr,
    output wire er_valid,
    output wire [`HF_FTQ_PTR_W-1:0] er_ptr,
    output wire [`HF_OFF_W-1:0] er_end,
    output wire er_taken,
    output wire [`HF_VA_W-1:0] er_target,
    output wire [`HF_CFI_W-1:0] er_cfi,
    output wire [`HF_UC_BLOCK_UOPS-1:0] out_valid,
    output reg [`HF_UC_BLOCK_UOPS*`HF_UOP_W-1:0] out_uop,
    output wire [`HF_UC_CNT_W-1:0] out_count,
    output wire [`HF_FTQ_PTR_W-1:0] out_ptr,
    output wire uw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] uw_ptr,
    output wire [`HF_BTB_SLOTS-1:0] uw_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] uw_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] uw_slot_cfi,
    output wire [`HF_BTB_SLOTS-1:0] uw_slot_rvc,
    output wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] uw_slot_target
);

  localparam UOPS = `HF_UC_BLOCK_UOPS;
  localparam SLOT_W = `HF_UC_SLOT_W;
  localparam UOP_W = `HF_UOP_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam CNT_W = `HF_UC_CNT_W;
  localparam PARCELS = `HF_PARCELS;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam BASE_W = VA_W - `HF_WIN_OFF_W;
  localparam IMM_W = `HF_UOP_IMM_W;
  localparam QUEUE_DEPTH = `HF_UOPQ_DEPTH;
  localparam [OFF_W-1:0] LAST = {OFF_W{1'b1}};
  localparam IDX_W = `HF_FTQ_IDX_W;
  localparam [IDX_W-1:0] LAST_INDEX = `HF_FTQ_DEPTH - 1;

  // stored slot fields
  localparam S_PARCEL = 0;
  localparam S_OP = OFF_W;
  localparam S_RVC = S_OP + `HF_UOP_RVC - `HF_UOP_OP_LSB;
  localparam S_CFI = S_OP + `HF_UOP_CFI_LSB - `HF_UOP_OP_LSB;
  localparam S_IMM = S_OP + `HF_UOP_IMM_LSB - `HF_UOP_OP_LSB;
  localparam S_HIGH = S_OP + `HF_UOP_PRED_TAKEN - `HF_UOP_OP_LSB;

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"
  `include "hf_cfi_stack.vh"

  wire unused_offset = ^take_va[`HF_WIN_OFF_W-1:0];

  function automatic [OFF_W:0] slot_last;
    input [SLOT_W-1:0] stored;
    begin
      slot_last = {1'b0, stored[S_PARCEL+:OFF_W]} + {{OFF_W{1'b0}}, !stored[S_RVC]};
    end
  endfunction

  // one-hot picks of the first two set bits, from reductions rather than a running count
  function automatic [SLOTS*UOPS-1:0] first_two;
    input [UOPS-1:0] bits;
    integer j;
    reg [UOPS-1:0] one_before;
    reg [UOPS-1:0] two_before;
    begin
      for (j = 0; j < UOPS; j = j + 1) begin
        one_before[j] = |(bits & ~({UOPS{1'b1}} << j));
      end
      for (j = 0; j < UOPS; j = j + 1) begin
        two_before[j] = |(bits & one_before & ~({UOPS{1'b1}} << j));
      end
      first_two = {bits & one_before & ~two_before, bits & ~one_before};
    end
  endfunction

  // The exit target for the end fetch saw, so that the check at delivery needs no adder.
  // A line that ends at a jump before that end gives the jump's target instead.
  wire [BASE_W-1:0] take_base = take_va[VA_W-1:`HF_WIN_OFF_W];
  wire line_jump = line_jal_valid && line_jal_end == line_end && !line_dangle;
  wire use_jump = line_jump && take_end > line_end;
  reg fetch_found;
  reg fetch_direct;
  reg [OFF_W-1:0] fetch_parcel;
  reg [IMM_W-1:0] fetch_imm;
  reg [CFI_W-1:0] jump_kind;
  reg [OFF_W-1:0] jump_parcel;
  reg [IMM_W-1:0] jump_imm;

  // One slot per instruction, so at most one slot ends at a given parcel and the
  // selects below are AND-OR trees rather than priority chains.
  reg [UOPS-1:0] at_fetch_end;
  reg [UOPS-1:0] at_line_end;
  reg [UOPS-1:0] at_straddle;
  reg [UOPS-1:0] is_cfi;

  always @* begin : slot_ends
    integer j;
    reg [SLOT_W-1:0] slot;
    reg [OFF_W:0] last;
    for (j = 0; j < UOPS; j = j + 1) begin
      slot = line_uops[SLOT_W*j+:SLOT_W];
      last = slot_last(slot);
      at_fetch_end[j] = line_mask[j] && last == {1'b0, take_end};
      at_line_end[j] = line_mask[j] && last == {1'b0, line_end};
      at_straddle[j] = line_mask[j] && last == {1'b1, {OFF_W{1'b0}}};
      is_cfi[j] = line_mask[j] && slot[S_CFI+:CFI_W] != `HF_CFI_NONE && !last[OFF_W];
    end
  end

  always @* begin : exit_scan
    integer j;
    reg [CFI_W-1:0] kind;
    fetch_found = |at_fetch_end;
    fetch_direct = 1'b0;
    fetch_parcel = {OFF_W{1'b0}};
    fetch_imm = {IMM_W{1'b0}};
    jump_kind = `HF_CFI_NONE;
    jump_parcel = {OFF_W{1'b0}};
    jump_imm = {IMM_W{1'b0}};
    for (j = 0; j < UOPS; j = j + 1) begin
      kind = line_uops[SLOT_W*j+S_CFI+:CFI_W];
      fetch_direct = fetch_direct || (at_fetch_end[j] &&
          (kind == `HF_CFI_BR || kind == `HF_CFI_JAL || kind == `HF_CFI_CALL));
      fetch_parcel = fetch_parcel | ({OFF_W{at_fetch_end[j]}} & line_uops[SLOT_W*j+S_PARCEL+:OFF_W]);
      fetch_imm = fetch_imm | ({IMM_W{at_fetch_end[j]}} & line_uops[SLOT_W*j+S_IMM+:IMM_W]);
      jump_kind = jump_kind | ({CFI_W{at_line_end[j]}} & kind);
      jump_parcel = jump_parcel | ({OFF_W{at_line_end[j]}} & line_uops[SLOT_W*j+S_PARCEL+:OFF_W]);
      jump_imm = jump_imm | ({IMM_W{at_line_end[j]}} & line_uops[SLOT_W*j+S_IMM+:IMM_W]);
    end
  end

  wire exit_found = use_jump || fetch_found;
  wire exit_direct = use_jump || fetch_direct;
  wire [OFF_W-1:0] exit_end = use_jump ? line_end : take_end;
  wire [OFF_W-1:0] exit_parcel = use_jump ? jump_parcel : fetch_parcel;
  wire [IMM_W-1:0] exit_imm = use_jump ? jump_imm : fetch_imm;
  wire [VA_W-1:0] exit_target;

  hf_uopc_target u_exit_target (
      .base(take_base),
      .parcel(exit_parcel),
      .imm(exit_imm),
      .target(exit_target)
  );

  // The first two transfers of the line are the exits F2 can predict for the block, so
  // their targets are added here too and a final end other than the one fetch saw
  // (a micro-BTB miss) is checked at delivery without failing the block.
  reg [SLOTS-1:0] alt_valid;
  reg [SLOTS*OFF_W-1:0] alt_end;
  reg [SLOTS-1:0] alt_direct;
  reg [SLOTS*OFF_W-1:0] alt_parcel;
  reg [SLOTS*IMM_W-1:0] alt_imm;
  wire [SLOTS*VA_W-1:0] alt_target;

  // first and second control transfers of the line, one-hot
  wire [SLOTS*UOPS-1:0] alt_pick = first_two(is_cfi);

  always @* begin : alt_scan
    integer j;
    integer k;
    reg [OFF_W-1:0] last;
    reg pick;
    alt_end = {SLOTS * OFF_W{1'b0}};
    alt_direct = {SLOTS{1'b0}};
    alt_parcel = {SLOTS * OFF_W{1'b0}};
    alt_imm = {SLOTS * IMM_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      alt_valid[k] = |alt_pick[UOPS*k+:UOPS];
      for (j = 0; j < UOPS; j = j + 1) begin
        last = line_uops[SLOT_W*j+S_PARCEL+:OFF_W] + {{(OFF_W - 1) {1'b0}},
            !line_uops[SLOT_W*j+S_RVC]};
        pick = alt_pick[UOPS*k+j];
        alt_end[OFF_W*k+:OFF_W] = alt_end[OFF_W*k+:OFF_W] | ({OFF_W{pick}} & last);
        alt_direct[k] = alt_direct[k] || (pick && line_uops[SLOT_W*j+S_CFI+:CFI_W] <= `HF_CFI_CALL);
        alt_parcel[OFF_W*k+:OFF_W] = alt_parcel[OFF_W*k+:OFF_W] |
            ({OFF_W{pick}} & line_uops[SLOT_W*j+S_PARCEL+:OFF_W]);
        alt_imm[IMM_W*k+:IMM_W] = alt_imm[IMM_W*k+:IMM_W] | ({IMM_W{pick}} & line_uops[SLOT_W*j+S_IMM+:IMM_W]);
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_alt
      hf_uopc_target u_alt_target (
          .base(take_base),
          .parcel(alt_parcel[OFF_W*g+:OFF_W]),
          .imm(alt_imm[IMM_W*g+:IMM_W]),
          .target(alt_target[VA_W*g+:VA_W])
      );
    end
  endgenerate

  // the 32-bit instruction at parcel 15 of a line that ends with a first half
  reg  [CFI_W-1:0] line_straddle_cfi;
  reg  [IMM_W-1:0] line_straddle_imm;
  wire [ VA_W-1:0] line_straddle_target;

  always @* begin : straddle_scan
    integer j;
    line_straddle_cfi = `HF_CFI_NONE;
    line_straddle_imm = {IMM_W{1'b0}};
    for (j = 0; j < UOPS; j = j + 1) begin
      line_straddle_cfi = line_straddle_cfi | ({CFI_W{at_straddle[j]}} & line_uops[SLOT_W*j+S_CFI+:CFI_W]);
      line_straddle_imm = line_straddle_imm | ({IMM_W{at_straddle[j]}} & line_uops[SLOT_W*j+S_IMM+:IMM_W]);
    end
  end

  hf_uopc_target u_straddle_target (
      .base(take_base),
      .parcel(LAST),
      .imm(line_straddle_imm),
      .target(line_straddle_target)
  );

  // delivery stage
  reg valid_reg;
  reg [PTR_W-1:0] ptr_reg;
  reg [BASE_W-1:0] base_reg;
  reg [OFF_W-1:0] exit_end_reg;
  reg jump_reg;
  reg [CFI_W-1:0] jump_kind_reg;
  reg [UOPS-1:0] mask_reg;
  reg [UOPS*SLOT_W-1:0] uops_reg;
  reg [OFF_W-1:0] line_end_reg;
  reg skip_reg;
  reg dangle_reg;
  reg [PARCELS-1:0] cfi_end_reg;
  reg jal_valid_reg;
  reg [OFF_W-1:0] jal_end_reg;
  reg exit_found_reg;
  reg exit_direct_reg;
  reg [VA_W-1:0] exit_target_reg;
  reg [SLOTS-1:0] alt_valid_reg;
  reg [SLOTS*OFF_W-1:0] alt_end_reg;
  reg [SLOTS-1:0] alt_direct_reg;
  reg [SLOTS*VA_W-1:0] alt_target_reg;
  reg [CFI_W-1:0] straddle_cfi_reg;
  reg [VA_W-1:0] straddle_target_reg;
  reg last_straddle_reg;
  reg [PTR_W-1:0] last_straddle_ptr_reg;
  reg [CFI_W-1:0] last_straddle_cfi_reg;
  reg [VA_W-1:0] last_straddle_target_reg;

  function automatic [PTR_W-1:0] ptr_next;
    input [PTR_W-1:0] ptr;
    begin
      ptr_next = ptr[IDX_W-1:0] == LAST_INDEX ? {~ptr[PTR_W-1], {IDX_W{1'b0}}} : ptr + 1'b1;
    end
  endfunction

  // Final end, direction and target of the block and of the block after it, registered
  // at take from F2 or the FTQ entry (read at the taken pointer) and then from F2.
  reg final_valid_reg;
  reg [OFF_W-1:0] final_end_reg;
  reg final_taken_reg;
  reg [VA_W-1:0] final_target_reg;
  reg [CFI_W-1:0] final_cfi_reg;
  reg next_valid_reg;
  reg next_exit_reg;
  reg [VA_W-1:0] next_target_reg;
  reg [CFI_W-1:0] next_cfi_reg;

  wire [PTR_W-1:0] next_ptr = ptr_next(ptr_reg);
  wire [PTR_W-1:0] take_next_ptr = ptr_next(take_ptr);
  wire f2_here = f2_valid && f2_ptr == ptr_reg;
  wire f2_next_match = f2_ptr == next_ptr;
  wire f2_next_here = f2_valid && f2_next_match;
  wire f2_take_here = f2_valid && f2_ptr == take_ptr;
  wire f2_take_next = f2_valid && f2_ptr == take_next_ptr;
  wire f2_exit = f2_taken && f2_end == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      final_valid_reg <= 1'b0;
      next_valid_reg  <= 1'b0;
    end else if (take) begin
      final_valid_reg <= f2_take_here || ue_final;
      next_valid_reg  <= (f2_take_next || un_final) && !dropped(take_next_ptr);
    end else begin
      if (f2_here) begin
        final_valid_reg <= 1'b1;
      end
      if (dropped(next_ptr)) begin
        next_valid_reg <= 1'b0;
      end else if (f2_next_here) begin
        next_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take ? f2_take_here || ue_final : f2_here) begin
      final_end_reg <= take && !f2_take_here ? ue_end : f2_end;
      final_taken_reg <= take && !f2_take_here ? ue_taken : f2_taken;
      final_target_reg <= take && !f2_take_here ? ue_target : f2_target;
      final_cfi_reg <= take && !f2_take_here ? ue_cfi : f2_cfi;
    end
    if (take ? f2_take_next || un_final : f2_next_here) begin
      next_exit_reg   <= take && !f2_take_next ? un_taken && un_end == 0 : f2_exit;
      next_target_reg <= take && !f2_take_next ? un_target : f2_target;
      next_cfi_reg    <= take && !f2_take_next ? un_cfi : f2_cfi;
    end
  end

  wire final_known = final_valid_reg;
  wire [OFF_W-1:0] final_end = final_end_reg;
  wire final_taken = final_taken_reg;
  wire [VA_W-1:0] final_target = final_target_reg;

  // The next block predicts a straddling transfer at its parcel 0, so a block that keeps
  // its first half waits for that block's final prediction. That prediction is taken
  // from F2 in the cycle F2 writes it, which is the delivery cycle of a redirect target
  // at a straddle, so this path from the F2 inputs to the queue write is kept.

  // The checks are formed once with the F2 prediction and once with the registered one,
  // and f2_valid, which follows this cycle's redirect, picks between them at the outputs.
  wire next_exit = f2_next_here ? f2_exit : next_exit_reg;
  wire straddle_kept = dangle_reg && final_end == LAST;
  wire straddle_direct = straddle_cfi_reg == `HF_CFI_BR || straddle_cfi_reg == `HF_CFI_JAL ||
      straddle_cfi_reg == `HF_CFI_CALL;
  wire straddle_jump = straddle_cfi_reg == `HF_CFI_JAL || straddle_cfi_reg == `HF_CFI_CALL;
  wire straddle_wrong_held = straddle_kept && (next_exit_reg ?
      straddle_cfi_reg == `HF_CFI_NONE ||
      (straddle_direct && straddle_target_reg != next_target_reg) ||
      stack_op(straddle_cfi_reg) != stack_op(next_cfi_reg) : straddle_jump);
  wire straddle_taken = straddle_kept && next_exit;

  // a not-taken block cut short must end where an instruction of the line ends
  reg end_found;
  reg [CFI_W-1:0] end_kind;

  always @* begin : end_scan
    integer j;
    end_found = 1'b0;
    end_kind = `HF_CFI_NONE;
    for (j = 0; j < UOPS; j = j + 1) begin
      if (mask_reg[j] && slot_last(uops_reg[SLOT_W*j+:SLOT_W]) == {1'b0, final_end}) begin
        end_found = 1'b1;
        end_kind = uops_reg[SLOT_W*j+S_CFI+:CFI_W];
      end
    end
  end

  wire cut_inside = !final_taken && final_end != LAST && !end_found;

  // the exit of a block that starts one parcel in after a straddle was checked with its line
  wire skip_exit = skip_reg && final_taken && final_end == 0;

  reg [UOPS-1:0] keep;
  reg [CNT_W-1:0] keep_count;

  // checks against the final prediction
  wire covered = final_end <= line_end_reg;
  wire bogus = final_taken && !cfi_end_reg[final_end] && !skip_exit;
  wire jump_before = jal_valid_reg && (jal_end_reg < final_end ||
      (!final_taken && jal_end_reg == final_end));

  // exit at the end fetch saw, or at either of the line's first two transfers
  reg alt_exit;

  always @* begin : alt_match
    integer k;
    alt_exit = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (alt_valid_reg[k] && alt_end_reg[OFF_W*k+:OFF_W] == final_end &&
          (!alt_direct_reg[k] || alt_target_reg[VA_W*k+:VA_W] == final_target)) begin
        alt_exit = 1'b1;
      end
    end
  end

  wire fetch_exit = final_end == exit_end_reg && exit_found_reg &&
      !(exit_direct_reg && exit_target_reg != final_target);
  wire target_wrong = final_taken && !skip_exit && !fetch_exit && !alt_exit;
  wire op_wrong = final_taken && !skip_exit && end_kind != `HF_CFI_NONE &&
      stack_op(end_kind) != stack_op(final_cfi_reg);

  // A line that ends at a jump before the final end is delivered up to the jump and
  // redirects the block there, so the checks above do not apply to it.
  reg jump_alt_found;
  reg [VA_W-1:0] jump_alt_target;

  always @* begin : jump_match
    integer k;
    jump_alt_found  = 1'b0;
    jump_alt_target = {VA_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (alt_valid_reg[k] && alt_end_reg[OFF_W*k+:OFF_W] == line_end_reg) begin
        jump_alt_found  = 1'b1;
        jump_alt_target = alt_target_reg[VA_W*k+:VA_W];
      end
    end
  end

  wire jump_cut = jump_reg && (line_end_reg < final_end ||
      (line_end_reg == final_end && !final_taken));
  wire jump_at_exit = exit_found_reg && exit_end_reg == line_end_reg;
  wire jump_known = jump_at_exit || jump_alt_found;
  wire [VA_W-1:0] jump_target = jump_at_exit ? exit_target_reg : jump_alt_target;
  wire [OFF_W-1:0] block_end = jump_cut ? line_end_reg : final_end;
  wire block_taken = jump_cut || final_taken;

  // A loop-buffer record was matched to the FTQ entry at IF0, and an override since
  // then may have changed the block's end, direction or target.
  wire record_wrong;

  generate
    if (`HF_LB_UOPS != 0) begin : g_record
      reg taken_reg;
      reg [VA_W-1:1] target_reg;

      always @(posedge clk) begin
        if (take) begin
          taken_reg  <= line_taken;
          target_reg <= line_target[VA_W-1:1];
        end
      end

      wire unused_target = line_target[0];

      assign record_wrong = final_end != line_end_reg || final_taken != taken_reg ||
          (final_taken && final_target[VA_W-1:1] != target_reg);
    end else begin : g_no_record
      wire unused_record = line_taken ^ (^line_target);

      assign record_wrong = 1'b0;
    end
  endgenerate

  // A straddle held in predecode needs this window from the icache. Fetch's skip
  // expectation is taken at take unless the block before leaves the stage in that cycle,
  // when the stage's own straddle record gives it.
  reg head_skip_reg;
  wire forbid;
  wire leave_clear;
  wire skip_expected = head_skip_reg || (last_straddle_reg && last_straddle_ptr_reg == ptr_reg);
  wire straddle_ok = !forbid && skip_reg == skip_expected;
  wire checks_common = !record_wrong && (jump_cut ? jump_known && straddle_ok :
      covered && !bogus && !jump_before && !target_wrong && !op_wrong && straddle_ok &&
      !cut_inside);
  wire checks_ok_held = checks_common && (jump_cut || !straddle_wrong_held);

  // With the F2 prediction the straddle check is split, so that the target compare, its
  // deepest term, enters last.
  wire straddle_open = straddle_kept && !jump_cut;
  wire straddle_wrong_kind = straddle_open && (f2_exit ? straddle_cfi_reg == `HF_CFI_NONE ||
      stack_op(straddle_cfi_reg) != stack_op(f2_cfi) : straddle_jump);
  wire straddle_target_checked = straddle_open && f2_exit && straddle_direct;
  wire straddle_target_wrong = straddle_target_checked && straddle_target_reg != f2_target;
  wire checks_ok_kind = checks_common && !straddle_wrong_kind;

  // A redirect that keeps this block does not hold it. Only an override can name it
  // and keep it, and its end, direction and target are those F2 wrote the cycle before.
  wire stage_dropped = dropped(ptr_reg);
  wire quiet = !stage_dropped && !fence_hold;
  wire ready_f2 = valid_reg && final_known;
  wire ready_held = ready_f2 && (!straddle_kept || next_valid_reg);
  wire write_ready_kind = ready_f2 && checks_ok_kind && leave_clear;
  wire write_ready_held = ready_held && checks_ok_held && leave_clear;
  wire fail_f2 = ready_f2 && quiet && (!checks_ok_kind || straddle_target_wrong);
  wire fail_held = ready_held && quiet && !checks_ok_held;

  // f2_next_here, with f2_valid last
  wire write_ready_f2 = write_ready_kind && !straddle_target_wrong;
  wire write_ready_match = f2_next_match ? write_ready_f2 : write_ready_held;
  wire fail_match = f2_next_match ? fail_f2 : fail_held;
  wire write_ready = f2_valid ? write_ready_match : write_ready_held;

  assign busy = valid_reg;
  // the held block cannot leave in this cycle, known from flops alone
  wire wait_clear;

  assign waiting = valid_reg && (!wait_clear || !final_valid_reg);
  assign pop = write_ready && quiet;
  assign fail = f2_valid ? fail_match : fail_held;
  assign dangle = straddle_kept;

  generate
    if (`HF_LB_UOPS != 0) begin : g_leave
      // The block leaves into the write queue of hf_uopc, behind older blocks in the
      // decoders. It waits only while fetch has a window queued for predecode, because
      // a straddle in that window may need this block's window from the icache, and the
      // forbid follows predecode in the same cycle. Every operand is a register.
      wire unused_drain = ^{decode_busy, d1_count, queue_count, queue_show, rename_ready, take};

      assign forbid = head_forbid;
      assign leave_clear = leave_open && !outq_busy;
      assign wait_clear = !outq_busy;

      // The block leaves unless a redirect or a fence drops it, known without the F2 inputs
      // and the drop broadcast. A straddle kept at the block's end counts once the next
      // block's final prediction is held here, because F2 writes that block only once until
      // a redirect drops it.
      assign pop_known = ready_held && checks_ok_held && leave_clear;
    end else begin : g_drain
      // While the stage holds a block, fetch passes no older block to the decoders, so they
      // only drain and the decoder state of the cycle before is safe to use.
      reg forbid_reg;
      reg decode_busy_reg;
      reg room_reg;
      reg [CNT_W-1:0] line_count_reg;
      reg [CNT_W-1:0] take_count;
      wire unused_queue = outq_busy ^ leave_open;

      always @* begin : count_line
        integer j;
        take_count = {CNT_W{1'b0}};
        for (j = 0; j < UOPS; j = j + 1) begin
          take_count = take_count + {{(CNT_W - 1) {1'b0}}, line_mask[j]};
        end
      end

      always @(posedge clk) begin
        if (take) begin
          line_count_reg <= take_count;
        end
      end

      // Room in the next cycle, counted after this cycle's writes by the stage or D1 and
      // rename reads. The group rename is shown is known from queue registers, so both
      // answers are formed ahead and the late rename ready only selects one. Lanes of D1
      // that a redirect drops are counted too.
      wire [CNT_W-1:0] next_count = take ? take_count : line_count_reg;
      wire [CNT_W-1:0] written_count = write_ready ? keep_count : {CNT_W{1'b0}};
      wire [6:0] room_need = {1'b0, queue_count} + {{(7 - CNT_W) {1'b0}}, written_count} +
          {3'd0, d1_count} + {{(7 - CNT_W) {1'b0}}, next_count};
      wire [6:0] read_limit = QUEUE_DEPTH[6:0] + {3'd0, queue_show};
      wire room_kept = room_need <= QUEUE_DEPTH;
      wire room_read = room_need <= read_limit;

      always @(posedge clk) begin
        if (!rst_n) begin
          decode_busy_reg <= 1'b1;
          forbid_reg <= 1'b1;
          room_reg <= 1'b0;
        end else begin
          decode_busy_reg <= decode_busy;
          forbid_reg <= head_forbid;
          room_reg <= rename_ready ? room_read : room_kept;
        end
      end

      assign forbid = forbid_reg;
      assign leave_clear = !decode_busy_reg && room_reg;
      assign wait_clear = leave_clear;
      assign pop_known = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (take) begin
      head_skip_reg <= head_skip && !pop;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      valid_reg <= 1'b0;
    end else if (take) begin
      valid_reg <= !dropped(take_ptr);
    end else if (pop || fail || stage_dropped) begin
      valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin : load
    if (take) begin
      ptr_reg <= take_ptr;
      base_reg <= take_base;
      exit_end_reg <= exit_end;
      jump_reg <= line_jump;
      jump_kind_reg <= jump_kind;
      mask_reg <= line_mask;
      uops_reg <= line_uops;
      line_end_reg <= line_end;
      skip_reg <= line_skip;
      dangle_reg <= line_dangle;
      cfi_end_reg <= line_cfi_end;
      jal_valid_reg <= line_jal_valid;
      jal_end_reg <= line_jal_end;
      exit_found_reg <= exit_found;
      exit_direct_reg <= exit_direct;
      exit_target_reg <= exit_target;
      alt_valid_reg <= alt_valid;
      alt_end_reg <= alt_end;
      alt_direct_reg <= alt_direct;
      alt_target_reg <= alt_target;
      straddle_cfi_reg <= line_straddle_cfi;
      straddle_target_reg <= line_straddle_target;
    end
  end

  // micro-ops up to the final end, rebuilt with pc, ftq pointer and exit flag

  always @* begin : rebuild
    integer j;
    reg [SLOT_W-1:0] slot;
    reg exit_flag;
    for (j = 0; j < UOPS; j = j + 1) begin
      slot = uops_reg[SLOT_W*j+:SLOT_W];
      keep[j] = mask_reg[j] && slot[S_PARCEL+:OFF_W] <= block_end;
      exit_flag = (block_taken && slot_last(slot) == {1'b0, block_end}) ||
          (straddle_taken && slot_last(slot) == {1'b1, {OFF_W{1'b0}}});
      out_uop[UOP_W*j+:UOP_W] = {
        slot[SLOT_W-1:S_HIGH],
        exit_flag,
        slot[S_HIGH-1:S_OP],
        ptr_reg,
        base_reg,
        slot[S_PARCEL+:OFF_W],
        1'b0
      };
    end
  end

  assign out_valid = pop ? keep : {UOPS{1'b0}};
  // The slots of a line are in program order, so the kept ones form a prefix and their
  // count is encoded from the last kept slot rather than added up.
  always @* begin : count_kept
    integer j;
    keep_count = {CNT_W{1'b0}};
    for (j = 0; j < UOPS; j = j + 1) begin
      if (keep[j] && (j == UOPS - 1 || !keep[j+1])) begin
        keep_count = keep_count | (j[CNT_W-1:0] + 1'b1);
      end
    end
  end

  assign out_count = pop ? keep_count : {CNT_W{1'b0}};
  assign out_ptr = ptr_reg;

  // early redirect of a block cut at its jump, raised as predecode raises it
  reg er_valid_reg;
  reg [PTR_W-1:0] er_ptr_reg;
  reg [OFF_W-1:0] er_end_reg;
  reg [VA_W-1:0] er_target_reg;
  reg [CFI_W-1:0] er_cfi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      er_valid_reg <= 1'b0;
    end else begin
      er_valid_reg <= pop && jump_cut;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      er_ptr_reg <= ptr_reg;
      er_end_reg <= line_end_reg;
      er_target_reg <= jump_target;
      er_cfi_reg <= jump_kind_reg;
    end
  end

  assign er_valid = er_valid_reg;
  assign er_ptr = er_ptr_reg;
  assign er_end = er_end_reg;
  assign er_taken = 1'b1;
  assign er_target = er_target_reg;
  assign er_cfi = er_cfi_reg;

  // Straddling transfer of the last block delivered, kept for the block after it on either
  // path. The record names that block, because the fetch buffer's direction of the
  // delivered block is the one predicted at F0. The record also ends when that block
  // reaches the predecode record register, so that a block fetched through the icache
  // does not leave it to a later block with the same pointer.
  wire straddle_used = pd_valid && pd_ptr == last_straddle_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      last_straddle_reg <= 1'b0;
      last_straddle_cfi_reg <= `HF_CFI_NONE;
    end else if (pop) begin
      last_straddle_reg <= straddle_kept;
      last_straddle_cfi_reg <= straddle_kept ? straddle_cfi_reg : `HF_CFI_NONE;
    end else if (dropped(last_straddle_ptr_reg) || straddle_used) begin
      last_straddle_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pop && straddle_kept) begin
      last_straddle_ptr_reg <= next_ptr;
      last_straddle_target_reg <= straddle_target_reg;
    end
  end

  assign straddle_valid = last_straddle_reg;
  assign straddle_ptr = last_straddle_ptr_reg;
  assign straddle_cfi = last_straddle_cfi_reg;
  assign straddle_target = last_straddle_target_reg;

  // The next block may be redirected before predecode sees it, so the transfer is written
  // into its FTQ entry now and again with the rest of its transfers later.
  reg sw_valid_reg;
  reg [PTR_W-1:0] sw_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sw_valid_reg <= 1'b0;
    end else begin
      sw_valid_reg <= pop && straddle_kept && straddle_cfi_reg != `HF_CFI_NONE;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      sw_ptr_reg <= next_ptr;
    end
  end

  assign sw_valid = sw_valid_reg;
  assign sw_ptr   = sw_ptr_reg;

  // first two control transfers of the line, written to the ftq as predecode does
  reg [SLOTS-1:0] slot_valid;
  reg [SLOTS*OFF_W-1:0] slot_off;
  reg [SLOTS*CFI_W-1:0] slot_cfi;
  reg [SLOTS-1:0] slot_rvc;
  reg [SLOTS*IMM_W-1:0] slot_imm;

  reg [UOPS-1:0] stage_cfi;

  always @* begin : stage_transfers
    integer j;
    reg [OFF_W:0] last;
    for (j = 0; j < UOPS; j = j + 1) begin
      last = slot_last(uops_reg[SLOT_W*j+:SLOT_W]);
      stage_cfi[j] = mask_reg[j] && uops_reg[SLOT_W*j+S_CFI+:CFI_W] != `HF_CFI_NONE && !last[OFF_W];
    end
  end

  wire [SLOTS*UOPS-1:0] stage_pick = first_two(stage_cfi);

  always @* begin : slot_scan
    integer j;
    integer k;
    reg pick;
    reg [CFI_W-1:0] kind;
    slot_off = {SLOTS * OFF_W{1'b0}};
    slot_cfi = {SLOTS * CFI_W{1'b0}};
    slot_rvc = {SLOTS{1'b0}};
    slot_imm = {SLOTS * IMM_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_valid[k] = |stage_pick[UOPS*k+:UOPS];
      for (j = 0; j < UOPS; j = j + 1) begin
        pick = stage_pick[UOPS*k+j];
        kind = uops_reg[SLOT_W*j+S_CFI+:CFI_W];
        slot_off[OFF_W*k+:OFF_W] = slot_off[OFF_W*k+:OFF_W] |
            ({OFF_W{pick}} & uops_reg[SLOT_W*j+S_PARCEL+:OFF_W]);
        slot_cfi[CFI_W*k+:CFI_W] = slot_cfi[CFI_W*k+:CFI_W] | ({CFI_W{pick}} & kind);
        slot_rvc[k] = slot_rvc[k] || (pick && uops_reg[SLOT_W*j+S_RVC]);
        slot_imm[IMM_W*k+:IMM_W] = slot_imm[IMM_W*k+:IMM_W] |
            ({IMM_W{pick && kind <= `HF_CFI_CALL}} & uops_reg[SLOT_W*j+S_IMM+:IMM_W]);
      end
    end
  end

  // direct targets, added before the register so that the write-back leaves flops
  wire [SLOTS*VA_W-1:0] slot_sum;
  reg  [SLOTS*VA_W-1:0] slot_target;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      hf_uopc_target u_slot_target (
          .base(base_reg),
          .parcel(slot_off[OFF_W*g+:OFF_W]),
          .imm(slot_imm[IMM_W*g+:IMM_W]),
          .target(slot_sum[VA_W*g+:VA_W])
      );
    end
  endgenerate

  always @* begin : targets
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_target[VA_W*i+:VA_W] = slot_valid[i] && slot_cfi[CFI_W*i+:CFI_W] <= `HF_CFI_CALL ?
          slot_sum[VA_W*i+:VA_W] : {VA_W{1'b0}};
    end
  end

  reg uw_valid_reg;
  reg [PTR_W-1:0] uw_ptr_reg;
  reg [SLOTS-1:0] uw_slot_valid_reg;
  reg [SLOTS*OFF_W-1:0] uw_slot_off_reg;
  reg [SLOTS*CFI_W-1:0] uw_slot_cfi_reg;
  reg [SLOTS-1:0] uw_slot_rvc_reg;
  reg [SLOTS*VA_W-1:0] uw_slot_target_reg;
  reg uw_straddle_reg;
  reg [CFI_W-1:0] uw_straddle_cfi_reg;
  reg [VA_W-1:0] uw_straddle_target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      uw_valid_reg <= 1'b0;
      uw_straddle_reg <= 1'b0;
    end else begin
      uw_valid_reg <= pop;
      uw_straddle_reg <= pop && skip_reg && last_straddle_cfi_reg != `HF_CFI_NONE;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      uw_ptr_reg <= ptr_reg;
      uw_slot_valid_reg <= slot_valid;
      uw_slot_off_reg <= slot_off;
      uw_slot_cfi_reg <= slot_cfi;
      uw_slot_rvc_reg <= slot_rvc;
      uw_slot_target_reg <= slot_target;
      uw_straddle_cfi_reg <= last_straddle_cfi_reg;
      uw_straddle_target_reg <= last_straddle_target_reg;
    end
  end

  // a block after a straddle reports it first, as a one-parcel transfer at parcel 0
  wire [VA_W-1:0] straddle_slot_target = uw_straddle_cfi_reg <= `HF_CFI_CALL ?
      uw_straddle_target_reg : {VA_W{1'b0}};

  assign uw_valid = uw_valid_reg;
  assign uw_ptr = uw_ptr_reg;
  assign uw_slot_valid = uw_straddle_reg ? {uw_slot_valid_reg[0], 1'b1} : uw_slot_valid_reg;
  assign uw_slot_off = uw_straddle_reg ? {uw_slot_off_reg[0+:OFF_W], {OFF_W{1'b0}}} :
      uw_slot_off_reg;
  assign uw_slot_cfi = uw_straddle_reg ? {uw_slot_cfi_reg[0+:CFI_W], uw_straddle_cfi_reg} :
      uw_slot_cfi_reg;
  assign uw_slot_rvc = uw_straddle_reg ? {uw_slot_rvc_reg[0], 1'b1} : uw_slot_rvc_reg;
  assign uw_slot_target = uw_straddle_reg ? {uw_slot_target_reg[0+:VA_W], straddle_slot_target} :
      uw_slot_target_reg;

endmodule
