  localparam int PTR_W = `HF_FTQ_PTR_W;
  localparam int VA_W = `HF_VA_W;
  localparam int OFF_W = `HF_OFF_W;
  localparam int PARCELS = `HF_PARCELS;
  localparam int LANES = `HF_DEC_W;
  localparam int UOP_W = `HF_UOP_W;
  localparam int WAY_W = `HF_UC_WAY_W;
  localparam int SET_W = `HF_UC_SET_W;
  localparam int CFI_W = `HF_CFI_W;
  localparam int SLOTS = `HF_BTB_SLOTS;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // predecode side
  logic pd_valid = 1'b0;
  logic pd_ready;
  logic [PTR_W-1:0] pd_ptr = '0;
  logic [VA_W-1:0] pd_pc = '0;
  logic [PARCELS-1:0] pd_start = '0;
  logic [PARCELS*32-1:0] pd_insn = '0;
  logic [PARCELS-1:0] pd_fault = '0;
  logic [PARCELS*`HF_XC_W-1:0] pd_cause = '0;
  logic pd_straddle_taken = 1'b0;
  logic [PARCELS*OFF_W-1:0] pd_rank = '0;
  logic [OFF_W-1:0] pd_end = '0;
  logic pd_taken = 1'b0;
  logic outq_busy = 1'b0;
  logic pdec_wait = 1'b0;
  logic pdec_hold_valid = 1'b0;
  logic [PTR_W-1:0] pdec_hold_ptr = '0;

  // The testbench that includes this file drives pdec_busy, because the two builds model
  // predecode differently.
  logic pdec_busy;

  // drop broadcast of fetch and decode, and the redirect as the predictors see it
  logic rd_valid = 1'b0;
  logic rd_all = 1'b0;
  logic rd_keep = 1'b0;
  logic rd_flush_self = 1'b0;
  logic [PTR_W-1:0] rd_ptr = '0;
  logic bp_rd_valid = 1'b0;
  logic bp_rd_all = 1'b0;
  logic bp_rd_keep = 1'b0;
  logic bp_rd_flush_self = 1'b0;
  logic [PTR_W-1:0] bp_rd_ptr = '0;
  logic bp_rd_mispred = 1'b0;

  // context
  logic fence_hold = 1'b0;
  logic uc_inv_all = 1'b0;
  logic pred_flush = 1'b0;
  logic [31:0] cfg_ctrl = 32'd1 << `HF_CTRL_UC_EN;

  // fetch side of the cache or loop buffer and the delivery stage
  logic [VA_W-1:0] uc_lk_va = '0;
  logic [OFF_W-1:0] uc_lk_end = '0;
  logic uc_lk_taken = 1'b0;
  logic [VA_W-1:0] uc_lk_target = '0;
  logic [PTR_W-1:0] uc_lk_ptr = '0;
  logic uc_lk_issue = 1'b0;
  logic uc_lk_issue_lb = 1'b0;
  logic uc_lk_keep = 1'b0;
  logic uc_lk_drop = 1'b0;
  logic uc_lk_hit;
  logic [WAY_W-1:0] uc_lk_way;
  logic uc_lk_pair;
  logic [WAY_W-1:0] uc_lk_pair_way;
  logic uc_rd_valid = 1'b0;
  logic [SET_W-1:0] uc_rd_set = '0;
  logic [WAY_W-1:0] uc_rd_way = '0;
  logic uc_rd_pair = 1'b0;
  logic [WAY_W-1:0] uc_rd_pair_way = '0;
  logic [VA_W-1:0] uc_if2_va = '0;
  logic uc_cmp_ok;
  logic uc_take = 1'b0;
  logic [PTR_W-1:0] uc_take_ptr = '0;
  logic [OFF_W-1:0] uc_take_end = '0;
  logic uc_head_skip = 1'b0;
  logic ue_final = 1'b0;
  logic [OFF_W-1:0] ue_end = '0;
  logic ue_taken = 1'b0;
  logic [VA_W-1:0] ue_target = '0;
  logic [CFI_W-1:0] ue_cfi = `HF_CFI_NONE;
  logic un_final = 1'b0;
  logic [OFF_W-1:0] un_end = '0;
  logic un_taken = 1'b0;
  logic [VA_W-1:0] un_target = '0;
  logic [CFI_W-1:0] un_cfi = `HF_CFI_NONE;
  logic uc_busy;
  logic uc_pop;
  logic uc_fail;
  logic uc_straddle_valid;
  logic [PTR_W-1:0] uc_straddle_ptr;
  logic sw_valid;
  logic [PTR_W-1:0] sw_ptr;
  logic uw_valid;
  logic [PTR_W-1:0] uw_ptr;
  logic [SLOTS-1:0] uw_slot_valid;
  logic [SLOTS*OFF_W-1:0] uw_slot_off;
  logic [SLOTS*CFI_W-1:0] uw_slot_cfi;
  logic [SLOTS-1:0] uw_slot_rvc;
  logic [SLOTS*VA_W-1:0] uw_slot_target;

  // rename port
  logic [LANES-1:0] m_uop_valid;
  logic m_uop_ready = 1'b1;
  logic [LANES*UOP_W-1:0] m_uop_data;
  logic [`HF_EV_W-1:0] events;

  hf_uopc dut (
      .clk(clk),
      .rst_n(rst_n),
      .pd_valid(pd_valid),
      .pd_ready(pd_ready),
      .pd_ptr(pd_ptr),
      .pd_pc(pd_pc),
      .pd_start(pd_start),
      .pd_insn(pd_insn),
      .pd_fault(pd_fault),
      .pd_cause(pd_cause),
      .pd_tval_next('0),
      .pd_straddle_taken(pd_straddle_taken),
      .pd_rank(pd_rank),
      .pd_end(pd_end),
      .pd_taken(pd_taken),
      .ftq_va_ovf('0),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .lb_rd_ahead(1'b0),
      .bp_rd_valid(bp_rd_valid),
      .bp_rd_all(bp_rd_all),
      .bp_rd_keep(bp_rd_keep),
      .bp_rd_flush_self(bp_rd_flush_self),
      .bp_rd_ptr(bp_rd_ptr),
      .bp_rd_mispred(bp_rd_mispred),
      .fence_hold(fence_hold),
      .uc_inv_all(uc_inv_all),
      .priv(`HF_PRIV_M),
      .satp(64'd0),
      .cfg_ctrl(cfg_ctrl),
      .uc_lk_va(uc_lk_va),
      .uc_lk_end(uc_lk_end),
      .uc_lk_taken(uc_lk_taken),
      .uc_lk_target(uc_lk_target),
      .uc_lk_ptr(uc_lk_ptr),
      .uc_lk_issue(uc_lk_issue),
      .uc_lk_issue_lb(uc_lk_issue_lb),
      .uc_lk_keep(uc_lk_keep),
      .uc_lk_drop(uc_lk_drop),
      .uc_lk_convert(1'b0),
      .uc_lk_rejoin(1'b0),
      .uc_lk_convert_target('0),
      .pred_flush(pred_flush),
      .be_rd_valid(1'b0),
      .be_rd_kind(2'd0),
      .be_rd_ptr({`HF_FTQ_PTR_W{1'b0}}),
      .be_rd_offset({`HF_OFF_W{1'b0}}),
      .be_commit_valid(1'b0),
      .be_commit_ptr({`HF_FTQ_PTR_W{1'b0}}),
      .uc_lk_hit(uc_lk_hit),
      .uc_lk_way(uc_lk_way),
      .uc_lk_pair(uc_lk_pair),
      .uc_lk_pair_way(uc_lk_pair_way),
      .uc_rd_valid(uc_rd_valid),
      .uc_rd_set(uc_rd_set),
      .uc_rd_way(uc_rd_way),
      .uc_rd_pair(uc_rd_pair),
      .uc_rd_pair_way(uc_rd_pair_way),
      .uc_if2_va(uc_if2_va),
      .uc_cmp_ok(uc_cmp_ok),
      .uc_take(uc_take),
      .uc_take_ptr(uc_take_ptr),
      .uc_take_end(uc_take_end),
      .uc_head_skip(uc_head_skip),
      .outq_busy(outq_busy),
      .pdec_busy(pdec_busy),
      .pdec_wait(pdec_wait),
      .pdec_hold_valid(pdec_hold_valid),
      .pdec_hold_ptr(pdec_hold_ptr),
      .uc_busy(uc_busy),
      .uc_wait(),
      .uc_pop(uc_pop),
      .uc_fail(uc_fail),
      .uc_dangle(),
      .ue_ptr(),
      .ue_final(ue_final),
      .ue_end(ue_end),
      .ue_taken(ue_taken),
      .ue_target(ue_target),
      .ue_cfi(ue_cfi),
      .un_final(un_final),
      .un_end(un_end),
      .un_taken(un_taken),
      .un_target(un_target),
      .un_cfi(un_cfi),
      .uc_straddle_valid(uc_straddle_valid),
      .uc_straddle_ptr(uc_straddle_ptr),
      .uc_straddle_cfi(),
      .uc_straddle_target(),
      .sw_valid(sw_valid),
      .sw_ptr(sw_ptr),
      .uc_er_valid(),
      .uc_er_ptr(),
      .uc_er_end(),
      .uc_er_taken(),
      .uc_er_target(),
      .uc_er_cfi(),
      .f2_valid(1'b0),
      .f2_ptr('0),
      .f2_end('0),
      .f2_taken(1'b0),
      .f2_target('0),
      .f2_cfi('0),
      .uw_valid(uw_valid),
      .uw_ptr(uw_ptr),
      .uw_slot_valid(uw_slot_valid),
      .uw_slot_off(uw_slot_off),
      .uw_slot_cfi(uw_slot_cfi),
      .uw_slot_rvc(uw_slot_rvc),
      .uw_slot_target(uw_slot_target),
      .uc_delivered(),
      .dec_delivered(),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(m_uop_ready),
      .m_uop_data(m_uop_data),
      .events(events)
  );

  // a micro-op as rename must see it
  typedef struct {
    logic [VA_W-1:0] pc;
    logic [PTR_W-1:0] ptr;
    logic [7:0] op;
    logic [5:0] rd;
    logic [31:0] imm;
    bit rvc;
    bit taken;
  } expect_t;

  // an instruction of a block
  typedef struct {
    int parcel;
    logic [31:0] bits;
    bit wide;
    expect_t uop;
  } insn_t;

  // A block as predecode passes it: its first instruction may start one parcel in after
  // a straddle, and a block after a straddle that ends at parcel 0 holds no instruction.
  typedef struct {
    logic [VA_W-1:0] start;
    logic [PTR_W-1:0] ptr;
    int end_parcel;
    bit taken;
    logic [VA_W-1:0] target;
    bit straddle_taken;
    insn_t insns[$];
  } block_t;

  expect_t expected[$];
  int errors = 0;
  int renamed = 0;
  logic [PTR_W-1:0] next_ptr = '0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail_check(input string what);
    errors++;
    $display("FAIL %0t: %s", $time, what);
  endtask

  function automatic logic [VA_W-1:0] window_of(input logic [VA_W-1:0] va);
    return {va[VA_W-1:`HF_WIN_OFF_W], {`HF_WIN_OFF_W{1'b0}}};
  endfunction

  function automatic logic [PTR_W-1:0] ptr_after(input logic [PTR_W-1:0] ptr);
    return ptr[PTR_W-2:0] == `HF_FTQ_DEPTH - 1 ? {~ptr[PTR_W-1], {(PTR_W - 1) {1'b0}}} : ptr + 1'b1;
  endfunction

  // instruction encoders
  function automatic insn_t c_addi(input logic [VA_W-1:0] pc, input int rd, input int imm);
    insn_t i;
    i.parcel = int'(pc[OFF_W:1]);
    i.bits = {16'h0, 3'b000, imm[5], rd[4:0], imm[4:0], 2'b01};
    i.wide = 1'b0;
    i.uop = '{pc, '0, `HF_OP_ADDI, rd[5:0], 32'(signed'(imm[5:0])), 1'b1, 1'b0};
    return i;
  endfunction

  // beq or bne x1, x2, target
  function automatic insn_t branch(input logic [VA_W-1:0] pc, input logic [VA_W-1:0] target,
                                   input bit not_equal);
    insn_t i;
    int imm;
    imm = int'(target) - int'(pc);
    i.parcel = int'(pc[OFF_W:1]);
    i.bits = {imm[12], imm[10:5], 5'd2, 5'd1, 2'b00, not_equal, imm[4:1], imm[11], 7'b1100011};
    i.wide = 1'b1;
    i.uop = '{pc, '0, not_equal ? `HF_OP_BNE : `HF_OP_BEQ, 6'd0, 32'(imm), 1'b0, 1'b0};
    return i;
  endfunction

  // micro-ops of a block up to an end, with its pointer and the exit flag; the 32-bit
  // instruction at parcel 15 is the exit when the next block takes it at parcel 0
  function automatic void expect_block(input block_t b, input int end_parcel, input bit taken,
                                       input bit straddle_taken = 1'b0);
    foreach (b.insns[n]) begin
      expect_t u;
      int last;
      last = b.insns[n].parcel + (b.insns[n].wide ? 1 : 0);
      if (b.insns[n].parcel > end_parcel) continue;
      u = b.insns[n].uop;
      u.ptr = b.ptr;
      u.taken = (taken && last == end_parcel) || (straddle_taken && last == PARCELS);
      expected.push_back(u);
    end
  endfunction

  // predecode record of a block, held until the instruction buffer takes it
  task automatic predecode(input block_t b, input bit fault = 1'b0);
    logic [15:0] parcel[PARCELS+1];
    int rank;
    foreach (parcel[p]) parcel[p] = 16'h0;
    pd_start = '0;
    foreach (b.insns[n]) begin
      parcel[b.insns[n].parcel] = b.insns[n].bits[15:0];
      if (b.insns[n].wide) parcel[b.insns[n].parcel+1] = b.insns[n].bits[31:16];
      pd_start[b.insns[n].parcel] = 1'b1;
    end
    rank = 0;
    for (int p = 0; p < PARCELS; p++) begin
      pd_insn[32*p+:32] = {parcel[p+1], parcel[p]};
      pd_rank[OFF_W*p+:OFF_W] = rank[OFF_W-1:0];
      if (pd_start[p]) rank++;
    end
    pd_ptr = b.ptr;
    pd_pc = b.start;
    pd_end = b.end_parcel[OFF_W-1:0];
    pd_taken = b.taken;
    pd_straddle_taken = b.straddle_taken;
    // a fault of the window after a straddle shows at its parcel 1
    pd_fault = fault ? PARCELS'(2) : '0;
    pd_cause = fault ? {PARCELS{`HF_XC_W'(12)}} : '0;
    pd_valid = 1'b1;
    do @(posedge clk); while (!pd_ready);
    #1 pd_valid = 1'b0;
    pd_fault = '0;
    pd_cause = '0;
  endtask

  task automatic decode_block(inout block_t b, input bit next_takes = 1'b0);
    b.ptr = next_ptr;
    next_ptr = ptr_after(next_ptr);
    b.straddle_taken = next_takes;
    expect_block(b, b.end_parcel, b.taken, next_takes);
    predecode(b);
  endtask

  // rename check, with the first and last cycle of each pointer
  longint first_renamed[logic [PTR_W-1:0]];
  longint last_renamed[logic [PTR_W-1:0]];

  always @(posedge clk) begin
    if (rst_n && m_uop_ready) begin
      for (int k = 0; k < LANES; k++) begin
        if (m_uop_valid[k]) begin
          logic [UOP_W-1:0] u;
          logic [PTR_W-1:0] ptr;
          expect_t want;
          u = m_uop_data[UOP_W*k+:UOP_W];
          ptr = u[`HF_UOP_FTQ_LSB+:PTR_W];
          renamed++;
          if (!first_renamed.exists(ptr)) first_renamed[ptr] = cycle;
          last_renamed[ptr] = cycle;
          if (expected.size() == 0) begin
            fail_check($sformatf("unexpected micro-op at pc %h", u[`HF_UOP_PC_LSB+:VA_W]));
          end else begin
            want = expected.pop_front();
            if (u[`HF_UOP_PC_LSB+:VA_W] != want.pc || ptr != want.ptr ||
                u[`HF_UOP_OP_LSB+:8] != want.op || u[`HF_UOP_RD_LSB+:6] != want.rd ||
                u[`HF_UOP_IMM_LSB+:32] != want.imm || u[`HF_UOP_RVC] != want.rvc ||
                u[`HF_UOP_PRED_TAKEN] != want.taken || u[`HF_UOP_XCPT]) begin
              fail_check($sformatf(
                         "lane %0d: pc %h ptr %h op %0d rd %0d imm %h rvc %0d taken %0d, want pc %h ptr %h op %0d rd %0d imm %h rvc %0d taken %0d",
                         k, u[`HF_UOP_PC_LSB+:VA_W], ptr, u[`HF_UOP_OP_LSB+:8],
                         u[`HF_UOP_RD_LSB+:6], u[`HF_UOP_IMM_LSB+:32], u[`HF_UOP_RVC],
                         u[`HF_UOP_PRED_TAKEN], want.pc, want.ptr, want.op, want.rd, want.imm,
                         want.rvc, want.taken));
            end
          end
        end
      end
    end
  end

  // Waits for every expected micro-op to reach rename, then lets the stages settle for
  // DRAIN_CYCLES, which the testbench sets before it includes this file.
  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while ((expected.size() != 0 || |m_uop_valid) && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    #1;
    if (expected.size() != 0) fail_check($sformatf("%0d micro-ops never reached rename", expected.size()));
    repeat (DRAIN_CYCLES) @(posedge clk);
    #1;
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL %m: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end
