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
    output wire un_final,
    output wire [`HF_OFF_W-1:0] un_end,
    output wire un_taken,
    output wire [`HF_VA_W-1:0] un_target,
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
  localparam META_W = `HF_BPU_META_W;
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

  // Pointers are ordered by their distance from the train pointer. A full queue puts the
  // enqueue pointer one lap ahead of it, where the wrap-bit compare cannot tell the order.
  function [IDX_W:0] lap_distance;
    input [PTR_W-1:0] ptr;
    input [PTR_W-1:0] base;
    begin
      if (ptr[PTR_W-1] == base[PTR_W-1]) begin
        lap_distance = {1'b0, ptr[IDX_W-1:0]} - {1'b0, base[IDX_W-1:0]};
      end else begin
        lap_distance = {1'b0, ptr[IDX_W-1:0]} + DEPTH[IDX_W:0] - {1'b0, base[IDX_W-1:0]};
      end
    end
  endfunction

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
  reg [PTR_W-1:0] meta_ptr_reg;
  reg meta_loaded_reg;
  reg [`HF_EV_W-1:0] events_reg;

  // A commit of the block that the backend redirect of this cycle rewrites waits one cycle,
  // so that it sees the rewrite, which lands from the registered redirect in the next cycle.
  reg cm_wait_reg;
  wire cm_wait_now = be_commit_valid && cm_hold_valid && cm_hold_ptr == commit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cm_wait_reg <= 1'b0;
    end else begin
      cm_wait_reg <= cm_wait_now;
    end
  end

  // redirect rewind, visible to allocation and fetch in the same cycle
  wire commit_fire = (be_commit_valid && !cm_wait_now) || cm_wait_reg;
  wire [PTR_W-1:0] commit_next = commit_fire ? ptr_inc(commit_reg) : commit_reg;
  // no commit arrives while a registered restart is applied, so the restart takes the
  // commit pointer from its register and the commit port stays off the fetch path
  wire [PTR_W-1:0] rd_enq = rd_all ? commit_reg : rd_keep ? ptr_inc(rd_ptr) : rd_ptr;
  wire [PTR_W-1:0] enq_now = rd_valid ? rd_enq : enq_reg;
  wire fetch_past_enq = lap_distance(fetch_reg, train_reg) > lap_distance(enq_now, train_reg);
  wire [PTR_W-1:0] fetch_now = (rd_valid && fetch_past_enq) ? enq_now : fetch_reg;
  wire rd_write = rd_valid & ~rd_all & rd_keep;

  // The registered backend redirect rewinds the queue a cycle after its arrival, so the
  // full test and the backend lookup take its rewind, to let the first block allocate in
  // that cycle. Early redirects and overrides name younger blocks and are left out.
  wire [PTR_W-1:0] enq_view = rd_flush_self ? rd_enq : enq_reg;

  // allocation
  wire full = (enq_view[IDX_W-1:0] == train_reg[IDX_W-1:0]) &&
      (enq_view[PTR_W-1] != train_reg[PTR_W-1]);
  wire alloc_fire = alloc_valid & ~full;
  wire [PTR_W-1:0] enq_next = alloc_fire ? ptr_inc(enq_now) : enq_now;

  assign alloc_ready = ~full;
  assign alloc_ptr   = enq_now;

  // fetch head, bypassing the allocating entry when fetch has caught up
  wire [IDX_W-1:0] fetch_index = fetch_reg[IDX_W-1:0];
  wire fetch_bypass = (fetch_now == enq_now);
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

  // prefetch pointer, kept between the fetch and enqueue pointers
  localparam [IDX_W:0] PF_DIST = `HF_PF_DIST;
  reg pf_valid_reg;
  reg [VA_W-1:0] pf_start_pc_reg;
  wire [PTR_W-1:0] pf_floor = lap_distance(fetch_now, train_reg) > lap_distance(pf_reg, train_reg) ?
      fetch_now : pf_reg;
  wire [PTR_W-1:0] pf_now = lap_distance(pf_floor, train_reg) > lap_distance(enq_now, train_reg) ?
      enq_now : pf_floor;
  wire pf_fire = pf_valid_reg && pf_ready && (pf_now != enq_now);
  wire [PTR_W-1:0] pf_step = pf_fire ? ptr_inc(pf_now) : pf_now;

  // The next block for prefetch is read a cycle ahead into a register, so that a rewind
  // does not reach pf_valid. Prefetch takes nothing in a redirect cycle.
  wire [PTR_W-1:0] pf_next = lap_distance(fetch_next, train_reg) > lap_distance(pf_step, train_reg) ?
      fetch_next : pf_step;
  wire [IDX_W:0] pf_ahead = (pf_next[PTR_W-1] == fetch_next[PTR_W-1]) ?
      {1'b0, pf_next[IDX_W-1:0]} - {1'b0, fetch_next[IDX_W-1:0]} :
      {1'b0, pf_next[IDX_W-1:0]} + DEPTH[IDX_W:0] - {1'b0, fetch_next[IDX_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_valid_reg <= 1'b0;
    end else begin
      pf_valid_reg <= (pf_next != enq_next) && (pf_ahead < PF_DIST);
    end
  end

  always @(posedge clk) begin
    if (alloc_fire && pf_next == enq_now) begin
      pf_start_pc_reg <= alloc_start_pc;
    end else begin
      pf_start_pc_reg <= start_pc_reg[pf_next[IDX_W-1:0]];
    end
  end

  assign pf_valid = pf_valid_reg;
  assign pf_start_pc = pf_start_pc_reg;

  // training sequencer, metadata read one cycle ahead of presentation
  wire train_pending = (train_reg != commit_reg);
  wire train_fire = tr_valid & tr_ready;
  wire [PTR_W-1:0] train_next = pred_flush ? commit_next : train_fire ? ptr_inc(
      train_reg
  ) : train_reg;
  wire meta_we = f2_valid;
  wire meta_write_hit = meta_we && (f2_ptr[IDX_W-1:0] == meta_ptr_reg[IDX_W-1:0]);
  wire meta_hold = meta_loaded_reg && !meta_write_hit && (meta_ptr_reg == train_next);
  wire meta_re = (train_next != commit_next) && !meta_hold;
  wire [IDX_W-1:0] train_index = train_reg[IDX_W-1:0];
  wire [PTR_W-1:0] train_follow = ptr_inc(train_reg);
  wire [IDX_W-1:0] follow_index = train_follow[IDX_W-1:0];

  assign tr_valid = train_pending & meta_loaded_reg & (meta_ptr_reg == train_reg) & ~pred_flush;

  // a read in the cycle of a write to the same row returns the old word, so it is not trusted
  always @(posedge clk) begin
    if (!rst_n || pred_flush) begin
      meta_loaded_reg <= 1'b0;
      meta_ptr_reg <= {PTR_W{1'b0}};
    end else if (meta_re) begin
      meta_loaded_reg <= !(meta_we && (f2_ptr[IDX_W-1:0] == train_next[IDX_W-1:0]));
      meta_ptr_reg <= train_next;
    end else if (meta_write_hit) begin
      meta_loaded_reg <= 1'b0;
    end
  end

  hf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (META_W),
      .ADDR_W(IDX_W)
  ) u_meta (
      .clk(clk),
      .re(meta_re),
      .raddr(train_next[IDX_W-1:0]),
      .rdata(tr_meta),
      .we(meta_we),
      .waddr(f2_ptr[IDX_W-1:0]),
      .wdata(f2_meta)
  );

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
  wire [VA_W-1:0] sw_slot_target = sw_cfi <= `HF_CFI_CALL ? sw_target : {VA_W{1'b0}};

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
      taken_reg   <= {DEPTH{1'b0}};
      final_reg   <= {DEPTH{1'b0}};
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
            cfi_reg[i]   <= f2_cfi;
            hcnt_reg[i]  <= f2_hcnt;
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
      pd_straddle_reg <= {DEPTH{1'b0}};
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

  // Predecoded transfers are read only by training, so they sit in two macros read with
  // the metadata. The straddle write has a macro of its own because it can arrive in the
  // same cycle as the write-back of another block.
  localparam PD_OFF = 0;
  localparam PD_CFI = PD_OFF + SLOTS * OFF_W;
  localparam PD_RVC = PD_CFI + SLOTS * CFI_W;
  localparam PD_TARGET = PD_RVC + SLOTS;
  localparam PD_W = PD_TARGET + SLOTS * VA_W;
  localparam SD_CFI = 0;
  localparam SD_TARGET = SD_CFI + CFI_W;
  localparam SD_W = SD_TARGET + VA_W;

  wire [PD_W-1:0] pd_row;
  wire [SD_W-1:0] sd_row;

  // each macro is read only for an entry whose transfers it holds
  wire [IDX_W-1:0] pd_read_index = train_next[IDX_W-1:0];
  wire pd_from_straddle = pd_straddle_reg[pd_read_index];
  wire pd_re = meta_re && |pd_valid_reg[pd_read_index] && !pd_from_straddle;
  wire sd_re = meta_re && pd_from_straddle;

  hf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (PD_W),
      .ADDR_W(IDX_W)
  ) u_pd (
      .clk(clk),
      .re(pd_re),
      .raddr(pd_read_index),
      .rdata(pd_row),
      .we(pw_valid),
      .waddr(pw_ptr[IDX_W-1:0]),
      .wdata({pw_slot_target, pw_slot_rvc, pw_slot_cfi, pw_slot_off})
  );

  hf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (SD_W),
      .ADDR_W(IDX_W)
  ) u_sd (
      .clk(clk),
      .re(sd_re),
      .raddr(pd_read_index),
      .rdata(sd_row),
      .we(sw_valid),
      .waddr(sw_ptr[IDX_W-1:0]),
      .wdata({sw_slot_target, sw_cfi})
  );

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
  assign bl_next_alloc = ptr_inc(bl_ptr) != enq_view;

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

  // the entry after it, final only once allocated
  wire [PTR_W-1:0] un_ptr = ptr_inc(ue_ptr);
  wire [IDX_W-1:0] un_index = un_ptr[IDX_W-1:0];
  assign un_final = final_reg[un_index] && un_ptr != enq_reg;
  assign un_end = end_reg[un_index];
  assign un_taken = taken_reg[un_index];
  assign un_target = target_reg[un_index];

  // commit, seeing a rewrite of the same block in this cycle
  wire [IDX_W-1:0] commit_index = commit_reg[IDX_W-1:0];
  wire commit_rewrite = rd_write && (rd_ptr == commit_reg);
  wire [OFF_W-1:0] commit_end = commit_rewrite ? rd_end : end_reg[commit_index];
  wire [LINE_W-1:0] commit_line = start_pc_reg[commit_index][VA_W-1:WIN_OFF_W];
  wire [LINE_W-1:0] commit_line_next = commit_line + 1'b1;
  wire [OFF_W-1:0] commit_end_next = commit_end + 1'b1;

  assign cm_valid = commit_fire;
  assign cm_ptr = commit_reg;
  assign cm_hcnt = commit_rewrite ? rd_hcnt : hcnt_reg[commit_index];
  assign cm_hbits = commit_rewrite ? rd_hbits : hbits_reg[commit_index];
  assign cm_taken = commit_rewrite ? rd_taken : taken_reg[commit_index];
  assign cm_cfi = commit_rewrite ? rd_cfi : cfi_reg[commit_index];
  assign cm_mispred = mispred_reg[commit_index] | (commit_rewrite & rd_mispred);
  assign cm_exit_pc = {commit_line, commit_end, 1'b0};
  wire commit_exit_next = commit_rewrite ? rd_exit_next : exit_next_reg[commit_index];
  assign cm_ret_addr = commit_exit_next ? {commit_line_next, {(WIN_OFF_W - 2) {1'b0}}, 2'b10} :
      (commit_end == LAST_PARCEL) ? {commit_line_next, {WIN_OFF_W{1'b0}}} :
      {commit_line, commit_end_next, 1'b0};

  // training view of the oldest committed entry
  assign tr_ptr = train_reg;
  assign tr_start_pc = start_pc_reg[train_index];
  assign tr_end = end_reg[train_index];
  assign tr_taken = taken_reg[train_index];
  assign tr_target = target_reg[train_index];
  assign tr_cfi = cfi_reg[train_index];
  assign tr_mispred = mispred_reg[train_index];
  assign tr_slot_valid = slot_valid_reg[train_index];
  assign tr_slot_off = slot_off_reg[train_index];
  assign tr_slot_cfi = slot_cfi_reg[train_index];
  assign tr_pd_valid = pd_valid_reg[train_index];
  assign tr_pd_off = pd_straddle_reg[train_index] ? {SLOTS * OFF_W{1'b0}} : pd_row[PD_OFF+:SLOTS*OFF_W];
  assign tr_pd_cfi = pd_straddle_reg[train_index] ? {{(SLOTS - 1) * CFI_W{1'b0}}, sd_row[SD_CFI+:CFI_W]} :
      pd_row[PD_CFI+:SLOTS*CFI_W];
  assign tr_pd_rvc = pd_straddle_reg[train_index] ? {{(SLOTS - 1) {1'b0}}, 1'b1} :
      pd_row[PD_RVC+:SLOTS];
  assign tr_pd_target = pd_straddle_reg[train_index] ?
      {pd_row[PD_TARGET+VA_W+:VA_W], sd_row[SD_TARGET+:VA_W]} : pd_row[PD_TARGET+:SLOTS*VA_W];
  assign tr_way_valid = hit_way_valid_reg[train_index];
  assign tr_way = hit_way_reg[train_index];
  assign tr_next_way_valid = (train_follow != enq_reg) && hit_way_valid_reg[follow_index];
  assign tr_next_way = hit_way_reg[follow_index];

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
