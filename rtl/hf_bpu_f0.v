`include "hf_defs.vh"

module hf_bpu_f0 (
    input wire clk,
    input wire rst_n,
    input wire [1:0] priv,
    // only the translation mode of satp matters here
    // verilator lint_off UNUSEDSIGNAL
    input wire [63:0] satp,
    // verilator lint_on UNUSEDSIGNAL
    input wire f0_run,
    input wire sweep_done,
    input wire [`HF_VA_W-1:0] start_pc,
    input wire start_bad,
    input wire start_ovf,
    input wire be_take,
    input wire be_restart,
    input wire [`HF_VA_W-1:0] be_target,
    input wire be_target_bad,
    input wire be_target_ovf,
    input wire er_take,
    input wire [`HF_VA_W-1:0] rd_target,
    input wire er_target_ovf,
    input wire ovr_win,
    input wire ovr_base_win,
    input wire [`HF_VA_W-1:0] ovr_target,
    input wire ovr_ovf,
    input wire ovr_way_valid,
    input wire [1:0] ovr_way,
    output wire lookup_valid,
    output wire [`HF_VA_W-1:0] lookup_pc,
    input wire ub_hit_raw,
    input wire [`HF_OFF_W-1:0] ub_end,
    input wire ub_taken_raw,
    input wire [`HF_VA_W-1:0] ub_target,
    input wire [`HF_CFI_W-1:0] ub_cfi,
    input wire [1:0] ub_hcnt,
    input wire [1:0] ub_hbits,
    input wire ub_way_valid,
    input wire [1:0] ub_way,
    input wire ub_has_br,
    input wire ub_has_ind,
    input wire ub_has_ret,
    input wire [`HF_VA_W-1:0] ras_top,
    input wire ras_live,
    output wire alloc_valid,
    input wire alloc_ready,
    input wire [`HF_FTQ_PTR_W-1:0] alloc_ptr,
    output wire [`HF_VA_W-1:0] alloc_start_pc,
    output wire alloc_va_bad,
    output wire alloc_va_ovf,
    output wire [`HF_OFF_W-1:0] alloc_end,
    output wire alloc_taken,
    output wire [`HF_VA_W-1:0] alloc_target,
    output wire alloc_way_valid,
    output wire [1:0] alloc_way,
    output wire issue_valid,
    output wire [`HF_BPU_REC_W-1:0] issue_rec
);

  localparam VA_W = `HF_VA_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam WIN_W = `HF_WIN_OFF_W;
  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};

  // F0 modes
  localparam [1:0] F0_RUN = 2'd0;
  localparam [1:0] F0_FIRST = 2'd1;
  localparam [1:0] F0_STOP = 2'd2;

  `include "hf_bpu_rec.vh"
  `include "hf_bpu_start.vh"

  // start address outside the translation mode, on the 48 bits kept
  function mode_bad;
    input [VA_W-1:38] va;
    input bare;
    input short;
    begin
      if (bare) begin
        mode_bad = |va[VA_W-1:44];
      end else if (short) begin
        mode_bad = !(&va[VA_W-1:38] || ~|va[VA_W-1:38]);
      end else begin
        mode_bad = 1'b0;
      end
    end
  endfunction

  reg [1:0] f0_mode_reg;
  reg [1:0] f0_mode_next;
  reg [VA_W-1:0] pc_reg;
  reg [VA_W-1:0] pc_next;
  reg bad_reg;
  reg bad_next;
  reg ovf_reg;
  reg ovf_next;

  // The lookup starts from the override taken without the early redirect, which arrives late
  // and differs from it only in a cycle that takes the early redirect. That cycle allocates
  // nothing and loads the redirect, so its lookup, mode and stack top are never used.
  wire [1:0] f0_mode = ovr_base_win ? F0_RUN : f0_mode_reg;
  wire [VA_W-1:0] pc_f0 = ovr_base_win ? ovr_target : pc_reg;
  wire untranslated = priv == `HF_PRIV_M || satp[63:60] == `HF_SATP_BARE;
  wire sv39 = satp[63:60] == `HF_SATP_SV39;
  wire ovf_f0 = ovr_base_win ? ovr_ovf : ovf_reg;
  wire mode_bad_f0 = mode_bad(pc_f0[VA_W-1:38], untranslated, sv39);
  wire bad_f0 = (f0_mode == F0_FIRST && bad_reg) || mode_bad_f0 || ovf_f0;
  wire f0_alloc_mode = f0_mode == F0_RUN || f0_mode == F0_FIRST;

  assign lookup_valid = f0_run && f0_alloc_mode;
  assign lookup_pc = pc_f0;

  // next-address select
  wire ub_hit = ub_hit_raw && !bad_f0;
  wire ub_taken = ub_hit && ub_taken_raw;
  wire [VA_W-1:0] seq_pc = next_window(pc_f0);
  // Stack operations of the blocks issued in the last two cycles, which are in F1 and F2 and
  // which the stack top register still lacks. A return takes the youngest known top, and the
  // entry's target where that needs the entry below the top. An override discards both blocks.
  reg push1_reg;
  reg pop1_reg;
  reg push2_reg;
  reg pop2_reg;
  reg [VA_W-1:0] ret1_reg;
  reg [VA_W-1:0] ret2_reg;
  reg redirect1_reg;
  reg redirect2_reg;

  wire push1 = push1_reg && !ovr_base_win;
  wire pop1 = pop1_reg && !ovr_base_win;
  wire push2 = push2_reg && !ovr_base_win;
  wire pop2 = pop2_reg && !ovr_base_win;

  // the stack top register is repaired and searched in the two cycles after a redirect
  wire top_ready = ovr_base_win || !(redirect1_reg || redirect2_reg);
  wire top_unchanged = (pop1 && push2) || (!pop1 && !push2 && !pop2);
  wire spec_live = push1 || (!pop1 && push2) || (top_unchanged && ras_live && top_ready);
  wire [VA_W-1:0] spec_top = push1 ? ret1_reg : (!pop1 && push2) ? ret2_reg : ras_top;

  // A hit not taken carries its fall-through, which lies inside the window after a cut. A
  // return takes the speculative top, a register select, so the loop gains one mux level.
  wire ub_ret_top = ub_has_ret && spec_live;
  wire [VA_W-1:0] ub_next_pc = ub_ret_top ? spec_top : ub_target;
  wire [VA_W-1:0] f0_next_pc = ub_hit ? ub_next_pc : seq_pc;
  wire f0_tage = !bad_f0 && !(ub_hit && !ub_has_br);

  // The overflow of the next start is registered with it and joins bad_f0 a cycle later,
  // which keeps it out of the one-cycle address loop.
  wire seq_ovf = !pc_f0[VA_W-1] && &pc_f0[VA_W-2:WIN_W];
  wire ub_ovf = relative(ub_taken_raw, ub_cfi) && overflow48(pc_f0[VA_W-1], ub_target[VA_W-1-:2]);
  wire f0_next_ovf = ub_hit ? ub_ovf : seq_ovf;

  wire [REC_W-1:0] f0_rec = {
    ub_hit ? ub_hbits : 2'd0,
    ub_hit ? ub_hcnt : 2'd0,
    ub_taken ? ub_cfi : `HF_CFI_NONE,
    f0_next_pc,
    ub_taken,
    ub_hit ? ub_end : LAST_PARCEL,
    ub_hit && ub_has_ret,
    ub_hit && ub_has_ind,
    ub_hit && ub_has_br,
    ub_hit,
    f0_tage,
    bad_f0,
    pc_f0,
    alloc_ptr
  };

  // every allocated block issues its predictor reads in its allocation cycle
  assign alloc_valid = f0_run && f0_alloc_mode && !be_take && !er_take;
  wire alloc_fire = alloc_valid && alloc_ready;

  assign issue_valid = alloc_fire;
  assign issue_rec   = f0_rec;

  // return address of an issued call, as F2 forms it
  wire [CFI_W-1:0] issue_cfi = issue_rec[R_CFI+:CFI_W];
  wire [VA_W-1:WIN_W] issue_window = issue_rec[R_PC+WIN_W+:VA_W-WIN_W];
  wire [OFF_W-1:0] issue_end = issue_rec[R_END+:OFF_W];
  wire issue_push = issue_valid && issue_rec[R_TAKEN] &&
      (issue_cfi == `HF_CFI_CALL || issue_cfi == `HF_CFI_ICALL);
  wire issue_pop = issue_valid && issue_rec[R_TAKEN] && issue_cfi == `HF_CFI_RET;
  wire [VA_W-1:0] issue_ret_addr = {issue_window, {WIN_W{1'b0}}} +
      {{(VA_W - OFF_W - 2) {1'b0}}, {1'b0, issue_end} + {{OFF_W{1'b0}}, 1'b1}, 1'b0};

  always @(posedge clk) begin
    if (!rst_n || be_take || er_take) begin
      push1_reg <= 1'b0;
      pop1_reg  <= 1'b0;
      push2_reg <= 1'b0;
      pop2_reg  <= 1'b0;
    end else begin
      push1_reg <= issue_push;
      pop1_reg  <= issue_pop;
      push2_reg <= push1;
      pop2_reg  <= pop1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      redirect1_reg <= 1'b0;
      redirect2_reg <= 1'b0;
    end else begin
      redirect1_reg <= be_take || er_take;
      redirect2_reg <= redirect1_reg;
    end
  end

  always @(posedge clk) begin
    if (issue_push) begin
      ret1_reg <= issue_ret_addr;
    end
    if (push1) begin
      ret2_reg <= ret1_reg;
    end
  end

  assign alloc_start_pc = pc_f0;
  assign alloc_va_bad = bad_f0;
  assign alloc_va_ovf = ovf_f0;
  assign alloc_end = f0_rec[R_END+:OFF_W];
  assign alloc_taken = ub_taken;
  assign alloc_target = f0_next_pc;

  // The way read at F0 belongs to the block that follows, so it is held until
  // the next allocation. A block started by an override takes the F2 way. A return that
  // takes a stage or the stack top goes elsewhere than the entry's target, so it sends no way.
  reg next_way_valid_reg;
  reg [1:0] next_way_reg;

  assign alloc_way_valid = ovr_base_win ? ovr_way_valid : f0_mode == F0_RUN && next_way_valid_reg;
  assign alloc_way = ovr_base_win ? ovr_way : next_way_reg;

  always @* begin
    f0_mode_next = f0_mode;
    pc_next = pc_reg;
    bad_next = bad_reg;
    ovf_next = ovf_f0;
    if (sweep_done) begin
      f0_mode_next = F0_FIRST;
      pc_next = (be_take && be_restart) ? be_target : start_pc;
      bad_next = (be_take && be_restart) ? be_target_bad : start_bad;
      ovf_next = (be_take && be_restart) ? be_target_ovf : start_ovf;
    end else if (be_take) begin
      f0_mode_next = F0_FIRST;
      pc_next = be_target;
      bad_next = be_target_bad;
      ovf_next = be_target_ovf;
    end else if (er_take) begin
      f0_mode_next = F0_FIRST;
      pc_next = rd_target;
      bad_next = 1'b0;
      ovf_next = er_target_ovf;
    end else begin
      case (f0_mode)
        F0_RUN: begin
          pc_next = alloc_fire ? f0_next_pc : pc_f0;
          if (alloc_fire) begin
            ovf_next = f0_next_ovf;
          end
          if (alloc_fire && bad_f0) begin
            f0_mode_next = F0_STOP;
          end
        end
        F0_FIRST: begin
          if (alloc_fire) begin
            pc_next = f0_next_pc;
            ovf_next = f0_next_ovf;
            f0_mode_next = bad_f0 ? F0_STOP : F0_RUN;
          end
        end
        default: begin
          f0_mode_next = F0_STOP;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      f0_mode_reg <= F0_STOP;
      bad_reg <= 1'b0;
      ovf_reg <= 1'b0;
    end else begin
      f0_mode_reg <= f0_mode_next;
      bad_reg <= bad_next;
      ovf_reg <= ovf_next;
    end
  end

  // the address moves only when a block is allocated or a redirect loads it
  wire pc_load = sweep_done || be_take || er_take || ovr_win || alloc_fire;

  always @(posedge clk) begin
    if (pc_load) begin
      pc_reg <= pc_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || be_take || er_take || !f0_run) begin
      next_way_valid_reg <= 1'b0;
    end else if (alloc_fire) begin
      next_way_valid_reg <= ub_hit && ub_way_valid && !ub_ret_top;
    end else if (ovr_win) begin
      next_way_valid_reg <= ovr_way_valid;
    end
  end

  // a stalled override block keeps the F2 way for its retry
  always @(posedge clk) begin
    if (alloc_fire) begin
      next_way_reg <= ub_way;
    end else if (ovr_win) begin
      next_way_reg <= ovr_way;
    end
  end

endmodule
