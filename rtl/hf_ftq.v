`include "hf_defs.vh"

module hf_ftq (
    input wire clk,
    input wire rst_n,
    input wire alloc_valid,
    output wire alloc_ready,
    output wire [`HF_FTQ_PTR_W-1:0] alloc_ptr,
    input wire [`HF_VA_W-1:0] alloc_start_pc,
    input wire alloc_va_bad,
    input wire alloc_va_ovf,
    input wire [`HF_OFF_W-1:0] alloc_end,
    input wire alloc_taken,
    input wire [`HF_VA_W-1:0] alloc_target,
    input wire alloc_way_valid,
    input wire [1:0] alloc_way,
    input wire f2_valid,
    input wire f1_live,
    input wire [`HF_FTQ_PTR_W-1:0] f1_ptr,
    // writes and reads address entries by index alone
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_OFF_W-1:0] f2_end,
    input wire f2_taken,
    input wire [`HF_VA_W-1:0] f2_target,
    input wire [`HF_CFI_W-1:0] f2_cfi,
    input wire [1:0] f2_hcnt,
    input wire [1:0] f2_hbits,
    input wire [`HF_BTB_SLOTS-1:0] f2_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] f2_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] f2_slot_cfi,
    input wire [`HF_BPU_META_W-1:0] f2_meta,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire [`HF_OFF_W-1:0] rd_end,
    input wire rd_taken,
    input wire [`HF_VA_W-1:0] rd_target,
    input wire [`HF_CFI_W-1:0] rd_cfi,
    input wire [1:0] rd_hcnt,
    input wire [1:0] rd_hbits,
    input wire rd_mispred,
    input wire rd_exit_next,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] lk_ptr,
    // verilator lint_on UNUSEDSIGNAL
    output wire lk_final,
    output wire [`HF_VA_W-1:0] lk_start_pc,
    output wire [`HF_BTB_SLOTS-1:0] lk_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] lk_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] lk_slot_cfi,
    input wire [`HF_FTQ_PTR_W-1:0] bl_ptr,
    output wire [`HF_VA_W-1:0] bl_start_pc,
    output wire [`HF_BTB_SLOTS-1:0] bl_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] bl_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] bl_slot_cfi,
    output wire bl_next_alloc,
    input wire cm_hold_valid,
    input wire [`HF_FTQ_PTR_W-1:0] cm_hold_ptr,
    output wire fq_valid,
    input wire fq_ready,
    output wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    output wire [`HF_VA_W-1:0] fq_start_pc,
    output wire fq_va_bad,
    output wire [`HF_OFF_W-1:0] fq_end,
    output wire fq_taken,
    output wire [`HF_VA_W-1:0] fq_target,
    output wire fq_way_valid,
    output wire [1:0] fq_way,
    output wire fq_final,
    output wire fq_in_f2,
    output wire rd_ahead,
    output wire pf_valid,
    output wire [`HF_VA_W-1:0] pf_start_pc,
    input wire pf_ready,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] pe_ptr,
    // verilator lint_on UNUSEDSIGNAL
    output wire pe_final,
    output wire [`HF_OFF_W-1:0] pe_end,
    output wire pe_taken,
    output wire [`HF_VA_W-1:0] pe_target,
    output wire [`HF_CFI_W-1:0] pe_cfi,
    output wire pe_va_bad,
    output wire [`HF_FTQ_DEPTH-1:0] va_ovf,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] de_ptr,
    // verilator lint_on UNUSEDSIGNAL
    output wire de_final,
    output wire [`HF_OFF_W-1:0] de_end,
    output wire de_taken,
    output wire [`HF_VA_W-1:0] de_target,
    output wire [`HF_CFI_W-1:0] de_cfi,
    input wire [`HF_FTQ_PTR_W-1:0] ue_ptr,
    output wire ue_final,
    output wire [`HF_OFF_W-1:0] ue_end,
    output wire ue_taken,
    output wire [`HF_VA_W-1:0] ue_target,
    output wire [`HF_CFI_W-1:0] ue_cfi,
    output wire un_final,
    output wire [`HF_OFF_W-1:0] un_end,
    output wire un_taken,
    output wire [`HF_VA_W-1:0] un_target,
    output wire [`HF_CFI_W-1:0] un_cfi,
    input wire pw_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] pw_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_BTB_SLOTS-1:0] pw_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] pw_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] pw_slot_cfi,
    input wire [`HF_BTB_SLOTS-1:0] pw_slot_rvc,
    input wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] pw_slot_target,
    input wire sw_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] sw_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_CFI_W-1:0] sw_cfi,
    input wire [`HF_VA_W-1:0] sw_target,
    input wire hw_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] hw_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [1:0] hw_way,
    input wire be_rd_valid,
    input wire be_commit_valid,
    // commits arrive in order, so the pointer is tracked here and only checked
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] be_commit_ptr,
    // verilator lint_on UNUSEDSIGNAL
    output wire cm_valid,
    output wire [`HF_FTQ_PTR_W-1:0] cm_ptr,
    output wire [1:0] cm_hcnt,
    output wire [1:0] cm_hbits,
    output wire cm_taken,
    output wire [`HF_CFI_W-1:0] cm_cfi,
    output wire [`HF_VA_W-1:0] cm_exit_pc,
    output wire [`HF_VA_W-1:0] cm_ret_addr,
    output wire cm_mispred,
    output wire tr_valid,
    input wire tr_ready,
    output wire [`HF_FTQ_PTR_W-1:0] tr_ptr,
    output wire [`HF_VA_W-1:0] tr_start_pc,
    output wire [`HF_OFF_W-1:0] tr_end,
    output wire tr_taken,
    output wire [`HF_VA_W-1:0] tr_target,
    output wire [`HF_CFI_W-1:0] tr_cfi,
    output wire tr_mispred,
    output wire [`HF_BTB_SLOTS-1:0] tr_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_slot_cfi,
    output wire [`HF_BTB_SLOTS-1:0] tr_pd_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_pd_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_pd_cfi,
    output wire [`HF_BTB_SLOTS-1:0] tr_pd_rvc,
    output wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] tr_pd_target,
    output wire tr_way_valid,
    output wire [1:0] tr_way,
    output wire tr_next_way_valid,
    output wire [1:0] tr_next_way,
    output wire [`HF_BPU_META_W-1:0] tr_meta,
    input wire pred_flush,
    output wire [`HF_EV_W-1:0] events
);

  localparam DEPTH = `HF_FTQ_DEPTH;
  localparam IDX_W = `HF_FTQ_IDX_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam WIN_OFF_W = `HF_WIN_OFF_W;
  localparam LINE_W = VA_W - WIN_OFF_W;
  localparam [IDX_W-1:0] LAST_INDEX = DEPTH - 1;
  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};

  integer i;

  function [PTR_W-1:0] ptr_inc;
    input [PTR_W-1:0] ptr;
    begin
      if (ptr[IDX_W-1:0] == LAST_INDEX) begin
        ptr_inc = {~ptr[PTR_W-1], {IDX_W{1'b0}}};
      end else begin
        ptr_inc = {ptr[PTR_W-1], ptr[IDX_W-1:0] + 1'b1};
      end
    end
  endfunction

  `include "hf_ftq_lap.vh"

  // entry fields
  reg [VA_W-1:0] start_pc_reg[0:DEPTH-1];
  reg [DEPTH-1:0] va_bad_reg;
  reg [DEPTH-1:0] va_ovf_reg;
  reg [OFF_W-1:0] end_reg[0:DEPTH-1];
  reg [DEPTH-1:0] taken_reg;
  reg [VA_W-1:0] target_reg[0:DEPTH-1];
  reg [CFI_W-1:0] cfi_reg[0:DEPTH-1];
  reg [1:0] hcnt_reg[0:DEPTH-1];
  reg [1:0] hbits_reg[0:DEPTH-1];
  reg [DEPTH-1:0] pred_way_valid_reg;
  reg [1:0] pred_way_reg[0:DEPTH-1];
  reg [SLOTS-1:0] slot_valid_reg[0:DEPTH-1];
  reg [SLOTS*OFF_W-1:0] slot_off_reg[0:DEPTH-1];
  reg [SLOTS*CFI_W-1:0] slot_cfi_reg[0:DEPTH-1];
  reg [SLOTS-1:0] pd_valid_reg[0:DEPTH-1];
  // the last predecode write came from the straddle write of the delivery stage
  reg [DEPTH-1:0] pd_straddle_reg;
  reg [DEPTH-1:0] hit_way_valid_reg;
  reg [1:0] hit_way_reg[0:DEPTH-1];
  reg [DEPTH-1:0] final_reg;
  reg [DEPTH-1:0] mispred_reg;
  // the exit's second parcel lies in the next window (a taken 32-bit branch at parcel 15)
  reg [DEPTH-1:0] exit_next_reg;

  // pointers
  reg [PTR_W-1:0] enq_reg;
  reg [PTR_W-1:0] fetch_reg;
  reg [PTR_W-1:0] commit_reg;
  reg [PTR_W-1:0] train_reg;
  reg [PTR_W-1:0] pf_reg;
  reg [`HF_EV_W-1:0] events_reg;

  // A commit of the block that the backend redirect of this cycle rewrites waits one cycle,
  // so that it sees the rewrite, which lands from the registered redirect in the next cycle.
  reg cm_wait_reg;
  wire cm_hold_match = cm_hold_valid && cm_hold_ptr == commit_reg;
  wire cm_wait_now = be_commit_valid && cm_hold_match;

  always @(posedge clk) begin
    if (!rst_n) begin
      cm_wait_reg <= 1'b0;
    end else begin
      cm_wait_reg <= cm_wait_now;
    end
  end

  // redirect rewind, visible to allocation and fetch in the same cycle
  wire commit_fire = (be_commit_valid && !cm_hold_match) || cm_wait_reg;
  wire [PTR_W-1:0] commit_next = commit_fire ? ptr_inc(commit_reg) : commit_reg;
  // no commit arrives while a registered restart is applied, so the restart takes the
  // commit pointer from its register and the commit port stays off the fetch path
  wire [PTR_W-1:0] rd_ptr_inc = ptr_inc(rd_ptr);
  wire [PTR_W-1:0] rd_enq = rd_all ? commit_reg : rd_keep ? rd_ptr_inc : rd_ptr;
  wire [PTR_W-1:0] enq_now = rd_valid ? rd_enq : enq_reg;
  wire rd_write = rd_valid & ~rd_all & rd_keep;

  // Fetch has caught up with the rewound enqueue pointer when it is at or past it. The
  // three rewind targets are compared in parallel, so the redirect fields only select.
  wire [IDX_W:0] fetch_lap = lap_distance(fetch_reg, train_reg);
  wire fetch_at_commit = fetch_lap >= lap_distance(commit_reg, train_reg);
  wire fetch_at_rd = fetch_lap >= lap_distance(rd_ptr, train_reg);
  wire fetch_at_rd_inc = fetch_lap >= lap_distance(rd_ptr_inc, train_reg);
  wire fetch_at_rd_enq = rd_all ? fetch_at_commit : rd_keep ? fetch_at_rd_inc : fetch_at_rd;
  wire [PTR_W-1:0] fetch_now = (rd_valid && fetch_at_rd_enq) ? rd_enq : fetch_reg;

  function full_at;
    input [PTR_W-1:0] ptr;
    begin
      full_at = (ptr[IDX_W-1:0] == train_reg[IDX_W-1:0]) && (ptr[PTR_W-1] != train_reg[PTR_W-1]);
    end
  endfunction

  // Two entries are kept for the first two blocks after a backend redirect, at the pointer
  // the broadcast rewinds to and the one after it. Every other allocation stops at 46 blocks.
  localparam [IDX_W:0] RESERVE_LIMIT = DEPTH - 2;
  reg reserve_valid_reg;
  reg [PTR_W-1:0] reserve_first_reg;
  reg [PTR_W-1:0] reserve_second_reg;
  reg near_full_reg;
  wire reserve_open = reserve_valid_reg &&
      (enq_reg == reserve_first_reg || enq_reg == reserve_second_reg);

  // allocation
  wire full_enq = full_at(enq_reg);
  wire full_rd = rd_all ? full_at(commit_reg) : rd_keep ? full_at(rd_ptr_inc) : full_at(rd_ptr);
  wire full = rd_flush_self ? full_rd : reserve_open ? full_enq : near_full_reg;
  wire alloc_fire = alloc_valid & ~full;
  wire [PTR_W-1:0] enq_next = alloc_fire ? ptr_inc(enq_now) : enq_now;

  assign alloc_ready = ~full;
  assign alloc_ptr   = enq_now;

  // fetch head, bypassing the allocating entry when fetch has caught up
  wire [IDX_W-1:0] fetch_index = fetch_reg[IDX_W-1:0];
  wire fetch_bypass = rd_valid ? fetch_at_rd_enq : (fetch_reg == enq_reg);
  wire fetch_fire = fq_valid & fq_ready;
  wire [PTR_W-1:0] fetch_next = fetch_fire ? ptr_inc(fetch_now) : fetch_now;

  assign fq_valid = fetch_bypass ? alloc_fire : 1'b1;
  assign fq_ptr = fetch_now;
  assign fq_start_pc = fetch_bypass ? alloc_start_pc : start_pc_reg[fetch_index];
  assign fq_va_bad = fetch_bypass ? alloc_va_bad : va_bad_reg[fetch_index];
  assign fq_end = fetch_bypass ? alloc_end : end_reg[fetch_index];
  assign fq_taken = fetch_bypass ? alloc_taken : taken_reg[fetch_index];
  assign fq_target = fetch_bypass ? alloc_target : target_reg[fetch_index];
  assign fq_way_valid = fetch_bypass ? alloc_way_valid : pred_way_valid_reg[fetch_index];
  assign fq_way = fetch_bypass ? alloc_way : pred_way_reg[fetch_index];

  // Prefetch offer, formed from registered pointers. The pointer is raised to the fetch
  // pointer and lowered to the enqueue pointer from their registers, so a redirect is seen
  // only in the cycle after it, and the offer is cleared for that cycle.
  localparam [IDX_W:0] PF_DIST = `HF_PF_DIST;
  reg pf_valid_reg;
  reg [VA_W-1:0] pf_start_pc_reg;
  wire [IDX_W:0] pf_lap = lap_distance(pf_reg, train_reg);
  wire [IDX_W:0] enq_lap = lap_distance(enq_reg, train_reg);
  wire pf_behind = fetch_lap > pf_lap;
  wire [IDX_W:0] floor_lap = pf_behind ? fetch_lap : pf_lap;
  wire pf_clamped = floor_lap > enq_lap;
  wire [PTR_W-1:0] pf_base = pf_clamped ? enq_reg : pf_behind ? fetch_reg : pf_reg;
  wire [IDX_W:0] base_lap = pf_clamped ? enq_lap : floor_lap;
  wire [PTR_W-1:0] pf_base_next = ptr_inc(pf_base);
  wire fetch_at_base = (fetch_reg == pf_base);
  wire pf_at_base = !pf_clamped && !pf_behind;
  wire base_held = base_lap < enq_lap;
  wire base_at_enq = base_lap == enq_lap;
  wire next_held = base_lap + 1'b1 < enq_lap;
  wire next_at_enq = base_lap + 1'b1 == enq_lap;
  wire [IDX_W:0] base_ahead = base_lap - fetch_lap;
  wire [VA_W-1:0] base_start_pc = start_pc_reg[pf_base[IDX_W-1:0]];
  wire [VA_W-1:0] next_start_pc = start_pc_reg[pf_base_next[IDX_W-1:0]];

  // the next offer is the base block or the one after it, chosen by this cycle's takes
  wire pf_fire = pf_valid_reg && pf_ready;
  wire fetch_take = fq_ready && (fetch_reg != enq_reg || alloc_fire);
  wire pf_step = (pf_at_base && pf_fire) || (fetch_at_base && fetch_take);
  wire [PTR_W-1:0] pf_next = pf_step ? pf_base_next : pf_base;
  wire pf_held = pf_step ? next_held || (next_at_enq && alloc_fire) :
      base_held || (base_at_enq && alloc_fire);
  wire pf_near = pf_step ? (fetch_take ? base_ahead < PF_DIST : base_ahead + 1'b1 < PF_DIST) :
      (fetch_take ? base_ahead < PF_DIST + 1'b1 : base_ahead < PF_DIST);

  always @(posedge clk) begin
    if (!rst_n || rd_valid || be_rd_valid) begin
      pf_valid_reg <= 1'b0;
    end else begin
      pf_valid_reg <= pf_held && pf_near;
    end
  end

  always @(posedge clk) begin
    if (pf_step ? next_at_enq : base_at_enq) begin
      pf_start_pc_reg <= alloc_start_pc;
    end else begin
      pf_start_pc_reg <= pf_step ? next_start_pc : base_start_pc;
    end
  end

  assign pf_valid = pf_valid_reg;
  assign pf_start_pc = pf_start_pc_reg;

  // training sequencer
  wire train_pending = (train_reg != commit_reg);
  wire train_fire = tr_valid & tr_ready;
  wire [PTR_W-1:0] train_next = pred_flush ? commit_next : train_fire ? ptr_inc(
      train_reg
  ) : train_reg;
  wire [PTR_W-1:0] train_follow = ptr_inc(train_reg);
  wire view_ready;

  assign tr_valid = train_pending & view_ready & ~pred_flush;

  // pointer registers
  always @(posedge clk) begin
    if (!rst_n) begin
      enq_reg <= {PTR_W{1'b0}};
      fetch_reg <= {PTR_W{1'b0}};
      commit_reg <= {PTR_W{1'b0}};
      train_reg <= {PTR_W{1'b0}};
      pf_reg <= {PTR_W{1'b0}};
    end else begin
      enq_reg <= enq_next;
      fetch_reg <= fetch_next;
      commit_reg <= commit_next;
      train_reg <= train_next;
      pf_reg <= pf_next;
    end
  end

  // reserve, ending once the first reserved block has trained
  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_valid_reg <= 1'b0;
      near_full_reg <= 1'b0;
    end else begin
      if (rd_flush_self) begin
        reserve_valid_reg <= 1'b1;
      end else if (pred_flush || (train_fire && train_reg == reserve_first_reg)) begin
        reserve_valid_reg <= 1'b0;
      end
      near_full_reg <= lap_distance(enq_next, train_next) >= RESERVE_LIMIT;
    end
  end

  always @(posedge clk) begin
    if (rd_flush_self) begin
      reserve_first_reg  <= rd_enq;
      reserve_second_reg <= ptr_inc(rd_enq);
    end
  end

  // entry writes: allocation, then redirect, then f2
  wire [IDX_W-1:0] alloc_index = enq_now[IDX_W-1:0];
  wire [IDX_W-1:0] f2_index = f2_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] rd_index = rd_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] pw_index = pw_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] hw_index = hw_ptr[IDX_W-1:0];

  wire [DEPTH-1:0] entry_one = {{(DEPTH - 1) {1'b0}}, 1'b1};
  wire [DEPTH-1:0] alloc_we = alloc_fire ? entry_one << alloc_index : {DEPTH{1'b0}};
  wire [DEPTH-1:0] f2_we = f2_valid ? entry_one << f2_index : {DEPTH{1'b0}};
  wire [DEPTH-1:0] rd_we = rd_write ? entry_one << rd_index : {DEPTH{1'b0}};
  wire [DEPTH-1:0] pw_we = pw_valid ? entry_one << pw_index : {DEPTH{1'b0}};
  wire [DEPTH-1:0] hw_we = hw_valid ? entry_one << hw_index : {DEPTH{1'b0}};
  wire [IDX_W-1:0] sw_index = sw_ptr[IDX_W-1:0];
  wire [DEPTH-1:0] sw_we = sw_valid ? entry_one << sw_index : {DEPTH{1'b0}};

  // allocation-only fields
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (alloc_we[i]) begin
        start_pc_reg[i] <= alloc_start_pc;
        pred_way_reg[i] <= alloc_way;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      va_bad_reg <= {DEPTH{1'b0}};
      va_ovf_reg <= {DEPTH{1'b0}};
      pred_way_valid_reg <= {DEPTH{1'b0}};
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (alloc_we[i]) begin
          va_bad_reg[i] <= alloc_va_bad;
          va_ovf_reg[i] <= alloc_va_ovf;
          pred_way_valid_reg[i] <= alloc_way_valid;
        end
      end
    end
  end

  // block prediction, rewritten at f2 and by redirects
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (alloc_we[i]) begin
        end_reg[i] <= alloc_end;
        target_reg[i] <= alloc_target;
      end else if (rd_we[i]) begin
        end_reg[i] <= rd_end;
        target_reg[i] <= rd_target;
      end else if (f2_we[i]) begin
        end_reg[i] <= f2_end;
        target_reg[i] <= f2_target;
      end
      if (f2_we[i]) begin
        slot_off_reg[i] <= f2_slot_off;
        slot_cfi_reg[i] <= f2_slot_cfi;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= {DEPTH{1'b0}};
      final_reg <= {DEPTH{1'b0}};
      mispred_reg <= {DEPTH{1'b0}};
      exit_next_reg <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        cfi_reg[i] <= `HF_CFI_NONE;
        hcnt_reg[i] <= 2'd0;
        hbits_reg[i] <= 2'd0;
        slot_valid_reg[i] <= {SLOTS{1'b0}};
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (alloc_we[i]) begin
          taken_reg[i] <= alloc_taken;
          cfi_reg[i] <= `HF_CFI_NONE;
          hcnt_reg[i] <= 2'd0;
          hbits_reg[i] <= 2'd0;
          final_reg[i] <= 1'b0;
          mispred_reg[i] <= 1'b0;
          exit_next_reg[i] <= 1'b0;
          slot_valid_reg[i] <= {SLOTS{1'b0}};
        end else begin
          if (rd_we[i]) begin
            taken_reg[i] <= rd_taken;
            cfi_reg[i] <= rd_cfi;
            hcnt_reg[i] <= rd_hcnt;
            hbits_reg[i] <= rd_hbits;
            mispred_reg[i] <= mispred_reg[i] | rd_mispred;
            exit_next_reg[i] <= rd_exit_next;
          end else if (f2_we[i]) begin
            exit_next_reg[i] <= 1'b0;
            taken_reg[i] <= f2_taken;
            cfi_reg[i] <= f2_cfi;
            hcnt_reg[i] <= f2_hcnt;
            hbits_reg[i] <= f2_hbits;
          end
          if (rd_we[i] || f2_we[i]) begin
            final_reg[i] <= 1'b1;
          end
          if (f2_we[i]) begin
            slot_valid_reg[i] <= f2_slot_valid;
          end
        end
      end
    end
  end

  // predecoded transfers and icache hit way
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (hw_we[i]) begin
        hit_way_reg[i] <= hw_way;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_way_valid_reg <= {DEPTH{1'b0}};
      pd_straddle_reg   <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        pd_valid_reg[i] <= {SLOTS{1'b0}};
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (alloc_we[i]) begin
          pd_valid_reg[i] <= {SLOTS{1'b0}};
          pd_straddle_reg[i] <= 1'b0;
          hit_way_valid_reg[i] <= 1'b0;
        end else begin
          if (pw_we[i]) begin
            pd_valid_reg[i] <= pw_slot_valid;
            pd_straddle_reg[i] <= 1'b0;
          end else if (sw_we[i]) begin
            pd_valid_reg[i] <= {{(SLOTS - 1) {1'b0}}, 1'b1};
            pd_straddle_reg[i] <= 1'b1;
          end
          if (hw_we[i]) begin
            hit_way_valid_reg[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Final flag of the fetch head, registered for the next head with this cycle's writes.
  // In a redirect cycle it still names the head from before the rewind.
  reg fetch_final_reg;
  wire [IDX_W-1:0] fetch_next_index = fetch_next[IDX_W-1:0];
  wire fetch_next_written = f2_we[fetch_next_index] || rd_we[fetch_next_index];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_final_reg <= 1'b0;
    end else begin
      fetch_final_reg <= fetch_next != enq_next && !alloc_we[fetch_next_index] &&
          (final_reg[fetch_next_index] || fetch_next_written);
    end
  end

  assign fq_final = fetch_final_reg;

  // The next head is the block that F1 passes to F2, which writes it at the end of the next
  // cycle. In a redirect cycle the flag describes the head from before the rewind.
  reg fetch_in_f2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_in_f2_reg <= 1'b0;
    end else begin
      fetch_in_f2_reg <= f1_live && f1_ptr == fetch_next;
    end
  end

  assign fq_in_f2 = fetch_in_f2_reg;

  // the block a redirect names has not been taken by fetch yet
  assign rd_ahead = !fetch_at_rd_inc;

  // read ports for repair, predecode, decode and micro-op cache delivery
  wire [IDX_W-1:0] lk_index = lk_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] pe_index = pe_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] de_index = de_ptr[IDX_W-1:0];

  assign lk_final = final_reg[lk_index];
  assign lk_start_pc = start_pc_reg[lk_index];
  assign lk_slot_valid = slot_valid_reg[lk_index];
  assign lk_slot_off = slot_off_reg[lk_index];
  assign lk_slot_cfi = slot_cfi_reg[lk_index];

  // backend repair read, and whether the entry after it is allocated
  wire [IDX_W-1:0] bl_index = bl_ptr[IDX_W-1:0];
  assign bl_start_pc = start_pc_reg[bl_index];
  assign bl_slot_valid = slot_valid_reg[bl_index];
  assign bl_slot_off = slot_off_reg[bl_index];
  assign bl_slot_cfi = slot_cfi_reg[bl_index];

  // The registered backend redirect rewinds the queue a cycle after its arrival, so the
  // full test and the backend lookup take its rewind, to let the first block allocate in
  // that cycle. Early redirects and overrides name younger blocks and are left out. The
  // lookup compares with each rewind source apart, and the redirect fields select last.
  wire [PTR_W-1:0] bl_ptr_inc = ptr_inc(bl_ptr);
  wire bl_at_rd = rd_all ? bl_ptr_inc == commit_reg : rd_keep ? bl_ptr_inc == rd_ptr_inc :
      bl_ptr_inc == rd_ptr;
  assign bl_next_alloc = !(rd_flush_self ? bl_at_rd : bl_ptr_inc == enq_reg);

  assign pe_final = final_reg[pe_index];
  assign pe_end = end_reg[pe_index];
  assign pe_taken = taken_reg[pe_index];
  assign pe_target = target_reg[pe_index];
  assign pe_cfi = cfi_reg[pe_index];
  assign pe_va_bad = va_bad_reg[pe_index];
  assign va_ovf = va_ovf_reg;

  assign de_final = final_reg[de_index];
  assign de_end = end_reg[de_index];
  assign de_taken = taken_reg[de_index];
  assign de_target = target_reg[de_index];
  assign de_cfi = cfi_reg[de_index];

  // micro-op cache delivery stage
  wire [IDX_W-1:0] ue_index = ue_ptr[IDX_W-1:0];
  assign ue_final = final_reg[ue_index];
  assign ue_end = end_reg[ue_index];
  assign ue_taken = taken_reg[ue_index];
  assign ue_target = target_reg[ue_index];
  assign ue_cfi = cfi_reg[ue_index];

  // The entry after it, final only once allocated. Its fields are read by the same index
  // from the entries rotated by one, so the increment stays off the read path.
  reg [DEPTH-1:0] un_final_row;
  reg [DEPTH-1:0] un_taken_row;
  reg [OFF_W-1:0] un_end_row[0:DEPTH-1];
  reg [VA_W-1:0] un_target_row[0:DEPTH-1];
  reg [CFI_W-1:0] un_cfi_row[0:DEPTH-1];

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      un_final_row[i] = final_reg[(i+1)%DEPTH];
      un_taken_row[i] = taken_reg[(i+1)%DEPTH];
      un_end_row[i] = end_reg[(i+1)%DEPTH];
      un_target_row[i] = target_reg[(i+1)%DEPTH];
      un_cfi_row[i] = cfi_reg[(i+1)%DEPTH];
    end
  end

  assign un_final = un_final_row[ue_index] && ptr_inc(ue_ptr) != enq_reg;
  assign un_end = un_end_row[ue_index];
  assign un_taken = un_taken_row[ue_index];
  assign un_target = un_target_row[ue_index];
  assign un_cfi = un_cfi_row[ue_index];

  // The commit view holds the entry at the next commit pointer, loaded with this cycle's
  // writes to it, so the commit outputs leave flops except for a rewrite of this cycle.
  wire [IDX_W-1:0] view_index = commit_next[IDX_W-1:0];
  reg [LINE_W-1:0] cv_line_reg;
  reg [LINE_W-1:0] cv_line_next_reg;
  reg [OFF_W-1:0] cv_end_reg;
  reg cv_taken_reg;
  reg [CFI_W-1:0] cv_cfi_reg;
  reg [1:0] cv_hcnt_reg;
  reg [1:0] cv_hbits_reg;
  reg cv_mispred_reg;
  reg cv_exit_next_reg;

  wire [LINE_W-1:0] view_line = alloc_we[view_index] ? alloc_start_pc[VA_W-1:WIN_OFF_W] :
      start_pc_reg[view_index][VA_W-1:WIN_OFF_W];

  always @(posedge clk) begin
    cv_line_reg <= view_line;
    cv_line_next_reg <= view_line + 1'b1;
  end

  always @(posedge clk) begin
    if (alloc_we[view_index]) begin
      cv_end_reg <= alloc_end;
      cv_taken_reg <= alloc_taken;
      cv_cfi_reg <= `HF_CFI_NONE;
      cv_hcnt_reg <= 2'd0;
      cv_hbits_reg <= 2'd0;
      cv_mispred_reg <= 1'b0;
      cv_exit_next_reg <= 1'b0;
    end else if (rd_we[view_index]) begin
      cv_end_reg <= rd_end;
      cv_taken_reg <= rd_taken;
      cv_cfi_reg <= rd_cfi;
      cv_hcnt_reg <= rd_hcnt;
      cv_hbits_reg <= rd_hbits;
      cv_mispred_reg <= mispred_reg[view_index] | rd_mispred;
      cv_exit_next_reg <= rd_exit_next;
    end else if (f2_we[view_index]) begin
      cv_end_reg <= f2_end;
      cv_taken_reg <= f2_taken;
      cv_cfi_reg <= f2_cfi;
      cv_hcnt_reg <= f2_hcnt;
      cv_hbits_reg <= f2_hbits;
      cv_mispred_reg <= mispred_reg[view_index];
      cv_exit_next_reg <= 1'b0;
    end else begin
      cv_end_reg <= end_reg[view_index];
      cv_taken_reg <= taken_reg[view_index];
      cv_cfi_reg <= cfi_reg[view_index];
      cv_hcnt_reg <= hcnt_reg[view_index];
      cv_hbits_reg <= hbits_reg[view_index];
      cv_mispred_reg <= mispred_reg[view_index];
      cv_exit_next_reg <= exit_next_reg[view_index];
    end
  end

  // commit, seeing a rewrite of the same block in this cycle
  wire commit_rewrite = rd_write && (rd_ptr == commit_reg);
  wire [OFF_W-1:0] commit_end = commit_rewrite ? rd_end : cv_end_reg;

  assign cm_valid = commit_fire;
  assign cm_ptr = commit_reg;
  assign cm_hcnt = commit_rewrite ? rd_hcnt : cv_hcnt_reg;
  assign cm_hbits = commit_rewrite ? rd_hbits : cv_hbits_reg;
  assign cm_taken = commit_rewrite ? rd_taken : cv_taken_reg;
  assign cm_cfi = commit_rewrite ? rd_cfi : cv_cfi_reg;
  assign cm_mispred = cv_mispred_reg | (commit_rewrite & rd_mispred);
  assign cm_exit_pc = {cv_line_reg, commit_end, 1'b0};

  // the return address of the view and that of a rewrite are formed apart and selected last
  function [VA_W-1:0] return_address;
    input exit_next;
    input [OFF_W-1:0] exit_end;
    reg [OFF_W-1:0] exit_end_next;
    begin
      exit_end_next = exit_end + 1'b1;
      if (exit_next) begin
        return_address = {cv_line_next_reg, {(WIN_OFF_W - 2) {1'b0}}, 2'b10};
      end else if (exit_end == LAST_PARCEL) begin
        return_address = {cv_line_next_reg, {WIN_OFF_W{1'b0}}};
      end else begin
        return_address = {cv_line_reg, exit_end_next, 1'b0};
      end
    end
  endfunction

  wire [VA_W-1:0] view_ret_addr = return_address(cv_exit_next_reg, cv_end_reg);
  wire [VA_W-1:0] rewrite_ret_addr = return_address(rd_exit_next, rd_end);
  assign cm_ret_addr = commit_rewrite ? rewrite_ret_addr : view_ret_addr;

  // training view of the oldest committed entry
  // A flush moves the train pointer to the commit pointer, which the late commit port
  // decides, and clears the view, so the view follows the pointer without the flush.
  wire [PTR_W-1:0] view_next = train_fire ? train_follow : train_reg;
  wire [IDX_W-1:0] train_next_index = view_next[IDX_W-1:0];
  wire [DEPTH-1:0] entry_write = alloc_we | rd_we | f2_we | pw_we | sw_we | hw_we;

  hf_ftq_train u_train (
      .clk(clk),
      .rst_n(rst_n),
      .pred_flush(pred_flush),
      .train_reg(train_reg),
      .view_next(view_next),
      .commit_reg(commit_reg),
      .commit_inc(ptr_inc(commit_reg)),
      .commit_fire(commit_fire),
      .entry_write(entry_write),
      .row_start_pc(start_pc_reg[train_next_index]),
      .row_end(end_reg[train_next_index]),
      .row_taken(taken_reg[train_next_index]),
      .row_target(target_reg[train_next_index]),
      .row_cfi(cfi_reg[train_next_index]),
      .row_mispred(mispred_reg[train_next_index]),
      .row_slot_valid(slot_valid_reg[train_next_index]),
      .row_slot_off(slot_off_reg[train_next_index]),
      .row_slot_cfi(slot_cfi_reg[train_next_index]),
      .row_pd_valid(pd_valid_reg[train_next_index]),
      .row_pd_straddle(pd_straddle_reg[train_next_index]),
      .row_way_valid(hit_way_valid_reg[train_next_index]),
      .row_way(hit_way_reg[train_next_index]),
      .f2_valid(f2_valid),
      .f2_index(f2_index),
      .f2_meta(f2_meta),
      .pw_valid(pw_valid),
      .pw_index(pw_index),
      .pw_slot_off(pw_slot_off),
      .pw_slot_cfi(pw_slot_cfi),
      .pw_slot_rvc(pw_slot_rvc),
      .pw_slot_target(pw_slot_target),
      .sw_valid(sw_valid),
      .sw_index(sw_index),
      .sw_cfi(sw_cfi),
      .sw_target(sw_target),
      .view_ready(view_ready),
      .tr_start_pc(tr_start_pc),
      .tr_end(tr_end),
      .tr_taken(tr_taken),
      .tr_target(tr_target),
      .tr_cfi(tr_cfi),
      .tr_mispred(tr_mispred),
      .tr_slot_valid(tr_slot_valid),
      .tr_slot_off(tr_slot_off),
      .tr_slot_cfi(tr_slot_cfi),
      .tr_pd_valid(tr_pd_valid),
      .tr_pd_off(tr_pd_off),
      .tr_pd_cfi(tr_pd_cfi),
      .tr_pd_rvc(tr_pd_rvc),
      .tr_pd_target(tr_pd_target),
      .tr_way_valid(tr_way_valid),
      .tr_way(tr_way),
      .tr_meta(tr_meta)
  );

  // hit way of the entry after the train pointer, loaded with this cycle's writes to it
  wire [IDX_W-1:0] follow_next_index = (train_next_index == LAST_INDEX) ? {IDX_W{1'b0}} :
      train_next_index + 1'b1;
  reg next_way_valid_reg;
  reg [1:0] next_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_way_valid_reg <= 1'b0;
    end else if (alloc_we[follow_next_index]) begin
      next_way_valid_reg <= 1'b0;
    end else if (hw_we[follow_next_index]) begin
      next_way_valid_reg <= 1'b1;
    end else begin
      next_way_valid_reg <= hit_way_valid_reg[follow_next_index];
    end
  end

  always @(posedge clk) begin
    if (hw_we[follow_next_index]) begin
      next_way_reg <= hw_way;
    end else begin
      next_way_reg <= hit_way_reg[follow_next_index];
    end
  end

  assign tr_ptr = train_reg;
  assign tr_next_way_valid = (train_follow != enq_reg) && next_way_valid_reg;
  assign tr_next_way = next_way_reg;

  // events
  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`HF_EV_W{1'b0}};
    end else begin
      events_reg <= {`HF_EV_W{1'b0}};
      events_reg[`HF_EVQ_COMMIT] <= commit_fire;
      events_reg[`HF_EVQ_COND0] <= commit_fire && (cm_hcnt != 2'd0);
      events_reg[`HF_EVQ_COND1] <= commit_fire && (cm_hcnt == 2'd2);
    end
  end

  assign events = events_reg;

endmodule
