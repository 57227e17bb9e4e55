`include "hf_defs.vh"

module hf_bpu (
    input wire clk,
    input wire rst_n,
    input wire [`HF_VA_W-1:0] reset_pc,
    input wire [1:0] priv,
    // only the translation mode of satp matters here
    // verilator lint_off UNUSEDSIGNAL
    input wire [63:0] satp,
    // verilator lint_on UNUSEDSIGNAL
    input wire be_rd_valid,
    input wire [`HF_RDK_W-1:0] be_rd_kind,
    input wire [`HF_FTQ_PTR_W-1:0] be_rd_ptr,
    input wire [`HF_OFF_W-1:0] be_rd_offset,
    input wire be_rd_rvc,
    input wire be_rd_first,
    input wire [`HF_CFI_W-1:0] be_rd_cfi,
    input wire be_rd_taken,
    input wire [63:0] be_rd_target,
    input wire er_valid,
    input wire [`HF_FTQ_PTR_W-1:0] er_ptr,
    input wire [`HF_OFF_W-1:0] er_end,
    input wire er_taken,
    input wire [`HF_VA_W-1:0] er_target,
    input wire [`HF_CFI_W-1:0] er_cfi,
    output wire alloc_valid,
    input wire alloc_ready,
    input wire [`HF_FTQ_PTR_W-1:0] alloc_ptr,
    output wire [`HF_VA_W-1:0] alloc_start_pc,
    output wire alloc_va_bad,
    output wire [`HF_OFF_W-1:0] alloc_end,
    output wire alloc_taken,
    output wire [`HF_VA_W-1:0] alloc_target,
    output wire alloc_way_valid,
    output wire [1:0] alloc_way,
    output wire f2_valid,
    output wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    output wire [`HF_OFF_W-1:0] f2_end,
    output wire f2_taken,
    output wire [`HF_VA_W-1:0] f2_target,
    output wire [`HF_CFI_W-1:0] f2_cfi,
    output wire [1:0] f2_hcnt,
    output wire [1:0] f2_hbits,
    output wire [`HF_BTB_SLOTS-1:0] f2_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] f2_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] f2_slot_cfi,
    output wire [`HF_BPU_META_W-1:0] f2_meta,
    output wire rd_valid,
    output wire rd_all,
    output wire rd_keep,
    output wire rd_flush_self,
    output wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    output wire [`HF_OFF_W-1:0] rd_end,
    output wire rd_taken,
    output wire [`HF_VA_W-1:0] rd_target,
    output wire [`HF_CFI_W-1:0] rd_cfi,
    output wire [1:0] rd_hcnt,
    output wire [1:0] rd_hbits,
    output wire rd_mispred,
    output wire rd_exit_next,
    output wire [`HF_FTQ_PTR_W-1:0] lk_ptr,
    // only the window base and bit 5 are used
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] lk_start_pc,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_BTB_SLOTS-1:0] lk_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] lk_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] lk_slot_cfi,
    input wire cm_valid,
    input wire [`HF_FTQ_PTR_W-1:0] cm_ptr,
    input wire [1:0] cm_hcnt,
    input wire [1:0] cm_hbits,
    input wire cm_taken,
    input wire [`HF_CFI_W-1:0] cm_cfi,
    // the path bit takes exit address bits 1 and 5
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] cm_exit_pc,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] cm_ret_addr,
    input wire tr_valid,
    output wire tr_ready,
    // training needs neither the pointer, the mispredict flag nor the own hit way
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] tr_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] tr_start_pc,
    input wire [`HF_OFF_W-1:0] tr_end,
    input wire tr_taken,
    input wire [`HF_VA_W-1:0] tr_target,
    input wire [`HF_CFI_W-1:0] tr_cfi,
    // verilator lint_off UNUSEDSIGNAL
    input wire tr_mispred,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_BTB_SLOTS-1:0] tr_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_slot_cfi,
    input wire [`HF_BTB_SLOTS-1:0] tr_pd_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_pd_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_pd_cfi,
    input wire [`HF_BTB_SLOTS-1:0] tr_pd_rvc,
    input wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] tr_pd_target,
    // verilator lint_off UNUSEDSIGNAL
    input wire tr_way_valid,
    input wire [1:0] tr_way,
    // verilator lint_on UNUSEDSIGNAL
    input wire tr_next_way_valid,
    input wire [1:0] tr_next_way,
    // the metadata is wider than what the tables return
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_BPU_META_W-1:0] tr_meta,
    // verilator lint_on UNUSEDSIGNAL
    input wire pred_flush_req,
    output wire pred_flush_busy,
    output wire init_busy,
    // no control bit affects prediction
    // verilator lint_off UNUSEDSIGNAL
    input wire [31:0] cfg_ctrl,
    // verilator lint_on UNUSEDSIGNAL
    output wire [`HF_EV_W-1:0] events
);

  localparam VA_W = `HF_VA_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam TAGE_META_W = `HF_TAGE_META_W;
  localparam BTB_META_W = `HF_BTB_META_W;
  localparam ITT_META_W = `HF_ITTAGE_META_W;
  localparam OWN_META_W = `HF_BPU_OWN_META_W;
  localparam SWEEP_W = 10;
  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};

  // system states
  localparam [2:0] SYS_SWEEP = 3'd0;
  localparam [2:0] SYS_RUN = 3'd1;
  localparam [2:0] SYS_WAIT_RD = 3'd2;
  localparam [2:0] SYS_WAIT_CM = 3'd3;
  localparam [2:0] SYS_CLEAR = 3'd4;

  // F0 modes
  localparam [1:0] F0_RUN = 2'd0;
  localparam [1:0] F0_FIRST = 2'd1;
  localparam [1:0] F0_READ = 2'd2;
  localparam [1:0] F0_STOP = 2'd3;

  // block record carried from F0 to F2, lsb first
  localparam R_PTR = 0;
  localparam R_PC = R_PTR + PTR_W;
  localparam R_BAD = R_PC + VA_W;
  localparam R_TAGE = R_BAD + 1;
  localparam R_HIT = R_TAGE + 1;
  localparam R_HAS_BR = R_HIT + 1;
  localparam R_HAS_IND = R_HAS_BR + 1;
  localparam R_HAS_RET = R_HAS_IND + 1;
  localparam R_END = R_HAS_RET + 1;
  localparam R_TAKEN = R_END + OFF_W;
  localparam R_TARGET = R_TAKEN + 1;
  localparam R_CFI = R_TARGET + VA_W;
  localparam R_HCNT = R_CFI + CFI_W;
  localparam R_HBITS = R_HCNT + 2;
  localparam REC_W = R_HBITS + 2;

  `include "hf_ftq_ptr.vh"

  function is_call;
    input [CFI_W-1:0] cfi;
    begin
      is_call = cfi == `HF_CFI_CALL || cfi == `HF_CFI_ICALL;
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the window offset bits are dropped
  function [VA_W-1:0] next_window;
    input [VA_W-1:0] pc;
    begin
      next_window = {pc[VA_W-1:5] + 1'b1, 5'd0};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // invalid fetch address for the translation mode
  wire untranslated = priv == `HF_PRIV_M || satp[63:60] == `HF_SATP_BARE;
  wire high_bad = !(&be_rd_target[63:47] || ~|be_rd_target[63:47]);
  wire sv39_bad = satp[63:60] == `HF_SATP_SV39 && !(&be_rd_target[47:38] || ~|be_rd_target[47:38]);
  wire be_target_bad = high_bad || (untranslated ? |be_rd_target[63:44] : sv39_bad);

  // redirect arbitration

  reg ovr_pending_reg;
  reg [PTR_W-1:0] ovr_ptr_reg;
  reg [OFF_W-1:0] ovr_end_reg;
  reg ovr_taken_reg;
  reg [VA_W-1:0] ovr_target_reg;
  reg [CFI_W-1:0] ovr_cfi_reg;
  reg [1:0] ovr_hcnt_reg;
  reg [1:0] ovr_hbits_reg;
  reg ovr_pathbit_reg;
  reg ovr_way_valid_reg;
  reg [1:0] ovr_way_reg;

  wire be_take = rst_n && be_rd_valid;
  wire er_take = rst_n && er_valid && !be_take;
  wire ovr_win = rst_n && ovr_pending_reg && !be_take && !er_take;

  wire be_mispred = be_rd_kind == `HF_RDK_MISPRED;
  wire be_flush = be_rd_kind == `HF_RDK_FLUSH;
  wire be_restart = be_rd_kind == `HF_RDK_RESTART;
  wire be_keep = !be_restart && (be_mispred || !be_rd_first);

  assign lk_ptr = be_take ? be_rd_ptr : er_ptr;
  wire [ VA_W-1:0] lk_base = {lk_start_pc[VA_W-1:5], 5'd0};

  // repaired history bits from the slots recorded at F2
  reg  [SLOTS-1:0] be_br_before;
  reg  [SLOTS-1:0] er_br_upto;
  always @* begin : repair_slots
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      be_br_before[i] = lk_slot_valid[i] && lk_slot_cfi[i*CFI_W+:CFI_W] == `HF_CFI_BR &&
          lk_slot_off[i*OFF_W+:OFF_W] < be_rd_offset;
      er_br_upto[i] = lk_slot_valid[i] && lk_slot_cfi[i*CFI_W+:CFI_W] == `HF_CFI_BR &&
          lk_slot_off[i*OFF_W+:OFF_W] <= er_end;
    end
  end

  wire [1:0] be_nbefore = {1'b0, be_br_before[0]} + {1'b0, be_br_before[1]};
  wire be_own = be_mispred && be_rd_cfi == `HF_CFI_BR;
  reg [1:0] be_hcnt;
  reg [1:0] be_hbits;
  always @* begin
    be_hcnt  = 2'd0;
    be_hbits = 2'd0;
    if (be_keep) begin
      if (be_own) begin
        be_hcnt  = be_nbefore == 2'd0 ? 2'd1 : 2'd2;
        be_hbits = be_nbefore == 2'd0 ? {1'b0, be_rd_taken} : {be_rd_taken, 1'b0};
      end else begin
        be_hcnt = be_nbefore;
      end
    end
  end

  wire [1:0] er_hcnt = {1'b0, er_br_upto[0]} + {1'b0, er_br_upto[1]};
  wire er_last_taken = er_taken && er_cfi == `HF_CFI_BR;
  wire [1:0] er_hbits = er_hcnt == 2'd2 ? {er_last_taken, 1'b0} :
      er_hcnt == 2'd1 ? {1'b0, er_last_taken} : 2'd0;

  // rewritten end, direction and target of the named block
  wire [OFF_W-1:0] be_last = (be_rd_offset == LAST_PARCEL) ? LAST_PARCEL :
      be_rd_offset + {{(OFF_W - 1) {1'b0}}, !be_rd_rvc};
  wire [OFF_W-1:0] be_end = be_mispred ? be_last : be_rd_offset - 1'b1;
  wire be_taken = be_mispred && be_rd_taken;
  wire [CFI_W-1:0] be_cfi = be_taken ? be_rd_cfi : `HF_CFI_NONE;
  wire [CFI_W-1:0] er_cfi_out = er_taken ? er_cfi : `HF_CFI_NONE;

  assign rd_valid = be_take || er_take || ovr_win;
  assign rd_all = be_take && be_restart;
  assign rd_keep = be_take ? be_keep : 1'b1;
  assign rd_flush_self = be_take;
  assign rd_ptr = be_take ? be_rd_ptr : er_take ? er_ptr : ovr_ptr_reg;
  assign rd_end = be_take ? be_end : er_take ? er_end : ovr_end_reg;
  assign rd_taken = be_take ? be_taken : er_take ? er_taken : ovr_taken_reg;
  assign rd_target = be_take ? be_rd_target[VA_W-1:0] : er_take ? er_target : ovr_target_reg;
  assign rd_cfi = be_take ? be_cfi : er_take ? er_cfi_out : ovr_cfi_reg;
  assign rd_hcnt = be_take ? be_hcnt : er_take ? er_hcnt : ovr_hcnt_reg;
  assign rd_hbits = be_take ? be_hbits : er_take ? er_hbits : ovr_hbits_reg;
  assign rd_mispred = be_take && be_mispred;
  // a taken 32-bit instruction at the last parcel ends in the next window
  assign rd_exit_next = be_take && be_mispred && be_taken && be_rd_offset == LAST_PARCEL &&
      !be_rd_rvc;

  // return stack repair of the named block
  wire [VA_W-1:0] be_ret_addr = lk_base + {{(VA_W - 6) {1'b0}}, be_rd_offset, 1'b0} +
      {{(VA_W - 3) {1'b0}}, be_rd_rvc ? 3'd2 : 3'd4};
  wire [VA_W-1:0] er_ret_addr = lk_base + {{(VA_W - 6) {1'b0}}, {1'b0, er_end} + 5'd1, 1'b0};
  wire rep_taken = be_take ? be_taken : er_taken;
  wire [CFI_W-1:0] rep_cfi = be_take ? be_rd_cfi : er_cfi;
  wire rd_pathbit = rd_end[0] ^ lk_start_pc[5];

  // discard test against this cycle's redirect
  function discarded;
    input [PTR_W-1:0] ptr;
    begin
      discarded = rd_valid && (rd_all || younger(ptr, rd_ptr) || (ptr == rd_ptr && !rd_keep));
    end
  endfunction

  // sweep and predictor flush

  reg [2:0] sys_state_reg;
  reg [2:0] sys_state_next;
  reg [SWEEP_W-1:0] sweep_cnt_reg;
  reg flush_busy_reg;
  reg flush_pending_reg;
  reg [PTR_W-1:0] flush_ptr_reg;
  reg [VA_W-1:0] start_pc_reg;
  reg start_bad_reg;

  wire sweeping = sys_state_reg == SYS_SWEEP;
  wire clearing = sys_state_reg == SYS_CLEAR;
  wire sweep_done = sweeping && &sweep_cnt_reg;
  wire f0_run = sys_state_reg == SYS_RUN || sys_state_reg == SYS_WAIT_RD;
  wire flush_needs_commit = be_keep && !(cm_valid && cm_ptr == be_rd_ptr);

  // a restart while the front end is held only replaces the start address
  wire save_start = be_take && ((be_restart && !f0_run) || sys_state_reg == SYS_WAIT_CM ||
      (sys_state_reg == SYS_WAIT_RD && be_flush));

  always @* begin
    sys_state_next = sys_state_reg;
    case (sys_state_reg)
      SYS_SWEEP: begin
        if (sweep_done) begin
          sys_state_next = SYS_RUN;
        end
      end
      SYS_RUN: begin
        if (pred_flush_req || flush_pending_reg) begin
          sys_state_next = SYS_WAIT_RD;
        end
      end
      SYS_WAIT_RD: begin
        if (be_take && be_flush) begin
          sys_state_next = flush_needs_commit ? SYS_WAIT_CM : SYS_CLEAR;
        end
      end
      SYS_WAIT_CM: begin
        if (be_take) begin
          sys_state_next = (!be_restart && flush_needs_commit) ? SYS_WAIT_CM : SYS_CLEAR;
        end else if (cm_valid && cm_ptr == flush_ptr_reg) begin
          sys_state_next = SYS_CLEAR;
        end
      end
      default: begin
        sys_state_next = SYS_SWEEP;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sys_state_reg <= SYS_SWEEP;
      sweep_cnt_reg <= {SWEEP_W{1'b0}};
      flush_busy_reg <= 1'b0;
      flush_pending_reg <= 1'b0;
      start_pc_reg <= reset_pc;
      start_bad_reg <= 1'b0;
    end else begin
      sys_state_reg <= sys_state_next;
      sweep_cnt_reg <= sweeping ? sweep_cnt_reg + 1'b1 : {SWEEP_W{1'b0}};
      if (sys_state_reg == SYS_RUN && sys_state_next == SYS_WAIT_RD) begin
        flush_busy_reg <= 1'b1;
        flush_pending_reg <= 1'b0;
      end else begin
        if (sweep_done) begin
          flush_busy_reg <= 1'b0;
        end
        if (pred_flush_req && !flush_busy_reg) begin
          flush_pending_reg <= 1'b1;
        end
      end
      if (save_start) begin
        start_pc_reg  <= be_rd_target[VA_W-1:0];
        start_bad_reg <= be_target_bad;
      end
    end
  end

  always @(posedge clk) begin
    if (be_take) begin
      flush_ptr_reg <= be_rd_ptr;
    end
  end

  assign init_busy = sweeping;
  assign pred_flush_busy = flush_busy_reg;

  // F0 lookup and allocation

  reg [1:0] f0_mode_reg;
  reg [1:0] f0_mode_next;
  reg [VA_W-1:0] pc_reg;
  reg [VA_W-1:0] pc_next;
  reg bad_reg;
  reg bad_next;
  reg [REC_W-1:0] pend_reg;

  wire [1:0] f0_mode = ovr_win ? F0_RUN : f0_mode_reg;
  wire [VA_W-1:0] pc_f0 = ovr_win ? ovr_target_reg : pc_reg;
  wire bad_f0 = f0_mode == F0_FIRST && bad_reg;
  wire f0_alloc_mode = f0_mode == F0_RUN || f0_mode == F0_FIRST;

  wire ub_hit_raw;
  wire [OFF_W-1:0] ub_end;
  wire ub_taken_raw;
  wire [VA_W-1:0] ub_target;
  wire [CFI_W-1:0] ub_cfi;
  wire [1:0] ub_hcnt;
  wire [1:0] ub_hbits;
  wire ub_way_valid;
  wire [1:0] ub_way;
  wire ub_has_br;
  wire ub_has_ind;
  wire ub_has_ret;

  wire ub_hit = ub_hit_raw && !bad_f0;
  wire ub_taken = ub_hit && ub_taken_raw;
  wire [VA_W-1:0] seq_pc = next_window(pc_f0);
  wire [VA_W-1:0] f0_next_pc = ub_taken ? ub_target : seq_pc;
  wire f0_tage = !bad_f0 && !(ub_hit && !ub_has_br);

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

  wire btb_hold;
  wire tage_hold;
  wire itt_hold;
  wire read_hold = btb_hold || tage_hold || itt_hold;

  // A block whose table reads are held is still allocated and issues its reads
  // from pend_reg later, so alloc_valid never depends on the table holds.
  assign alloc_valid = f0_run && f0_alloc_mode && !be_take && !er_take;
  wire alloc_fire = alloc_valid && alloc_ready;
  wire issue_direct = alloc_fire && f0_mode == F0_RUN && !read_hold;
  wire issue_pending = f0_run && f0_mode == F0_READ && !read_hold && !be_take && !er_take;

  assign alloc_start_pc = pc_f0;
  assign alloc_va_bad = bad_f0;
  assign alloc_end = f0_rec[R_END+:OFF_W];
  assign alloc_taken = ub_taken;
  assign alloc_target = f0_next_pc;

  // The way read at F0 belongs to the block that follows, so it is held until
  // the next allocation. A block started by an override takes the F2 way.
  reg next_way_valid_reg;
  reg [1:0] next_way_reg;

  assign alloc_way_valid = ovr_win ? ovr_way_valid_reg : f0_mode == F0_RUN && next_way_valid_reg;
  assign alloc_way = ovr_win ? ovr_way_reg : next_way_reg;

  always @* begin
    f0_mode_next = f0_mode;
    pc_next = pc_reg;
    bad_next = bad_reg;
    if (sweep_done) begin
      f0_mode_next = F0_FIRST;
      pc_next = (be_take && be_restart) ? be_rd_target[VA_W-1:0] : start_pc_reg;
      bad_next = (be_take && be_restart) ? be_target_bad : start_bad_reg;
    end else if (be_take) begin
      f0_mode_next = F0_FIRST;
      pc_next = be_rd_target[VA_W-1:0];
      bad_next = be_target_bad;
    end else if (er_take) begin
      f0_mode_next = F0_FIRST;
      pc_next = er_target;
      bad_next = 1'b0;
    end else begin
      case (f0_mode)
        F0_RUN: begin
          pc_next = alloc_fire ? f0_next_pc : pc_f0;
          if (alloc_fire && read_hold) begin
            f0_mode_next = F0_READ;
          end
        end
        F0_FIRST: begin
          if (alloc_fire) begin
            pc_next = f0_next_pc;
            f0_mode_next = F0_READ;
          end
        end
        F0_READ: begin
          if (issue_pending) begin
            f0_mode_next = pend_reg[R_BAD] ? F0_STOP : F0_RUN;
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
    end else begin
      f0_mode_reg <= f0_mode_next;
      bad_reg <= bad_next;
    end
  end

  always @(posedge clk) begin
    pc_reg <= pc_next;
    if (alloc_fire && !issue_direct) begin
      pend_reg <= f0_rec;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || be_take || er_take || !f0_run) begin
      next_way_valid_reg <= 1'b0;
    end else if (alloc_fire) begin
      next_way_valid_reg <= ub_hit && ub_way_valid;
    end else if (ovr_win) begin
      next_way_valid_reg <= ovr_way_valid_reg;
    end
  end

  // a stalled override block keeps the F2 way for its retry
  always @(posedge clk) begin
    if (alloc_fire) begin
      next_way_reg <= ub_way;
    end else if (ovr_win) begin
      next_way_reg <= ovr_way_reg;
    end
  end

  // F1 and F2 stages

  wire s1_in_valid = issue_direct || issue_pending;
  wire [REC_W-1:0] s1_in_rec = issue_pending ? pend_reg : f0_rec;

  reg s1_valid_reg;
  reg [REC_W-1:0] s1_rec_reg;
  reg s2_valid_reg;
  reg [REC_W-1:0] s2_rec_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s1_in_valid;
      s2_valid_reg <= s1_valid_reg && !discarded(s1_rec_reg[R_PTR+:PTR_W]);
    end
  end

  always @(posedge clk) begin
    if (s1_in_valid) begin
      s1_rec_reg <= s1_in_rec;
    end
    if (s1_valid_reg) begin
      s2_rec_reg <= s1_rec_reg;
    end
  end

  wire [PTR_W-1:0] s2_ptr = s2_rec_reg[R_PTR+:PTR_W];
  wire [VA_W-1:0] s2_pc = s2_rec_reg[R_PC+:VA_W];
  wire s2_bad = s2_rec_reg[R_BAD];
  wire s2_tage = s2_rec_reg[R_TAGE];
  wire s2_hit = s2_rec_reg[R_HIT];
  wire s2_itt = !s2_bad && !(s2_hit && !s2_rec_reg[R_HAS_IND]);
  wire [OFF_W-1:0] s2_start = s2_pc[1+:OFF_W];
  wire s2_live = s2_valid_reg && !discarded(s2_ptr);

  // F2 inputs from the tables
  wire btb_hit;
  // the hit way and provider flags travel in the metadata
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] btb_way;
  // verilator lint_on UNUSEDSIGNAL
  wire [SLOTS-1:0] btb_slot_valid;
  wire [SLOTS*OFF_W-1:0] btb_slot_off;
  wire [SLOTS*CFI_W-1:0] btb_slot_cfi;
  wire [SLOTS-1:0] btb_slot_rvc;
  wire [SLOTS*VA_W-1:0] btb_slot_target;
  wire [SLOTS-1:0] btb_slot_tway_valid;
  wire [SLOTS*2-1:0] btb_slot_tway;
  wire btb_ft_way_valid;
  wire [1:0] btb_ft_way;
  wire [BTB_META_W-1:0] btb_meta;
  wire [SLOTS-1:0] tage_final;
  // the TAGE direction alone and the provider flags are seen by the monitors only
  // verilator lint_off UNUSEDSIGNAL
  wire [SLOTS-1:0] tage_taken;
  wire [SLOTS-1:0] tage_provided;
  wire itt_hit;
  // verilator lint_on UNUSEDSIGNAL
  wire [TAGE_META_W-1:0] tage_meta;
  wire [VA_W-1:0] itt_target;
  wire [ITT_META_W-1:0] itt_meta;
  wire [VA_W-1:0] ras_top;

  // final prediction
  reg [SLOTS-1:0] cons;
  reg [SLOTS-1:0] slot_br;
  reg [SLOTS-1:0] slot_ind;
  reg [SLOTS-1:0] slot_ret;
  reg [SLOTS-1:0] slot_taken;
  reg [OFF_W-1:0] slot_last[0:SLOTS-1];
  reg [CFI_W-1:0] kind;
  always @* begin : f2_slots
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      kind = btb_slot_cfi[i*CFI_W+:CFI_W];
      cons[i] = !s2_bad && btb_slot_valid[i] && btb_slot_off[i*OFF_W+:OFF_W] >= s2_start;
      slot_br[i] = kind == `HF_CFI_BR;
      slot_ind[i] = kind == `HF_CFI_JALR || kind == `HF_CFI_ICALL;
      slot_ret[i] = kind == `HF_CFI_RET;
      slot_taken[i] = cons[i] && (!slot_br[i] || (s2_tage && tage_final[i]));
      slot_last[i] = btb_slot_off[i*OFF_W+:OFF_W] + {{(OFF_W - 1) {1'b0}}, !btb_slot_rvc[i]};
    end
  end

  wire exit0 = slot_taken[0];
  wire exit1 = !slot_taken[0] && slot_taken[1];
  wire fin_taken = exit0 || exit1;
  wire exit_sel = exit1;
  wire [OFF_W-1:0] fin_end = fin_taken ? slot_last[exit_sel] : LAST_PARCEL;
  wire [CFI_W-1:0] fin_cfi = fin_taken ? btb_slot_cfi[exit_sel*CFI_W+:CFI_W] : `HF_CFI_NONE;
  wire fin_ret = fin_cfi == `HF_CFI_RET;
  wire fin_ind = fin_cfi == `HF_CFI_JALR || fin_cfi == `HF_CFI_ICALL;
  wire [VA_W-1:0] fin_target = !fin_taken ? next_window(
      s2_pc
  ) : fin_ret ? ras_top : (fin_ind && s2_itt) ? itt_target : btb_slot_target[exit_sel*VA_W+:VA_W];

  // ITTAGE base: the first considered indirect slot, which is the exit whenever an indirect is
  wire itt_base_sel = !(cons[0] && slot_ind[0]);
  wire [VA_W-1:0] itt_base = btb_slot_target[itt_base_sel*VA_W+:VA_W];

  // history bits of the branches up to the exit, in parcel order
  wire hist0 = cons[0] && slot_br[0];
  wire hist1 = cons[1] && slot_br[1] && !exit0;
  wire [1:0] fin_hcnt = {1'b0, hist0} + {1'b0, hist1};
  wire [1:0] fin_hbits = (hist0 && hist1) ? {slot_taken[1], slot_taken[0]} :
      hist0 ? {1'b0, slot_taken[0]} : hist1 ? {1'b0, slot_taken[1]} : 2'd0;

  wire fin_has_br = hist0 || hist1;
  wire fin_has_ind = (cons[0] && slot_ind[0]) || (cons[1] && slot_ind[1] && !exit0);
  wire fin_has_ret = (cons[0] && slot_ret[0]) || (cons[1] && slot_ret[1] && !exit0);

  wire [VA_W-1:0] fin_ret_addr = {s2_pc[VA_W-1:5], 5'd0} +
      {{(VA_W - 6) {1'b0}}, {1'b0, fin_end} + 5'd1, 1'b0};

  // icache way of the following block
  wire ub_wr_way_valid = fin_taken ? btb_slot_tway_valid[exit_sel] : btb_ft_way_valid;
  wire [1:0] ub_wr_way = fin_taken ? btb_slot_tway[exit_sel*2+:2] : btb_ft_way;

  // override when F0 saw a different block
  wire differs = s2_rec_reg[R_END+:OFF_W] != fin_end || s2_rec_reg[R_TAKEN] != fin_taken ||
      (fin_taken && s2_rec_reg[R_TARGET+:VA_W] != fin_target) ||
      s2_rec_reg[R_HCNT+:2] != fin_hcnt || s2_rec_reg[R_HBITS+:2] != fin_hbits;
  wire flags_differ = s2_rec_reg[R_HAS_BR] != fin_has_br ||
      s2_rec_reg[R_HAS_IND] != fin_has_ind || s2_rec_reg[R_HAS_RET] != fin_has_ret;
  wire override_fire = s2_live && !s2_bad && differs && !rd_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      ovr_pending_reg <= 1'b0;
    end else begin
      ovr_pending_reg <= override_fire;
    end
  end

  always @(posedge clk) begin
    if (override_fire) begin
      ovr_ptr_reg <= s2_ptr;
      ovr_end_reg <= fin_end;
      ovr_taken_reg <= fin_taken;
      ovr_target_reg <= fin_target;
      ovr_cfi_reg <= fin_cfi;
      ovr_hcnt_reg <= fin_hcnt;
      ovr_hbits_reg <= fin_hbits;
      ovr_pathbit_reg <= fin_end[0] ^ s2_pc[5];
      ovr_way_valid_reg <= ub_wr_way_valid;
      ovr_way_reg <= ub_wr_way;
    end
  end

  // FTQ write
  assign f2_valid = s2_live;
  assign f2_ptr = s2_ptr;
  assign f2_end = fin_end;
  assign f2_taken = fin_taken;
  assign f2_target = fin_target;
  assign f2_cfi = fin_cfi;
  assign f2_hcnt = fin_hcnt;
  assign f2_hbits = fin_hbits;
  assign f2_slot_valid = cons;
  assign f2_slot_off = btb_slot_off;
  assign f2_slot_cfi = btb_slot_cfi;
  assign f2_meta = {
    {(OWN_META_W - BTB_META_W - ITT_META_W) {1'b0}},
    s2_itt ? itt_meta : {ITT_META_W{1'b0}},
    s2_bad ? {BTB_META_W{1'b0}} : btb_meta,
    s2_tage ? tage_meta : {TAGE_META_W{1'b0}}
  };

  // micro-BTB write
  wire ub_wr = s2_live && !s2_bad &&
      (s2_hit ? (differs || flags_differ) : (fin_has_br || fin_taken));

  // training

  wire [TAGE_META_W-1:0] tr_tage_meta = tr_meta[0+:TAGE_META_W];
  wire [BTB_META_W-1:0] tr_btb_meta = tr_meta[TAGE_META_W+:BTB_META_W];
  wire [ITT_META_W-1:0] tr_itt_meta = tr_meta[TAGE_META_W+BTB_META_W+:ITT_META_W];

  reg [SLOTS-1:0] upd_mask;
  reg [SLOTS-1:0] at_exit;
  reg [OFF_W-1:0] tr_off;
  always @* begin : train_mask
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      tr_off = tr_slot_off[i*OFF_W+:OFF_W];
      upd_mask[i] = tr_tage_meta[0] && tr_slot_valid[i] &&
          tr_slot_cfi[i*CFI_W+:CFI_W] == `HF_CFI_BR && tr_off <= tr_end;
      at_exit[i] = tr_off == tr_end || tr_off + 1'b1 == tr_end;
    end
  end

  // the taken exit is the last trained slot that ends at the final end
  wire tr_br_exit = tr_taken && tr_cfi == `HF_CFI_BR;
  wire [SLOTS-1:0] upd_taken = {
    tr_br_exit && upd_mask[1] && at_exit[1],
    tr_br_exit && upd_mask[0] && at_exit[0] && !(upd_mask[1] && at_exit[1])
  };

  reg btb_done_reg;
  reg tage_done_reg;
  reg itt_done_reg;
  wire btb_upd_ready;
  wire tage_upd_ready;
  wire itt_upd_ready;
  wire tage_need = |upd_mask;
  wire itt_need = tr_itt_meta[0] && tr_taken && (tr_cfi == `HF_CFI_JALR || tr_cfi == `HF_CFI_ICALL);
  wire btb_upd_valid = tr_valid && !btb_done_reg && !sweeping;
  wire tage_upd_valid = tr_valid && tage_need && !tage_done_reg && !sweeping;
  wire itt_upd_valid = tr_valid && itt_need && !itt_done_reg && !sweeping;
  assign tr_ready = !sweeping && (btb_done_reg || btb_upd_ready) &&
      (!tage_need || tage_done_reg || tage_upd_ready) &&
      (!itt_need || itt_done_reg || itt_upd_ready);
  wire tr_fire = tr_valid && tr_ready;

  always @(posedge clk) begin
    if (!rst_n || tr_fire || !tr_valid) begin
      btb_done_reg  <= 1'b0;
      tage_done_reg <= 1'b0;
      itt_done_reg  <= 1'b0;
    end else begin
      btb_done_reg  <= btb_done_reg || (btb_upd_valid && btb_upd_ready);
      tage_done_reg <= tage_done_reg || (tage_upd_valid && tage_upd_ready);
      itt_done_reg  <= itt_done_reg || (itt_upd_valid && itt_upd_ready);
    end
  end

  // predictors

  wire f0_lookup = f0_run && f0_alloc_mode;

  hf_ubtb u_ubtb (
      .clk(clk),
      .rst_n(rst_n),
      .clear(sweeping || clearing),
      .lk_valid(f0_lookup),
      .lk_pc(pc_f0),
      .lk_hit(ub_hit_raw),
      .lk_end(ub_end),
      .lk_taken(ub_taken_raw),
      .lk_target(ub_target),
      .lk_cfi(ub_cfi),
      .lk_hcnt(ub_hcnt),
      .lk_hbits(ub_hbits),
      .lk_way_valid(ub_way_valid),
      .lk_way(ub_way),
      .lk_has_br(ub_has_br),
      .lk_has_ind(ub_has_ind),
      .lk_has_ret(ub_has_ret),
      .wr_valid(ub_wr),
      .wr_pc(s2_pc),
      .wr_end(fin_end),
      .wr_taken(fin_taken),
      .wr_target(fin_target),
      .wr_cfi(fin_cfi),
      .wr_hcnt(fin_hcnt),
      .wr_hbits(fin_hbits),
      .wr_way_valid(ub_wr_way_valid),
      .wr_way(ub_wr_way),
      .wr_has_br(fin_has_br),
      .wr_has_ind(fin_has_ind),
      .wr_has_ret(fin_has_ret),
      .wt_valid(tr_fire && tr_next_way_valid),
      .wt_pc(tr_start_pc),
      .wt_way(tr_next_way)
  );

  hf_btb u_btb (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweeping),
      .sweep_idx(sweep_cnt_reg),
      .req_valid(s1_in_valid && !s1_in_rec[R_BAD]),
      .req_pc(s1_in_rec[R_PC+:VA_W]),
      .hold(btb_hold),
      .resp_hit(btb_hit),
      .resp_way(btb_way),
      .resp_slot_valid(btb_slot_valid),
      .resp_slot_off(btb_slot_off),
      .resp_slot_cfi(btb_slot_cfi),
      .resp_slot_rvc(btb_slot_rvc),
      .resp_slot_target(btb_slot_target),
      .resp_slot_tway_valid(btb_slot_tway_valid),
      .resp_slot_tway(btb_slot_tway),
      .resp_ft_way_valid(btb_ft_way_valid),
      .resp_ft_way(btb_ft_way),
      .resp_meta(btb_meta),
      .upd_valid(btb_upd_valid),
      .upd_ready(btb_upd_ready),
      .upd_pc(tr_start_pc),
      .upd_end(tr_end),
      .upd_taken(tr_taken),
      .upd_target(tr_target),
      .upd_pd_valid(tr_pd_valid),
      .upd_pd_off(tr_pd_off),
      .upd_pd_cfi(tr_pd_cfi),
      .upd_pd_rvc(tr_pd_rvc),
      .upd_pd_target(tr_pd_target),
      .upd_next_way_valid(tr_next_way_valid),
      .upd_next_way(tr_next_way),
      .upd_meta(tr_btb_meta)
  );

  wire [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] fold_idx;
  wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag1;
  wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag2;
  wire [`HF_PHIST_W-1:0] phist;
  wire [`HF_ITTAGE_TABLES*8-1:0] it_fold_idx;
  wire [`HF_ITTAGE_TABLES*`HF_ITTAGE_TAG_W-1:0] it_fold_tag1;
  // the n-1 tag fold sits in the low eight bits of its field
  // verilator lint_off UNUSEDSIGNAL
  wire [`HF_ITTAGE_TABLES*`HF_ITTAGE_TAG_W-1:0] it_fold_tag2;
  // verilator lint_on UNUSEDSIGNAL
  wire [`HF_ITTAGE_TABLES*`HF_ITTAGE_FOLD_W-1:0] itt_folds;

  genvar it;
  generate
    for (it = 0; it < `HF_ITTAGE_TABLES; it = it + 1) begin : g_itt_folds
      assign itt_folds[`HF_ITTAGE_FOLD_W*it+:`HF_ITTAGE_FOLD_W] = {
        it_fold_tag2[`HF_ITTAGE_TAG_W*it+:8],
        it_fold_tag1[`HF_ITTAGE_TAG_W*it+:`HF_ITTAGE_TAG_W],
        it_fold_idx[8*it+:8]
      };
    end
  endgenerate

  // loop predictor repair follows backend and predecode redirects, not overrides
  wire loop_rep_valid = be_take || er_take;
  wire loop_rep_shift = rd_keep && !rd_all;

  hf_tage u_tage (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweeping),
      .sweep_idx(sweep_cnt_reg),
      .req_valid(s1_in_valid && s1_in_rec[R_TAGE]),
      .req_pc(s1_in_rec[R_PC+:VA_W]),
      .req_fold_idx(fold_idx),
      .req_fold_tag1(fold_tag1),
      .req_fold_tag2(fold_tag2),
      .req_phist(phist),
      .hold(tage_hold),
      .resp_taken(tage_taken),
      .resp_provided(tage_provided),
      .resp_final(tage_final),
      .resp_meta(tage_meta),
      .f2_keep(s2_live),
      .f2_ptr(s2_ptr),
      .f2_hist_mask({hist1, hist0}),
      .rep_valid(loop_rep_valid),
      .rep_clear(be_take && be_restart),
      .rep_ptr(rd_ptr),
      .rep_cnt(loop_rep_shift ? rd_hcnt : 2'd0),
      .rep_bits(loop_rep_shift ? rd_hbits : 2'd0),
      .upd_valid(tage_upd_valid),
      .upd_ready(tage_upd_ready),
      .upd_mask(upd_mask),
      .upd_taken(upd_taken),
      .upd_meta(tr_tage_meta)
  );

  hf_ittage u_ittage (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweeping),
      .sweep_idx(sweep_cnt_reg),
      .req_valid(s1_in_valid && !s1_in_rec[R_BAD] && !(s1_in_rec[R_HIT] && !s1_in_rec[R_HAS_IND])),
      .req_pc(s1_in_rec[R_PC+:VA_W]),
      .req_folds(itt_folds),
      .hold(itt_hold),
      .resp_base(itt_base),
      .resp_hit(itt_hit),
      .resp_target(itt_target),
      .resp_meta(itt_meta),
      .upd_valid(itt_upd_valid),
      .upd_ready(itt_upd_ready),
      .upd_target(tr_target),
      .upd_meta(tr_itt_meta)
  );

  // history repair
  wire rec_valid = be_take || er_take || clearing;
  wire [1:0] rec_src = (clearing || (be_take && be_restart)) ? `HF_GHIST_REC_CLEAR :
      (be_take && be_flush) ? `HF_GHIST_REC_COMMIT : `HF_GHIST_REC_CKPT;
  wire rec_shift = !clearing && rd_keep && !rd_all;

  hf_ghist u_ghist (
      .clk(clk),
      .rst_n(rst_n),
      .fold_idx(fold_idx),
      .fold_tag1(fold_tag1),
      .fold_tag2(fold_tag2),
      .phist(phist),
      .it_fold_idx(it_fold_idx),
      .it_fold_tag1(it_fold_tag1),
      .it_fold_tag2(it_fold_tag2),
      .spec_valid(s1_in_valid),
      .spec_ptr(s1_in_rec[R_PTR+:PTR_W]),
      .spec_cnt(s1_in_rec[R_HCNT+:2]),
      .spec_bits(s1_in_rec[R_HBITS+:2]),
      .spec_taken(s1_in_rec[R_TAKEN]),
      .spec_pathbit(s1_in_rec[R_END] ^ s1_in_rec[R_PC+5]),
      .ovr_valid(ovr_win),
      .ovr_cnt(ovr_hcnt_reg),
      .ovr_bits(ovr_hbits_reg),
      .ovr_taken(ovr_taken_reg),
      .ovr_pathbit(ovr_pathbit_reg),
      .rec_valid(rec_valid),
      .rec_src(rec_src),
      .rec_ptr(rd_ptr),
      .rec_cnt(rec_shift ? rd_hcnt : 2'd0),
      .rec_bits(rec_shift ? rd_hbits : 2'd0),
      .rec_taken(rec_shift && rd_taken),
      .rec_pathbit(rd_pathbit),
      .cm_valid(cm_valid),
      .cm_cnt(cm_hcnt),
      .cm_bits(cm_hbits),
      .cm_taken(cm_taken),
      .cm_pathbit(cm_exit_pc[1] ^ cm_exit_pc[5])
  );

  wire ras_clear = clearing || (be_take && be_restart);

  hf_ras u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .top_addr(ras_top),
      .op_valid(s2_live),
      .op_ptr(s2_ptr),
      .op_push(fin_taken && is_call(fin_cfi)),
      .op_pop(fin_taken && fin_ret),
      .op_push_addr(fin_ret_addr),
      .rep_valid(be_take || er_take || clearing),
      .rep_clear(ras_clear),
      .rep_ptr(rd_ptr),
      .rep_push(rec_shift && rep_taken && is_call(rep_cfi)),
      .rep_pop(rec_shift && rep_taken && rep_cfi == `HF_CFI_RET),
      .rep_push_addr(be_take ? be_ret_addr : er_ret_addr),
      .cm_valid(cm_valid && !ras_clear),
      .cm_clear(ras_clear),
      .cm_push(cm_taken && is_call(cm_cfi)),
      .cm_pop(cm_taken && cm_cfi == `HF_CFI_RET),
      .cm_push_addr(cm_ret_addr)
  );

  // events

  reg [`HF_EV_W-1:0] events_reg;
  reg [`HF_EV_W-1:0] events_next;
  always @* begin
    events_next = {`HF_EV_W{1'b0}};
    events_next[`HF_EVB_OVERRIDE] = ovr_win;
    events_next[`HF_EVB_EARLY] = er_take;
    events_next[`HF_EVB_BR_MISS] = be_take && be_mispred && be_rd_cfi == `HF_CFI_BR;
    events_next[`HF_EVB_RET_MISS] = be_take && be_mispred && be_rd_cfi == `HF_CFI_RET;
    events_next[`HF_EVB_IND_MISS] = be_take && be_mispred &&
        (be_rd_cfi == `HF_CFI_JALR || be_rd_cfi == `HF_CFI_ICALL);
    events_next[`HF_EVB_BTB_MISS] = s2_live && !s2_bad && !btb_hit;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {`HF_EV_W{1'b0}};
    end else begin
      events_reg <= events_next;
    end
  end

  assign events = events_reg;

endmodule
