`include "hf_defs.vh"

module hf_pdec (
    input wire clk,
    input wire rst_n,
    input wire fp_valid,
    output wire fp_ready,
    input wire [`HF_FTQ_PTR_W-1:0] fp_ptr,
    input wire [`HF_VA_W-1:0] fp_pc,
    input wire [`HF_WIN_BYTES*8-1:0] fp_data,
    input wire fp_fault,
    input wire [`HF_XC_W-1:0] fp_cause,
    input wire [`HF_OFF_W-1:0] fp_end,
    input wire fp_taken,
    input wire [`HF_VA_W-1:0] fp_target,
    input wire fp_skip,
    input wire uc_straddle_valid,
    input wire [`HF_FTQ_PTR_W-1:0] uc_straddle_ptr,
    input wire [`HF_CFI_W-1:0] uc_straddle_cfi,
    input wire [`HF_VA_W-1:0] uc_straddle_target,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fence_hold,
    output wire [`HF_FTQ_PTR_W-1:0] pe_ptr,
    input wire pe_final,
    input wire [`HF_OFF_W-1:0] pe_end,
    input wire pe_taken,
    input wire [`HF_VA_W-1:0] pe_target,
    input wire [`HF_CFI_W-1:0] pe_cfi,
    input wire pe_va_bad,
    output wire er_valid,
    output wire [`HF_FTQ_PTR_W-1:0] er_ptr,
    output wire [`HF_OFF_W-1:0] er_end,
    output wire er_taken,
    output wire [`HF_VA_W-1:0] er_target,
    output wire [`HF_CFI_W-1:0] er_cfi,
    output wire pw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] pw_ptr,
    output wire [`HF_BTB_SLOTS-1:0] pw_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] pw_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] pw_slot_cfi,
    output wire [`HF_BTB_SLOTS-1:0] pw_slot_rvc,
    output wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] pw_slot_target,
    output wire pd_valid,
    input wire pd_ready,
    output wire [`HF_FTQ_PTR_W-1:0] pd_ptr,
    output wire [`HF_VA_W-1:0] pd_pc,
    output wire [`HF_PARCELS-1:0] pd_start,
    output wire [`HF_PARCELS*`HF_OFF_W-1:0] pd_rank,
    output wire [`HF_PARCELS*`HF_INSN_W-1:0] pd_insn,
    output wire [`HF_PARCELS-1:0] pd_fault,
    output wire [`HF_PARCELS*`HF_XC_W-1:0] pd_cause,
    output wire [`HF_PARCELS-1:0] pd_tval_next,
    output wire pd_straddle_taken,
    output wire [`HF_OFF_W-1:0] pd_end,
    output wire pd_taken,
    output wire busy,
    output wire straddle_wait,
    output wire hold_valid,
    output wire [`HF_FTQ_PTR_W-1:0] hold_ptr
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam XC_W = `HF_XC_W;
  localparam INSN_W = `HF_INSN_W;
  localparam PARCELS = `HF_PARCELS;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam LAST = PARCELS - 1;
  localparam HI_W = VA_W - 22;
  localparam WIN_LSB = `HF_WIN_OFF_W;

  // pointer age
  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"
  `include "hf_cfi_stack.vh"

  function link_reg;
    input [4:0] r;
    link_reg = r == 5'd1 || r == 5'd5;
  endfunction

  // control-transfer kind of the instruction starting with these bits
  function [CFI_W-1:0] cfi_kind;
    input [19:0] w;
    begin
      cfi_kind = `HF_CFI_NONE;
      if (w[1:0] == 2'b11) begin
        if (w[6:0] == 7'b1101111) begin
          cfi_kind = link_reg(w[11:7]) ? `HF_CFI_CALL : `HF_CFI_JAL;
        end else if (w[6:0] == 7'b1100111 && w[14:12] == 3'b000) begin
          if (link_reg(w[11:7])) begin
            cfi_kind = `HF_CFI_ICALL;
          end else if (link_reg(w[19:15])) begin
            cfi_kind = `HF_CFI_RET;
          end else begin
            cfi_kind = `HF_CFI_JALR;
          end
        end else if (w[6:0] == 7'b1100011 && w[14:13] != 2'b01) begin
          cfi_kind = `HF_CFI_BR;
        end
      end else if (w[1:0] == 2'b01) begin
        if (w[15:13] == 3'b101) begin
          cfi_kind = `HF_CFI_JAL;
        end else if (w[15:14] == 2'b11) begin
          cfi_kind = `HF_CFI_BR;
        end
      end else if (w[1:0] == 2'b10 && w[15:13] == 3'b100 && w[6:2] == 5'd0 && w[11:7] != 5'd0) begin
        if (w[12]) begin
          cfi_kind = `HF_CFI_ICALL;
        end else if (link_reg(w[11:7])) begin
          cfi_kind = `HF_CFI_RET;
        end else begin
          cfi_kind = `HF_CFI_JALR;
        end
      end
    end
  endfunction

  // direct offset of the instruction, 21 bits signed
  function [20:0] direct_offset;
    input [31:0] w;
    begin
      if (w[1:0] == 2'b11) begin
        if (w[2]) begin
          direct_offset = {w[31], w[19:12], w[20], w[30:21], 1'b0};
        end else begin
          direct_offset = {{9{w[31]}}, w[7], w[30:25], w[11:8], 1'b0};
        end
      end else if (w[14]) begin
        direct_offset = {{13{w[12]}}, w[6:5], w[2], w[11:10], w[4:3], 1'b0};
      end else begin
        direct_offset = {{10{w[12]}}, w[8], w[10:9], w[6], w[7], w[2], w[11], w[5:3], 1'b0};
      end
    end
  endfunction

  // record register, the block passed to the instruction buffer
  reg record_valid_reg;

  // hold register: a block waiting for its straddle or for the record register
  reg hold_valid_reg;
  reg hold_wait_reg;
  reg hold_resolved_reg;
  reg hold_taken_reg;
  reg [OFF_W-1:0] hold_end_reg;
  reg [PTR_W-1:0] hold_ptr_reg;
  reg [VA_W-1:0] hold_pc_reg;
  reg [PARCELS-1:0] hold_start_reg;
  reg [PARCELS*INSN_W-1:0] hold_insn_reg;
  reg [PARCELS-1:0] hold_fault_reg;
  reg [PARCELS*XC_W-1:0] hold_cause_reg;
  reg [PARCELS-1:0] hold_tval_reg;

  wire hold_complete = hold_valid_reg && (!hold_wait_reg || (hold_resolved_reg && hold_taken_reg));
  wire stitch = hold_valid_reg && hold_wait_reg && hold_resolved_reg && !hold_taken_reg;
  wire hold_unresolved = hold_valid_reg && hold_wait_reg && !hold_resolved_reg;

  assign pe_ptr = hold_unresolved ? hold_ptr_reg : fp_ptr;
  assign busy = hold_valid_reg || record_valid_reg;
  assign hold_valid = hold_valid_reg;
  assign hold_ptr = hold_ptr_reg;
  assign straddle_wait = hold_valid_reg && hold_wait_reg && !(hold_resolved_reg && hold_taken_reg);

  // window scan
  wire [VA_W-1:0] base = {fp_pc[VA_W-1:WIN_LSB], {WIN_LSB{1'b0}}};
  wire [OFF_W-1:0] start_off = fp_pc[WIN_LSB-1:1];
  // a block after a straddle delivered from the micro-op cache starts one parcel in
  wire skip = fp_skip || (uc_straddle_valid && uc_straddle_ptr == fp_ptr);
  wire [OFF_W-1:0] first = {
    start_off[OFF_W-1:1], start_off[0] | ((stitch || skip) && start_off == 0)
  };
  wire [HI_W-1:0] base_hi = base[VA_W-1:22];
  wire [HI_W-1:0] base_hi_inc = base_hi + 1'b1;
  wire [HI_W-1:0] base_hi_dec = base_hi - 1'b1;
  wire [VA_W-1:0] next_base = {base[VA_W-1:WIN_LSB] + 1'b1, {WIN_LSB{1'b0}}};

  // straddling transfer of the previous window, seen here as a one-parcel transfer at parcel 0
  wire straddle_in = (stitch || skip) && start_off == 0;
  wire [31:0] straddle_word = {fp_data[15:0], hold_insn_reg[INSN_W*LAST+:16]};
  wire [VA_W-1:0] straddle_pc = {hold_pc_reg[VA_W-1:WIN_LSB], LAST[OFF_W-1:0], 1'b0};
  wire [20:0] straddle_offset = direct_offset(straddle_word);
  wire [VA_W-1:0] stitched_target = straddle_pc +
      {{(VA_W - 21) {straddle_offset[20]}}, straddle_offset};
  wire [CFI_W-1:0] stitched_kind = cfi_kind(straddle_word[19:0]);
  wire [CFI_W-1:0] straddle_kind = !straddle_in ? `HF_CFI_NONE :
      stitch ? stitched_kind : uc_straddle_cfi;
  wire [VA_W-1:0] straddle_target = stitch ? stitched_target : uc_straddle_target;

  // Instruction starts as a parallel prefix over the parcels. Parcel i maps the start
  // bit of parcel i - 1 to its own: zero before the first parcel, one at it, and after it
  // one unless parcel i - 1 starts a 32-bit instruction. The chain from the block start
  // and the chain from parcel 1 after a straddle are both formed before the straddle
  // compare selects one.
  function [2*PARCELS-1:0] start_chain;
    input [PARCELS-1:0] long;
    input [OFF_W-1:0] head;
    reg [1:0] map[0:LAST];
    reg [1:0] next_map[0:LAST];
    integer i;
    integer d;
    begin
      start_chain = {2 * PARCELS{1'b0}};
      for (i = 0; i < PARCELS; i = i + 1) begin
        if (i[OFF_W-1:0] < head) begin
          map[i] = 2'b00;
        end else if (i[OFF_W-1:0] == head || i == 0) begin
          map[i] = 2'b11;
        end else begin
          map[i] = long[i-1] ? 2'b01 : 2'b11;
        end
      end
      for (d = 1; d < PARCELS; d = d * 2) begin
        for (i = 0; i < PARCELS; i = i + 1) begin
          if (i >= d) begin
            next_map[i] = {
              map[i-d][1] ? map[i][1] : map[i][0], map[i-d][0] ? map[i][1] : map[i][0]
            };
          end else begin
            next_map[i] = map[i];
          end
        end
        for (i = 0; i < PARCELS; i = i + 1) begin
          map[i] = next_map[i];
        end
      end
      for (i = 0; i < PARCELS; i = i + 1) begin
        start_chain[2*i+:2] = map[i];
      end
    end
  endfunction

  // Rank of each parcel among the instruction starts below it, by groups of four, so
  // that D0 can place the record's instructions by a compare.
  function [PARCELS*OFF_W-1:0] start_ranks;
    input [PARCELS-1:0] heads;
    reg [OFF_W:0] group_base;
    reg [OFF_W:0] local_count;
    integer g;
    integer i;
    begin
      start_ranks = {PARCELS * OFF_W{1'b0}};
      group_base  = {OFF_W + 1{1'b0}};
      for (g = 0; g < PARCELS; g = g + 4) begin
        local_count = {OFF_W + 1{1'b0}};
        for (i = g; i < g + 4; i = i + 1) begin
          start_ranks[OFF_W*i+:OFF_W] = group_base[OFF_W-1:0] + local_count[OFF_W-1:0];
          local_count = local_count + {{OFF_W{1'b0}}, heads[i]};
        end
        group_base = group_base + local_count;
      end
    end
  endfunction

  reg [  PARCELS-1:0] long_word;
  reg [  PARCELS-1:0] starts_from;
  reg [  PARCELS-1:0] starts_after;
  reg [2*PARCELS-1:0] chain_from;
  reg [2*PARCELS-1:0] chain_after;

  always @* begin : start_prefix
    integer i;
    for (i = 0; i < PARCELS; i = i + 1) begin
      long_word[i] = fp_data[16*i+:2] == 2'b11;
    end
    chain_from  = start_chain(long_word, start_off);
    chain_after = start_chain(long_word, {{OFF_W - 1{1'b0}}, 1'b1});
    for (i = 0; i < PARCELS; i = i + 1) begin
      starts_from[i]  = chain_from[2*i];
      starts_after[i] = chain_after[2*i];
    end
  end

  reg [15:0] parcel[0:LAST];
  reg [31:0] word[0:LAST];
  reg [PARCELS-1:0] len32;
  reg [PARCELS-1:0] starts;
  reg [CFI_W-1:0] kind[0:LAST];
  reg [VA_W-1:0] target[0:LAST];
  reg [20:0] jump_offset;
  reg [21:0] offset;
  reg [22:0] low_sum;

  always @* begin : window_scan
    integer i;
    for (i = 0; i < PARCELS; i = i + 1) begin
      parcel[i] = fp_data[16*i+:16];
    end
    for (i = 0; i < PARCELS; i = i + 1) begin
      word[i] = {i == LAST ? 16'd0 : parcel[(i+1)%PARCELS], parcel[i]};
      len32[i] = parcel[i][1:0] == 2'b11;
      kind[i] = cfi_kind(word[i][19:0]);
      jump_offset = direct_offset(word[i]);
      offset = {jump_offset[20], jump_offset} + {17'd0, i[3:0], 1'b0};
      low_sum = {1'b0, base[21:0]} + {1'b0, offset};
      if (low_sum[22] && !offset[21]) begin
        target[i] = {base_hi_inc, low_sum[21:0]};
      end else if (!low_sum[22] && offset[21]) begin
        target[i] = {base_hi_dec, low_sum[21:0]};
      end else begin
        target[i] = {base_hi, low_sum[21:0]};
      end
    end

    if (straddle_in) begin
      kind[0]   = straddle_kind;
      target[0] = straddle_target;
    end

    starts = straddle_in ? starts_after : starts_from;
  end

  // instruction ends, by last parcel
  reg [PARCELS-1:0] ends_at;
  reg [CFI_W-1:0] end_kind[0:LAST];
  reg [VA_W-1:0] end_target[0:LAST];
  reg [PARCELS-1:0] cfi_start;

  always @* begin : end_scan
    integer i;
    for (i = 0; i < PARCELS; i = i + 1) begin
      ends_at[i] = 1'b0;
      end_kind[i] = `HF_CFI_NONE;
      end_target[i] = target[i];
      if (starts[i] && !len32[i]) begin
        ends_at[i]  = !fp_fault;
        end_kind[i] = kind[i];
      end else if (i >= 1 && starts[(i+LAST)%PARCELS] && len32[(i+LAST)%PARCELS]) begin
        ends_at[i] = !fp_fault;
        end_kind[i] = kind[(i+LAST)%PARCELS];
        end_target[i] = target[(i+LAST)%PARCELS];
      end
      if (i == 0 && straddle_in) begin
        ends_at[i]  = !fp_fault;
        end_kind[i] = kind[i];
      end
      if (!ends_at[i]) begin
        end_kind[i] = `HF_CFI_NONE;
      end
      cfi_start[i] = (starts[i] || (i == 0 && straddle_in)) && kind[i] != `HF_CFI_NONE &&
          !fp_fault && !(i == LAST && len32[i]);
    end
  end

  // prediction to check
  wire [OFF_W-1:0] pred_end = pe_final ? pe_end : fp_end;
  wire pred_taken = pe_final ? pe_taken : fp_taken;
  wire [VA_W-1:0] pred_target = pe_final ? pe_target : fp_target;

  wire [CFI_W-1:0] exit_kind = end_kind[pred_end];
  wire [VA_W-1:0] exit_target = end_target[pred_end];
  wire exit_direct = exit_kind == `HF_CFI_BR || exit_kind == `HF_CFI_JAL ||
      exit_kind == `HF_CFI_CALL;
  wire bogus = pred_taken && exit_kind == `HF_CFI_NONE;
  // a not-taken block cut short must end at an instruction, or the next block starts inside one
  wire bad_cut = !pred_taken && pred_end != LAST[OFF_W-1:0] && !ends_at[pred_end];
  wire run_out = bogus || bad_cut;
  // a block cut short before a 32-bit instruction at the last parcel does not wait for its
  // second half
  wire cut_short = !pred_taken && pred_end != LAST[OFF_W-1:0] && ends_at[pred_end];
  wire dangling = !fp_fault && starts[LAST] && len32[LAST] && !cut_short;

  // First unconditional direct jump of the window, found without the prediction. It is
  // the first one before the exit too, because the parcels before the exit are a prefix.
  reg [PARCELS-1:0] jump_at;
  reg jump_any;
  reg [OFF_W-1:0] jump_end;
  reg [PARCELS-1:0] target_same;

  always @* begin : jump_scan
    integer i;
    for (i = 0; i < PARCELS; i = i + 1) begin
      jump_at[i] = end_kind[i] == `HF_CFI_JAL || end_kind[i] == `HF_CFI_CALL;
      target_same[i] = end_target[i] == pred_target;
    end
    jump_any = 1'b0;
    jump_end = {OFF_W{1'b0}};
    for (i = LAST; i >= 0; i = i - 1) begin
      if (jump_at[i]) begin
        jump_any = 1'b1;
        jump_end = i[OFF_W-1:0];
      end
    end
  end

  wire jump_found = jump_any && (run_out || jump_end < pred_end ||
      (!pred_taken && jump_end == pred_end));
  wire target_wrong = pred_taken && exit_direct && !target_same[pred_end];
  // A stale entry can name the right end and target with another stack operation (a jump
  // patched into a call). An indirect exit keeps its predicted target.
  wire op_wrong = pred_taken && exit_kind != `HF_CFI_NONE &&
      stack_op(exit_kind) != stack_op(pe_cfi);
  wire early_fire = !fp_fault && (jump_found || run_out || target_wrong || op_wrong);
  wire [OFF_W-1:0] early_end = jump_found ? jump_end : run_out ? LAST[OFF_W-1:0] : pred_end;
  wire early_taken = jump_found || !run_out;
  wire [VA_W-1:0] early_target = jump_found ? end_target[jump_end] : run_out ? next_base :
      exit_direct ? exit_target : pred_target;
  wire [CFI_W-1:0] early_cfi = jump_found ? end_kind[jump_end] : run_out ? `HF_CFI_NONE : exit_kind;

  // first two control transfers for the ftq
  reg [SLOTS-1:0] slot_valid;
  reg [SLOTS*OFF_W-1:0] slot_off;
  reg [SLOTS*CFI_W-1:0] slot_cfi;
  reg [SLOTS-1:0] slot_rvc;
  reg [SLOTS*VA_W-1:0] slot_target;
  reg [PARCELS-1:0] after_first;
  reg seen;

  always @* begin : slot_scan
    integer i;
    after_first = {PARCELS{1'b0}};
    seen = 1'b0;
    for (i = 0; i < PARCELS; i = i + 1) begin
      after_first[i] = cfi_start[i] && seen;
      seen = seen || cfi_start[i];
    end
    slot_valid  = {SLOTS{1'b0}};
    slot_off    = {SLOTS * OFF_W{1'b0}};
    slot_cfi    = {SLOTS * CFI_W{1'b0}};
    slot_rvc    = {SLOTS{1'b0}};
    slot_target = {SLOTS * VA_W{1'b0}};
    for (i = LAST; i >= 0; i = i - 1) begin
      if (after_first[i]) begin
        slot_valid[1] = 1'b1;
        slot_off[OFF_W+:OFF_W] = i[OFF_W-1:0];
        slot_cfi[CFI_W+:CFI_W] = kind[i];
        slot_rvc[1] = !len32[i] || (i == 0 && straddle_in);
        slot_target[VA_W+:VA_W] = kind[i] <= `HF_CFI_CALL ? target[i] : {VA_W{1'b0}};
      end
    end
    for (i = LAST; i >= 0; i = i - 1) begin
      if (cfi_start[i] && !after_first[i]) begin
        slot_valid[0] = 1'b1;
        slot_off[0+:OFF_W] = i[OFF_W-1:0];
        slot_cfi[0+:CFI_W] = kind[i];
        slot_rvc[0] = !len32[i] || (i == 0 && straddle_in);
        slot_target[0+:VA_W] = kind[i] <= `HF_CFI_CALL ? target[i] : {VA_W{1'b0}};
      end
    end
  end

  // block record of the arriving window
  reg [PARCELS-1:0] new_start;
  reg [PARCELS*INSN_W-1:0] new_insn;
  reg [PARCELS-1:0] new_fault;
  reg [PARCELS*XC_W-1:0] new_cause;

  always @* begin : record_build
    integer i;
    new_start = fp_fault ? ({{PARCELS - 1{1'b0}}, 1'b1} << first) : starts;
    new_fault = fp_fault ? ({{PARCELS - 1{1'b0}}, 1'b1} << first) : {PARCELS{1'b0}};
    for (i = 0; i < PARCELS; i = i + 1) begin
      new_insn[INSN_W*i+:INSN_W] = fp_fault ? {INSN_W{1'b0}} :
          len32[i] ? word[i] : {16'd0, parcel[i]};
      new_cause[XC_W*i+:XC_W] = new_fault[i] ? fp_cause : {XC_W{1'b0}};
    end
  end

  // held block with its straddle completed, or dropped when the block exits before it
  wire [PARCELS*INSN_W-1:0] stitched_insn = {
    parcel[0], hold_insn_reg[INSN_W*LAST+:16], hold_insn_reg[INSN_W*LAST-1:0]
  };
  wire [PARCELS-1:0] straddle_bit = {1'b1, {PARCELS - 1{1'b0}}};
  wire [PARCELS-1:0] stitched_fault = hold_fault_reg | (fp_fault ? straddle_bit : 0);
  wire [PARCELS*XC_W-1:0] stitched_cause = {
    fp_fault ? fp_cause : hold_cause_reg[XC_W*LAST+:XC_W], hold_cause_reg[XC_W*LAST-1:0]
  };
  wire [PARCELS-1:0] stitched_tval = hold_tval_reg | (fp_fault ? straddle_bit : 0);

  // the next block's final exit, or its early redirect, at parcel 0
  wire straddle_taken = early_fire ? early_taken && early_end == 0 : pe_taken && pe_end == 0;

  // redirect and fence
  wire hold_killed = dropped(hold_ptr_reg);
  wire hold_named = rd_valid && !rd_all && rd_keep && !rd_flush_self && hold_ptr_reg == rd_ptr;

  // A redirect that keeps both blocks here and does not name the held one does not hold
  // the stage. Only an override can name the incoming block and keep it, and its end,
  // direction and target are those F2 wrote the cycle before.
  wire hold_spared = !hold_valid_reg || (!hold_killed && !hold_named);
  wire fp_spared = !fp_valid || !dropped(fp_ptr);
  wire rd_hold = rd_valid && !(hold_spared && fp_spared);
  wire quiet = !rd_hold && !fence_hold;

  // handshakes; the record register frees when the buffer takes its block
  wire record_free = !record_valid_reg || pd_ready;
  wire use_hold = hold_complete || stitch;
  // a block is checked only against its final prediction, so it waits here for its F2
  wire fp_final = fp_valid && pe_final;
  assign fp_ready = fence_hold ||
      (!rd_hold && pe_final && (!hold_valid_reg || (use_hold && record_free)));
  wire record_offer = quiet && (hold_complete || (stitch && fp_final) ||
      (!hold_valid_reg && fp_final && !dangling));

  wire accept = fp_valid && fp_ready && !fence_hold;
  wire record_load = record_offer && record_free;
  // an invalid window after a stitch is reported by the straddling instruction alone
  wire stitch_invalid = stitch && fp_fault && pe_va_bad;
  wire new_to_hold = accept && !(record_load && !hold_valid_reg) && !stitch_invalid;
  wire new_resolved = early_fire || pe_final;
  wire new_taken = early_fire ? early_taken : pe_taken;
  wire [OFF_W-1:0] new_end = early_fire ? early_end : pe_end;

  // record of the block passed on, with its final end and direction
  wire [PTR_W-1:0] record_ptr = hold_valid_reg ? hold_ptr_reg : fp_ptr;
  wire [VA_W-1:0] record_pc = hold_valid_reg ? hold_pc_reg : fp_pc;
  wire [PARCELS-1:0] record_start = !hold_valid_reg ? new_start :
      stitch ? hold_start_reg : hold_start_reg & ~(hold_wait_reg ? straddle_bit : 0);
  wire [PARCELS*INSN_W-1:0] record_insn = !hold_valid_reg ? new_insn :
      stitch ? stitched_insn : hold_insn_reg;
  wire [PARCELS-1:0] record_fault = !hold_valid_reg ? new_fault :
      stitch ? stitched_fault : hold_fault_reg;
  wire [PARCELS*XC_W-1:0] record_cause = !hold_valid_reg ? new_cause :
      stitch ? stitched_cause : hold_cause_reg;
  wire [PARCELS-1:0] record_tval = !hold_valid_reg ? {PARCELS{1'b0}} :
      stitch ? stitched_tval : hold_tval_reg;
  wire record_straddle_taken = stitch && !fp_fault && straddle_taken;
  wire [OFF_W-1:0] record_end = hold_valid_reg ? hold_end_reg : new_end;
  wire record_taken = hold_valid_reg ? hold_taken_reg : new_taken;

  wire [PARCELS*OFF_W-1:0] record_rank = start_ranks(record_start);

  reg [PTR_W-1:0] record_ptr_reg;
  reg [VA_W-1:0] record_pc_reg;
  reg [PARCELS-1:0] record_start_reg;
  reg [PARCELS*OFF_W-1:0] record_rank_reg;
  reg [PARCELS*INSN_W-1:0] record_insn_reg;
  reg [PARCELS-1:0] record_fault_reg;
  reg [PARCELS*XC_W-1:0] record_cause_reg;
  reg [PARCELS-1:0] record_tval_reg;
  reg record_straddle_taken_reg;
  reg [OFF_W-1:0] record_end_reg;
  reg record_taken_reg;

  // A redirect clears the record only by its pointer. A record loaded in a redirect
  // cycle was spared by that redirect, because the stage loads nothing while it holds.
  wire record_killed = dropped(record_ptr_reg);

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      record_valid_reg <= 1'b0;
    end else if (record_load) begin
      record_valid_reg <= 1'b1;
    end else if (pd_ready || record_killed) begin
      record_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (record_load) begin
      record_ptr_reg <= record_ptr;
      record_pc_reg <= record_pc;
      record_start_reg <= record_start;
      record_rank_reg <= record_rank;
      record_insn_reg <= record_insn;
      record_fault_reg <= record_fault;
      record_cause_reg <= record_cause;
      record_tval_reg <= record_tval;
      record_straddle_taken_reg <= record_straddle_taken;
      record_end_reg <= record_end;
      record_taken_reg <= record_taken;
    end
  end

  assign pd_valid = record_valid_reg;
  assign pd_ptr = record_ptr_reg;
  assign pd_pc = record_pc_reg;
  assign pd_start = record_start_reg;
  assign pd_rank = record_rank_reg;
  assign pd_insn = record_insn_reg;
  assign pd_fault = record_fault_reg;
  assign pd_cause = record_cause_reg;
  assign pd_tval_next = record_tval_reg;
  assign pd_straddle_taken = record_straddle_taken_reg;
  assign pd_end = record_end_reg;
  assign pd_taken = record_taken_reg;

  // hold register
  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      hold_valid_reg <= 1'b0;
      hold_wait_reg <= 1'b0;
      hold_resolved_reg <= 1'b0;
      hold_taken_reg <= 1'b0;
    end else if (rd_hold) begin
      if (hold_killed) begin
        hold_valid_reg <= 1'b0;
      end else if (hold_named && !er_valid) begin
        hold_resolved_reg <= 1'b0;
      end
    end else if (new_to_hold) begin
      hold_valid_reg <= 1'b1;
      hold_wait_reg <= dangling;
      hold_resolved_reg <= new_resolved;
      hold_taken_reg <= new_taken;
      hold_end_reg <= new_end;
    end else if (record_load) begin
      hold_valid_reg <= 1'b0;
    end else if (hold_unresolved) begin
      hold_resolved_reg <= pe_final;
      hold_taken_reg <= pe_taken;
      hold_end_reg <= pe_end;
    end
  end

  always @(posedge clk) begin
    if (new_to_hold) begin
      hold_ptr_reg <= fp_ptr;
      hold_pc_reg <= fp_pc;
      hold_start_reg <= new_start;
      hold_insn_reg <= new_insn;
      hold_fault_reg <= new_fault;
      hold_cause_reg <= new_cause;
      hold_tval_reg <= {PARCELS{1'b0}};
    end
  end

  // early redirect and ftq write-back
  reg er_valid_reg;
  reg [PTR_W-1:0] er_ptr_reg;
  reg [OFF_W-1:0] er_end_reg;
  reg er_taken_reg;
  reg [VA_W-1:0] er_target_reg;
  reg [CFI_W-1:0] er_cfi_reg;
  reg pw_valid_reg;
  reg [PTR_W-1:0] pw_ptr_reg;
  reg [SLOTS-1:0] pw_slot_valid_reg;
  reg [SLOTS*OFF_W-1:0] pw_slot_off_reg;
  reg [SLOTS*CFI_W-1:0] pw_slot_cfi_reg;
  reg [SLOTS-1:0] pw_slot_rvc_reg;
  reg [SLOTS*VA_W-1:0] pw_slot_target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      er_valid_reg <= 1'b0;
      pw_valid_reg <= 1'b0;
    end else begin
      er_valid_reg <= accept && early_fire;
      pw_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      er_ptr_reg <= fp_ptr;
      er_end_reg <= early_end;
      er_taken_reg <= early_taken;
      er_target_reg <= early_taken ? early_target : next_base;
      er_cfi_reg <= early_taken ? early_cfi : `HF_CFI_NONE;
      pw_ptr_reg <= fp_ptr;
      pw_slot_valid_reg <= slot_valid;
      pw_slot_off_reg <= slot_off;
      pw_slot_cfi_reg <= slot_cfi;
      pw_slot_rvc_reg <= slot_rvc;
      pw_slot_target_reg <= slot_target;
    end
  end

  assign er_valid = er_valid_reg;
  assign er_ptr = er_ptr_reg;
  assign er_end = er_end_reg;
  assign er_taken = er_taken_reg;
  assign er_target = er_target_reg;
  assign er_cfi = er_cfi_reg;
  assign pw_valid = pw_valid_reg;
  assign pw_ptr = pw_ptr_reg;
  assign pw_slot_valid = pw_slot_valid_reg;
  assign pw_slot_off = pw_slot_off_reg;
  assign pw_slot_cfi = pw_slot_cfi_reg;
  assign pw_slot_rvc = pw_slot_rvc_reg;
  assign pw_slot_target = pw_slot_target_reg;

endmodule
