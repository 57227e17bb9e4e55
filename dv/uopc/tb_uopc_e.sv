`include "hf_defs.vh"

// hf_uopc of build E and its loop buffer, fed by models of predecode, fetch and the FTQ
module tb_uopc_e;

  localparam int DRAIN_CYCLES = 4;

  `include "hf_uopc_tb.svh"

  initial pdec_busy = 1'b0;

  // instruction encoders
  function automatic insn_t addi(input logic [VA_W-1:0] pc, input int rd, input int imm);
    insn_t i;
    i.parcel = int'(pc[OFF_W:1]);
    i.bits = {imm[11:0], 5'd0, 3'd0, rd[4:0], 7'b0010011};
    i.wide = 1'b1;
    i.uop = '{pc, '0, `HF_OP_ADDI, rd[5:0], 32'(signed'(imm[11:0])), 1'b0, 1'b0};
    return i;
  endfunction

  // c.bnez x8, offset
  function automatic insn_t c_bnez(input logic [VA_W-1:0] pc, input logic [VA_W-1:0] target);
    insn_t i;
    int imm;
    imm = int'(target) - int'(pc);
    i.parcel = int'(pc[OFF_W:1]);
    i.bits = {16'h0, 3'b111, imm[8], imm[4:3], 3'd0, imm[7:6], imm[2:1], imm[5], 2'b01};
    i.wide = 1'b0;
    i.uop = '{pc, '0, `HF_OP_BNE, 6'd0, 32'(imm), 1'b1, 1'b0};
    return i;
  endfunction

  // jalr x0, 0(x5)
  function automatic insn_t jump_reg(input logic [VA_W-1:0] pc);
    insn_t i;
    i.parcel = int'(pc[OFF_W:1]);
    i.bits = {12'd0, 5'd5, 3'd0, 5'd0, 7'b1100111};
    i.wide = 1'b1;
    i.uop = '{pc, '0, `HF_OP_JALR, 6'd0, 32'd0, 1'b0, 1'b0};
    return i;
  endfunction

  // kind of the instruction that ends at a parcel, as F2 predicts it for a trained block
  function automatic logic [`HF_CFI_W-1:0] kind_at(input block_t b, input int end_parcel);
    logic [31:0] w;
    kind_at = `HF_CFI_NONE;
    foreach (b.insns[n]) begin
      w = b.insns[n].bits;
      if (b.insns[n].parcel + (b.insns[n].wide ? 1 : 0) != end_parcel) continue;
      if (!b.insns[n].wide) kind_at = w[15:13] == 3'b111 ? `HF_CFI_BR : `HF_CFI_NONE;
      else if (w[6:0] == 7'b1100011) kind_at = `HF_CFI_BR;
      else if (w[6:0] == 7'b1100111)
        kind_at = (w[11:7] == 5'd1 || w[11:7] == 5'd5) ? `HF_CFI_ICALL :
            (w[19:15] == 5'd1 || w[19:15] == 5'd5) ? `HF_CFI_RET : `HF_CFI_JALR;
    end
  endfunction

  // rename takes what is shown, ready in the given percentage of cycles
  int ready_percent = 100;

  always @(negedge clk) begin
    m_uop_ready <= $urandom_range(0, 99) < ready_percent;
  end

  // event pulses
  int hits = 0;
  int captures = 0;
  int discards = 0;
  int end_mismatch = 0;
  int end_redirect = 0;
  int end_flush = 0;
  int end_discard = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      hits += int'(events[`HF_EVD_UC_HIT]) + int'(events[`HF_EVD_UC_HIT_SECOND]);
      captures += int'(events[`HF_EVD_UC_FILL]);
      discards += int'(events[`HF_EVD_UC_INVAL]);
      end_mismatch += int'(events[`HF_EVD_LB_END_MISMATCH]);
      end_redirect += int'(events[`HF_EVD_LB_END_REDIRECT]);
      end_flush += int'(events[`HF_EVD_LB_END_FLUSH]);
      end_discard += int'(events[`HF_EVD_LB_END_DISCARD]);
    end
  end

  // the delivery stage must not fail for a straddle that a queued window completes
  always @(posedge clk) begin
    if (rst_n && uc_fail && outq_busy) fail_check("delivery stage failed with a window queued");
  end

  int queue_peak = 0;

  always @(posedge clk) begin
    if (rst_n && int'(dut.queue_count) > queue_peak) queue_peak = int'(dut.queue_count);
  end

  // a block of random 16- and 32-bit additions from a start parcel to the window end
  int rd_next = 1;

  function automatic block_t random_block(input logic [VA_W-1:0] start);
    block_t b;
    int p;
    b.start = start;
    b.end_parcel = PARCELS - 1;
    b.taken = 1'b0;
    b.target = '0;
    p = int'(start[OFF_W:1]);
    while (p < PARCELS) begin
      logic [VA_W-1:0] pc;
      pc = window_of(start) + VA_W'(2 * p);
      rd_next = rd_next % 31 + 1;
      if (p < PARCELS - 1 && $urandom_range(0, 1) == 1) begin
        b.insns.push_back(addi(pc, rd_next, $urandom_range(0, 2047)));
        p += 2;
      end else begin
        b.insns.push_back(c_addi(pc, rd_next, $urandom_range(1, 31)));
        p += 1;
      end
    end
    return b;
  endfunction

  // Loop body: A at 0x4000 holds a beq to B at parcel 4 and ends with jalr x0 at parcel
  // 6 taken to B, B at 0x4010 ends with a bne at parcel 2 back to A. The end, direction
  // and target of A can each change in a way that the line checks accept.
  localparam logic [VA_W-1:0] HEAD = 48'h4000;
  localparam logic [VA_W-1:0] SECOND = 48'h4010;
  block_t block_a;
  block_t block_b;

  task automatic build_loop();
    block_a.start = HEAD;
    block_a.end_parcel = 7;
    block_a.taken = 1'b1;
    block_a.target = SECOND;
    block_a.insns.delete();
    block_a.insns.push_back(addi(HEAD, 10, 100));
    block_a.insns.push_back(c_addi(HEAD + 4, 11, 5));
    block_a.insns.push_back(c_addi(HEAD + 6, 12, 6));
    block_a.insns.push_back(branch(HEAD + 8, SECOND, 1'b0));
    block_a.insns.push_back(jump_reg(HEAD + 12));
    block_b.start = SECOND;
    block_b.end_parcel = 3;
    block_b.taken = 1'b1;
    block_b.target = HEAD;
    block_b.insns.delete();
    block_b.insns.push_back(c_addi(SECOND, 14, 7));
    block_b.insns.push_back(c_addi(SECOND + 2, 15, 8));
    block_b.insns.push_back(branch(SECOND + 4, HEAD, 1'b1));
  endtask

  // One block from the loop buffer: IF0 lookup and issue, IF1 read, IF2 take with the
  // FTQ's final end, direction, target and exit kind, then the delivery stage's answer.
  // The kind is that of the instruction at the final end unless final_cfi gives one.
  task automatic supply(input block_t b, input int record, input bit want_hit,
                        input int final_end, input bit final_taken,
                        input logic [VA_W-1:0] final_target, input bit want_pop,
                        input int final_cfi = -1);
    logic [PTR_W-1:0] ptr;
    int wait_cycles;
    ptr = next_ptr;
    next_ptr = ptr_after(next_ptr);
    uc_lk_va = b.start;
    uc_lk_end = b.end_parcel[OFF_W-1:0];
    uc_lk_taken = b.taken;
    uc_lk_target = b.target;
    uc_lk_ptr = ptr;
    #1;
    if (uc_lk_hit != want_hit) fail_check($sformatf("lookup %h: hit %0d", b.start, uc_lk_hit));
    if (uc_lk_hit && uc_lk_way != record[WAY_W-1:0]) begin
      fail_check($sformatf("lookup %h: record %0d, want %0d", b.start, uc_lk_way, record));
    end
    if (uc_lk_pair) fail_check("pair lookup in build E");
    if (!uc_lk_hit) begin
      // fetch issues the block to the icache, which ends supply
      uc_lk_issue = 1'b1;
      @(posedge clk);
      #1 uc_lk_issue = 1'b0;
      b.ptr = ptr;
      expect_block(b, b.end_parcel, b.taken);
      predecode(b);
      return;
    end
    uc_rd_way = uc_lk_way;
    uc_lk_issue = 1'b1;
    uc_lk_issue_lb = 1'b1;
    @(posedge clk);
    #1 uc_lk_issue = 1'b0;
    uc_lk_issue_lb = 1'b0;
    uc_rd_valid = 1'b1;
    @(posedge clk);
    #1 uc_rd_valid = 1'b0;
    if (!uc_cmp_ok) fail_check($sformatf("record %0d not usable at IF2", record));
    if (uc_busy) fail_check("take while the delivery stage holds a block");
    uc_take = 1'b1;
    uc_take_ptr = ptr;
    uc_if2_va = b.start;
    uc_take_end = b.end_parcel[OFF_W-1:0];
    ue_final = 1'b1;
    ue_end = final_end[OFF_W-1:0];
    ue_taken = final_taken;
    ue_target = final_target;
    ue_cfi = !final_taken ? `HF_CFI_NONE : final_cfi >= 0 ? final_cfi[`HF_CFI_W-1:0] :
        kind_at(b, final_end);
    @(posedge clk);
    #1 uc_take = 1'b0;
    ue_final = 1'b0;
    wait_cycles = 0;
    // the stage waits for queue room while rename is slow
    while (!uc_pop && !uc_fail && wait_cycles < 2000) begin
      @(posedge clk);
      #1 wait_cycles++;
    end
    if (want_pop && !uc_pop) fail_check($sformatf("block %h from record %0d not delivered", b.start, record));
    if (!want_pop && !uc_fail) fail_check($sformatf("block %h from record %0d not failed", b.start, record));
    if (uc_pop) begin
      b.ptr = ptr;
      expect_block(b, final_end, final_taken);
    end
    @(posedge clk);
    #1;
  endtask

  // Predecode holds a straddle while an older window waits in the output queue. The window
  // reaches predecode after the given cycles. When it completes the straddle, predecode then
  // drains; otherwise it holds the straddle of that window, which needs the stage's block.
  task automatic straddle_ahead(input int cycles, input bit own_window);
    outq_busy = 1'b1;
    pdec_busy = 1'b1;
    pdec_wait = 1'b1;
    fork
      begin
        // Updated with the clock edge. The stage decides from the output-queue flag of the
        // same cycle, so a change one unit after the edge would race with the sampling of
        // uc_pop by supply, which happens then too.
        repeat (cycles) @(posedge clk);
        outq_busy <= 1'b0;
        if (!own_window) begin
          pdec_busy <= 1'b0;
          pdec_wait <= 1'b0;
        end
      end
    join_none
  endtask

  // a block dropped by a redirect of every block while the delivery stage holds it
  task automatic supply_dropped(input block_t b, input int record);
    logic [PTR_W-1:0] ptr;
    ptr = next_ptr;
    next_ptr = ptr_after(next_ptr);
    uc_lk_va = b.start;
    uc_lk_end = b.end_parcel[OFF_W-1:0];
    uc_lk_taken = b.taken;
    uc_lk_target = b.target;
    uc_lk_ptr = ptr;
    #1;
    if (!uc_lk_hit || uc_lk_way != record[WAY_W-1:0]) begin
      fail_check($sformatf("lookup %h before the drop", b.start));
    end
    uc_rd_way = uc_lk_way;
    uc_lk_issue = 1'b1;
    uc_lk_issue_lb = 1'b1;
    @(posedge clk);
    #1 uc_lk_issue = 1'b0;
    uc_lk_issue_lb = 1'b0;
    uc_rd_valid = 1'b1;
    @(posedge clk);
    #1 uc_rd_valid = 1'b0;
    uc_take = 1'b1;
    uc_take_ptr = ptr;
    uc_if2_va = b.start;
    uc_take_end = b.end_parcel[OFF_W-1:0];
    ue_final = 1'b1;
    ue_end = b.end_parcel[OFF_W-1:0];
    ue_taken = b.taken;
    ue_target = b.target;
    ue_cfi = b.taken ? kind_at(b, b.end_parcel) : `HF_CFI_NONE;
    @(posedge clk);
    #1 uc_take = 1'b0;
    ue_final = 1'b0;
    rd_valid = 1'b1;
    rd_all = 1'b1;
    #1;
    if (uc_pop || uc_fail) fail_check("dropped block decided at delivery");
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_all = 1'b0;
    repeat (8) begin
      if (uc_busy || uc_pop || uc_fail) fail_check("dropped block still in the delivery stage");
      @(posedge clk);
      #1;
    end
  endtask

  // Loop of two blocks: A at 0x7000 ends with a 32-bit addi at its last parcel, and B at
  // 0x7010 starts one parcel in and ends with a c.bnez back to A. A is supplied from the loop
  // buffer, which leaves the stage's straddle record for B, and B then passes predecode from
  // the icache. After 96 more blocks the FTQ pointer of B comes round again, on a supplied A.
  localparam logic [VA_W-1:0] STRADDLE_HEAD = 48'h7000;
  localparam logic [VA_W-1:0] STRADDLE_NEXT = 48'h7010;

  task automatic supply_with_next(input block_t a, input block_t next);
    un_final = 1'b1;
    un_end = next.end_parcel[OFF_W-1:0];
    un_taken = next.taken;
    un_target = next.target;
    un_cfi = next.taken ? kind_at(next, next.end_parcel) : `HF_CFI_NONE;
    supply(a, 0, 1, PARCELS - 1, 1'b0, '0, 1);
    un_final = 1'b0;
  endtask

  task automatic stale_straddle();
    block_t a;
    block_t next;
    block_t b;
    logic [PTR_W-1:0] record_ptr;
    logic [VA_W-1:0] va;
    a.start = STRADDLE_HEAD;
    a.end_parcel = PARCELS - 1;
    a.taken = 1'b0;
    a.target = '0;
    a.insns.delete();
    for (int n = 0; n < PARCELS - 1; n++) a.insns.push_back(c_addi(STRADDLE_HEAD + VA_W'(2 * n), 1 + n, 3));
    a.insns.push_back(addi(STRADDLE_HEAD + VA_W'(2 * (PARCELS - 1)), 9, 77));
    next.start = STRADDLE_NEXT;
    next.end_parcel = PARCELS - 1;
    next.taken = 1'b1;
    next.target = STRADDLE_HEAD;
    next.insns.delete();
    for (int n = 1; n < PARCELS - 1; n++) next.insns.push_back(c_addi(STRADDLE_NEXT + VA_W'(2 * n), 10 + n, 4));
    next.insns.push_back(c_bnez(STRADDLE_NEXT + VA_W'(2 * (PARCELS - 1)), STRADDLE_HEAD));

    // end the running supply, then capture the loop from B's back edge
    #1 pred_flush = 1'b1;
    @(posedge clk);
    #1 pred_flush = 1'b0;
    decode_block(next);
    decode_block(a);
    decode_block(next);
    drain();

    supply_with_next(a, next);
    record_ptr = next_ptr;
    if (!uc_straddle_valid || uc_straddle_ptr != record_ptr) begin
      fail_check($sformatf("no straddle record for pointer %h after a supplied first half", record_ptr));
    end
    decode_block(next);
    repeat (2) @(posedge clk);
    #1;
    if (uc_straddle_valid) begin
      fail_check($sformatf("straddle record for pointer %h kept after its block passed predecode",
                           uc_straddle_ptr));
    end

    // straight-line blocks through the decoders until B's pointer comes round
    va = 48'h9000;
    while (next_ptr != record_ptr) begin
      b = random_block(va);
      decode_block(b);
      va = window_of(va) + `HF_WIN_BYTES;
    end
    drain();
    #1 pred_flush = 1'b1;
    @(posedge clk);
    #1 pred_flush = 1'b0;

    // A again, now with B's old pointer: it starts at its first parcel and must be delivered
    supply_with_next(a, next);
    decode_block(next);
    drain();
  endtask

  // The stage's write-back of a block's first two transfers comes in the cycle after the
  // block leaves the stage, also when it leaves into the write queue, and never otherwise.
  logic pop_last = 1'b0;
  logic [PTR_W-1:0] pop_ptr_last;
  int queued_writebacks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (uw_valid != pop_last || (uw_valid && uw_ptr != pop_ptr_last)) begin
        fail_check($sformatf("write-back %0d of pointer %h, block left the stage %0d", uw_valid,
                             uw_ptr, pop_last));
      end
      if (uw_valid && dut.g_write_queue.u_write_queue.count_reg != 0) queued_writebacks++;
      pop_last <= uc_pop;
      pop_ptr_last <= dut.u_deliver.ptr_reg;
    end else begin
      pop_last <= 1'b0;
    end
  end

  function automatic int write_queue_count();
    return int'(dut.g_write_queue.u_write_queue.count_reg);
  endfunction

  // expected micro-ops of blocks that a redirect drops, which are the youngest
  function automatic void drop_expected(input logic [PTR_W-1:0] kept_ptr);
    while (expected.size() != 0 && expected[$].ptr != kept_ptr) void'(expected.pop_back());
  endfunction

  // Rename stops taking, and straight-line blocks fill the queue and stay in the decoders,
  // so that loop-buffer blocks supplied next leave the stage into the write queue.
  task automatic fill_decoders(inout logic [VA_W-1:0] va);
    block_t f;
    ready_percent = 0;
    repeat (2) @(posedge clk);
    #1;
    for (int n = 0; n < 8; n++) begin
      f = random_block(window_of(va));
      decode_block(f);
      va = window_of(va) + `HF_WIN_BYTES;
    end
    repeat (8) @(posedge clk);
    #1;
    if (dut.ibuf_empty && !pd_valid) fail_check("no icache block left in the decoders");
  endtask

  task automatic write_queue_cases(input block_t body);
    block_t x;
    logic [VA_W-1:0] va;
    logic [PTR_W-1:0] kept;
    int writes_before;
    va = 48'ha000;

    // Three blocks enter the queue behind the icache blocks, a younger icache block follows
    // them, and a fourth block stays in the stage while the queue is full, with its wait flag
    // low, because that flag comes from flops.
    // At rename all arrive in FTQ order.
    fill_decoders(va);
    for (int n = 0; n < 3; n++) supply(body, 0, 1, 7, 1, 48'h6000, 1);
    if (write_queue_count() != 3) fail_check($sformatf("write queue holds %0d blocks, want 3",
                                                       write_queue_count()));
    x = random_block(window_of(va));
    va = window_of(va) + `HF_WIN_BYTES;
    fork
      decode_block(x);
      supply(body, 0, 1, 7, 1, 48'h6000, 1);
      begin
        repeat (6) @(posedge clk);
        #1;
        if (!dut.uc_busy || dut.uc_wait) fail_check("block behind a full write queue not kept, or kept with the wait flag");
        if (write_queue_count() != 3) fail_check("write queue written while older blocks wait");
        ready_percent = 100;
      end
    join
    drain();

    // a redirect that keeps the second queued block drops the third and the younger ones
    fill_decoders(va);
    for (int n = 0; n < 3; n++) supply(body, 0, 1, 7, 1, 48'h6000, 1);
    kept = next_ptr - 2'd2;
    rd_valid = 1'b1;
    rd_keep = 1'b1;
    rd_ptr = kept;
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_keep = 1'b0;
    drop_expected(kept);
    next_ptr = ptr_after(kept);
    if (write_queue_count() != 2) fail_check($sformatf("write queue holds %0d blocks after the redirect, want 2",
                                                       write_queue_count()));
    ready_percent = 100;
    drain();

    // A block in predecode's hold keeps the head in the queue only when it is older. The hold
    // is modelled by its flags alone, so no block of it arrives.
    fill_decoders(va);
    supply(body, 0, 1, 7, 1, 48'h6000, 1);
    kept = next_ptr;
    pdec_busy = 1'b1;
    pdec_hold_valid = 1'b1;
    pdec_hold_ptr = kept - 2'd2;
    ready_percent = 100;
    writes_before = hits;
    repeat (40) @(posedge clk);
    #1;
    if (write_queue_count() != 1 || hits != writes_before) fail_check("head written past an older held block");
    pdec_hold_ptr = kept;
    repeat (4) @(posedge clk);
    #1;
    if (write_queue_count() != 0) fail_check("head kept behind a younger held block");
    pdec_busy = 1'b0;
    pdec_hold_valid = 1'b0;
    drain();

    // a redirect of every block in the cycle the head is written: the block is not counted
    fill_decoders(va);
    for (int n = 0; n < 2; n++) supply(body, 0, 1, 7, 1, 48'h6000, 1);
    writes_before = hits;
    ready_percent = 100;
    while (!dut.g_write_queue.u_write_queue.head_write) begin
      @(posedge clk);
      #1;
    end
    rd_valid = 1'b1;
    rd_all = 1'b1;
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_all = 1'b0;
    expected.delete();
    if (write_queue_count() != 0 || hits != writes_before) fail_check("write queue after a redirect in its write cycle");
    drain();

    // a fence empties the queue with the rest of the decoders
    writes_before = hits;
    fill_decoders(va);
    for (int n = 0; n < 2; n++) supply(body, 0, 1, 7, 1, 48'h6000, 1);
    fence_hold = 1'b1;
    repeat (2) @(posedge clk);
    #1 fence_hold = 1'b0;
    expected.delete();
    if (write_queue_count() != 0) fail_check("write queue kept a block through a fence");
    ready_percent = 100;
    drain();
    if (hits != writes_before) fail_check("blocks of the write queue counted after a fence");
    if (queued_writebacks == 0) fail_check("no write-back of a block in the write queue");
  endtask

  // Queue writes that carry D1's lanes and a loop-buffer block, and writes of two loop-buffer
  // blocks, found from the queue input: its valid lanes from the write queue hold more than one
  // FTQ pointer, or follow valid D1 lanes.
  int behind_d1 = 0;
  int two_blocks = 0;

  always @(posedge clk) begin
    if (rst_n && dut.uc_write) begin
      logic [PTR_W-1:0] first_ptr;
      bit any;
      bit two;
      any = 1'b0;
      two = 1'b0;
      for (int j = 0; j < `HF_UC_BLOCK_UOPS; j++) begin
        logic [PTR_W-1:0] p;
        p = dut.queue_in_uop[`HF_UOP_W*j+`HF_UOP_FTQ_LSB+:PTR_W];
        if (!dut.queue_in_valid[j] || (j < `HF_DEC_W && dut.d1_valid_reg[j])) continue;
        if (any && p != first_ptr) two = 1'b1;
        if (!any) first_ptr = p;
        any = 1'b1;
      end
      if (any && dut.d1_valid_reg != 0) behind_d1++;
      if (two) two_blocks++;
    end
  end

  // micro-ops supplied: the live lanes of each queue write that do not come from D1
  always @(posedge clk) begin
    if (rst_n) begin
      int supplied;
      supplied = 0;
      for (int j = 0; j < `HF_UC_BLOCK_UOPS; j++) begin
        if (dut.u_queue.in_live[j] && !(j < `HF_DEC_W && dut.d1_valid_reg[j])) supplied++;
      end
      if (int'(dut.uc_delivered) != supplied) begin
        fail_check($sformatf("%0d micro-ops supplied counted, %0d written", dut.uc_delivered,
                             supplied));
      end
    end
  end

  // Icache blocks and the two-block loop in turn: the loop's blocks wait in the write queue
  // while the decoders take four instructions a cycle, and the head follows D1's last lanes in
  // one write. Then both loop blocks wait behind an older block in predecode's hold and are
  // written in one cycle when it leaves. The scoreboard checks the order at rename.
  task automatic merged_writes();
    block_t x;
    logic [VA_W-1:0] va;
    int hits_before;
    int supplied;
    va = 48'hc000;
    decode_block(block_b);
    decode_block(block_a);
    decode_block(block_b);
    drain();
    if (captures != 3) fail_check($sformatf("%0d captures after the loop again, want 3", captures));
    hits_before = hits;
    supplied = 0;
    for (int round = 0; round < 24; round++) begin
      for (int n = 0; n < 4; n++) begin
        x.start = window_of(va) + VA_W'(2 * $urandom_range(0, 2));
        x.end_parcel = PARCELS - 1;
        x.taken = 1'b0;
        x.target = '0;
        x.insns.delete();
        for (int p = int'(x.start[OFF_W:1]); p < PARCELS; p++) begin
          x.insns.push_back(c_addi(window_of(va) + VA_W'(2 * p), 1 + p, 2 + n));
        end
        decode_block(x);
        va = window_of(va) + `HF_WIN_BYTES;
      end
      supply(block_a, 0, 1, 7, 1, SECOND, 1);
      supply(block_b, 1, 1, 3, 1, HEAD, 1);
      supplied += 2;
    end
    drain();
    for (int round = 0; round < 4; round++) begin
      pdec_busy = 1'b1;
      pdec_hold_valid = 1'b1;
      pdec_hold_ptr = next_ptr - 2'd2;
      supply(block_a, 0, 1, 7, 1, SECOND, 1);
      supply(block_b, 1, 1, 3, 1, HEAD, 1);
      supplied += 2;
      if (write_queue_count() != 2) fail_check("loop blocks written past an older held block");
      pdec_busy = 1'b0;
      pdec_hold_valid = 1'b0;
      drain();
    end
    if (hits - hits_before != supplied) begin
      fail_check($sformatf("%0d blocks supplied counted, want %0d", hits - hits_before, supplied));
    end
    if (behind_d1 == 0) fail_check("no write-queue block written behind D1's lanes");
    if (two_blocks == 0) fail_check("no two write-queue blocks written in one cycle");
  endtask


  // straight-line block of n compressed additions that ends at the window's last parcel
  function automatic block_t straight(input logic [VA_W-1:0] va, input int n);
    block_t x;
    x.start = window_of(va) + VA_W'(2 * (PARCELS - n));
    x.end_parcel = PARCELS - 1;
    x.taken = 1'b0;
    x.target = '0;
    x.insns.delete();
    for (int p = PARCELS - n; p < PARCELS; p++) begin
      x.insns.push_back(c_addi(window_of(va) + VA_W'(2 * p), 1 + p, 3));
    end
    return x;
  endfunction

  function automatic bit head_written();
    return dut.g_write_queue.u_write_queue.head_write;
  endfunction

  function automatic bit second_written();
    return dut.g_write_queue.u_write_queue.second_write;
  endfunction

  // The two loop blocks held in the write queue behind an older block in predecode's hold
  task automatic supply_pair_held(input block_t older);
    pdec_busy = 1'b1;
    pdec_hold_valid = 1'b1;
    pdec_hold_ptr = older.ptr;
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    supply(block_b, 1, 1, 3, 1, HEAD, 1);
  endtask

  // Rename stopped, icache blocks of eight micro-ops and a last one of last_size fill the
  // micro-op queue to want entries
  task automatic fill_queue(ref logic [VA_W-1:0] va, input int blocks, input int last_size,
                            input int want, output block_t last);
    ready_percent = 0;
    repeat (2) @(posedge clk);
    #1;
    for (int n = 0; n < blocks; n++) begin
      last = straight(va, n == blocks - 1 ? last_size : 8);
      va = window_of(va) + `HF_WIN_BYTES;
      decode_block(last);
    end
    repeat (6) @(posedge clk);
    #1;
    if (dut.queue_count != want) fail_check($sformatf("queue at %0d, want %0d", dut.queue_count, want));
  endtask

  // Two-entry writes at their limits. A (five micro-ops) and B (three) come from the loop
  // buffer in loop order, X and Y are icache blocks.
  task automatic two_entry_cases();
    block_t x;
    block_t y;
    block_t f;
    expect_t later[$];
    logic [VA_W-1:0] va;
    int hits_before;
    va = 48'hd000;
    ready_percent = 100;
    f = straight(va, 4);
    va = window_of(va) + `HF_WIN_BYTES;
    decode_block(f);
    drain();

    // a redirect of every block in the cycle of a two-entry write: neither block is counted
    supply_pair_held(f);
    if (write_queue_count() != 2) fail_check("two entries not held behind the older block");
    hits_before = hits;
    pdec_busy = 1'b0;
    pdec_hold_valid = 1'b0;
    rd_valid = 1'b1;
    rd_all = 1'b1;
    #1;
    if (!second_written()) fail_check("no two-entry write for the redirect case");
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_all = 1'b0;
    expected.delete();
    if (write_queue_count() != 0) begin
      fail_check($sformatf("write queue holds %0d entries after a redirect of every block",
                           write_queue_count()));
    end
    drain();
    if (hits != hits_before) begin
      fail_check($sformatf("%0d blocks counted in a two-entry write dropped by a redirect",
                           hits - hits_before));
    end

    // X (four lanes) in D1 with B behind them as the head; A does not fit beside them, and Y,
    // younger than A, stays in D0 until A is written
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    pdec_busy = 1'b1;
    pdec_hold_valid = 1'b1;
    x = straight(va, 4);
    va = window_of(va) + `HF_WIN_BYTES;
    x.ptr = next_ptr;
    next_ptr = ptr_after(next_ptr);
    pdec_hold_ptr = x.ptr;
    supply(block_b, 1, 1, 3, 1, HEAD, 1);
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    if (write_queue_count() != 2) fail_check("entries not held behind X");
    later = expected;
    expected.delete();
    expect_block(x, x.end_parcel, x.taken);
    foreach (later[n]) expected.push_back(later[n]);
    pdec_busy = 1'b0;
    pdec_hold_valid = 1'b0;
    predecode(x);
    y = straight(va, 4);
    va = window_of(va) + `HF_WIN_BYTES;
    decode_block(y);
    drain();
    supply(block_b, 1, 1, 3, 1, HEAD, 1);
    drain();

    // X between the two entries: the queue drains from full with X in D0, so that both entries
    // fit in one write while X is still older than the second
    ready_percent = 0;
    repeat (2) @(posedge clk);
    #1;
    for (int n = 0; n < 4; n++) begin
      f = straight(va, 8);
      va = window_of(va) + `HF_WIN_BYTES;
      decode_block(f);
    end
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    x = straight(va, 4);
    va = window_of(va) + `HF_WIN_BYTES;
    decode_block(x);
    supply(block_b, 1, 1, 3, 1, HEAD, 1);
    if (write_queue_count() != 2) fail_check("entries around X not held");
    ready_percent = 100;
    drain();

    // room: queue at 26, head of five and second of three, rename stopped
    fill_queue(va, 4, 2, 26, f);
    supply_pair_held(f);
    pdec_busy = 1'b0;
    pdec_hold_valid = 1'b0;
    #1;
    if (!head_written() || second_written()) fail_check("second entry written past the queue's room");
    repeat (4) @(posedge clk);
    #1 ready_percent = 100;
    drain();

    // D0's credit: queue at 22, both entries written (30), Y in D0 must wait
    fill_queue(va, 3, 6, 22, f);
    supply_pair_held(f);
    pdec_busy = 1'b0;
    pdec_hold_valid = 1'b0;
    y = straight(va, 4);
    va = window_of(va) + `HF_WIN_BYTES;
    fork
      decode_block(y);
      begin
        #1;
        if (!second_written() || dut.issue_allow) fail_check("D0 issues past the room of a two-entry write");
        repeat (4) @(posedge clk);
        #1 ready_percent = 100;
      end
    join
    drain();
  endtask

  // The two loop blocks wait in the write queue behind an older block in predecode's hold,
  // which leaves in the returned cycle, so that both are written in it unless that cycle's
  // inputs stop them.
  task automatic two_held(output logic [PTR_W-1:0] head_ptr, output logic [PTR_W-1:0] second_ptr);
    block_t f;
    f = straight(48'he000, 4);
    decode_block(f);
    drain();
    pdec_busy = 1'b1;
    pdec_hold_valid = 1'b1;
    pdec_hold_ptr = f.ptr;
    head_ptr = next_ptr;
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    second_ptr = next_ptr;
    supply(block_b, 1, 1, 3, 1, HEAD, 1);
    if (write_queue_count() != 2) fail_check("two entries not held behind the older block");
    pdec_busy = 1'b0;
    pdec_hold_valid = 1'b0;
  endtask

  // Events of the write cycle: a redirect that names the second entry and drops it while the
  // head is kept, a keeping redirect of the head, which drops the second entry's lanes in the
  // queue, then a fence, which also empties the loop buffer.
  task automatic write_cycle_events();
    logic [PTR_W-1:0] head_ptr;
    logic [PTR_W-1:0] second_ptr;
    int hits_before;
    ready_percent = 100;

    two_held(head_ptr, second_ptr);
    hits_before = hits;
    rd_valid = 1'b1;
    rd_flush_self = 1'b1;
    rd_ptr = second_ptr;
    #1;
    if (!second_written()) fail_check("no two-entry write for the redirect of the second entry");
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_flush_self = 1'b0;
    drop_expected(head_ptr);
    next_ptr = second_ptr;
    if (write_queue_count() != 0) begin
      fail_check("write queue holds an entry after its two-entry write");
    end
    drain();
    if (hits - hits_before != 1) begin
      fail_check($sformatf("%0d blocks counted for a head kept and a second dropped, want 1",
                           hits - hits_before));
    end

    two_held(head_ptr, second_ptr);
    hits_before = hits;
    rd_valid = 1'b1;
    rd_keep = 1'b1;
    rd_ptr = head_ptr;
    #1;
    if (!second_written()) fail_check("no two-entry write for the keeping redirect of the head");
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_keep = 1'b0;
    drop_expected(head_ptr);
    next_ptr = ptr_after(head_ptr);
    if (write_queue_count() != 0) begin
      fail_check("write queue holds an entry after a keeping redirect of the head");
    end
    drain();
    if (hits - hits_before != 1) begin
      fail_check($sformatf("%0d blocks counted for a kept head and its dropped second, want 1",
                           hits - hits_before));
    end

    two_held(head_ptr, second_ptr);
    hits_before = hits;
    fence_hold = 1'b1;
    #1;
    if (head_written()) fail_check("write queue writes in a fence cycle");
    @(posedge clk);
    #1 fence_hold = 1'b0;
    expected.delete();
    if (write_queue_count() != 0) begin
      fail_check("write queue kept an entry through a fence in its write cycle");
    end
    drain();
    if (hits != hits_before) fail_check("blocks counted in a fence cycle");
  endtask

  // A reset in the cycle of a two-entry write, then a block from predecode in the first cycle
  // after it. Nothing from before the reset reaches rename.
  task automatic write_cycle_reset();
    logic [PTR_W-1:0] head_ptr;
    logic [PTR_W-1:0] second_ptr;
    block_t x;
    ready_percent = 100;
    #1 pred_flush = 1'b1;
    @(posedge clk);
    #1 pred_flush = 1'b0;
    decode_block(block_b);
    decode_block(block_a);
    decode_block(block_b);
    drain();
    two_held(head_ptr, second_ptr);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    if (m_uop_valid != 0) fail_check("micro-ops shown at rename in reset");
    if (write_queue_count() != 0) fail_check("write queue holds an entry in reset");
    expected.delete();
    @(posedge clk);
    #1 rst_n = 1'b1;
    x = straight(48'hf000, 6);
    decode_block(x);
    drain();
    if (write_queue_count() != 0) fail_check("write queue holds an entry after the reset");
  endtask

  // Icache blocks of one to eight micro-ops and loop-buffer pairs in random turns, under random
  // rename back-pressure, so that entries meet D1 groups of every size at the queue write.
  task automatic random_merges(input int rounds);
    block_t x;
    logic [VA_W-1:0] va;
    int two_before;
    int behind_before;
    va = 48'h18000;
    two_before = two_blocks;
    behind_before = behind_d1;
    #1 pred_flush = 1'b1;
    @(posedge clk);
    #1 pred_flush = 1'b0;
    decode_block(block_b);
    decode_block(block_a);
    decode_block(block_b);
    drain();
    for (int round = 0; round < rounds; round++) begin
      ready_percent = $urandom_range(0, 4) == 0 ? 100 : $urandom_range(5, 40);
      for (int n = $urandom_range(0, 5); n > 0; n--) begin
        x = straight(va, $urandom_range(1, PARCELS));
        decode_block(x);
        va = window_of(va) + `HF_WIN_BYTES;
      end
      supply(block_a, 0, 1, 7, 1, SECOND, 1);
      if ($urandom_range(0, 1) == 1) begin
        x = straight(va, $urandom_range(1, PARCELS));
        decode_block(x);
        va = window_of(va) + `HF_WIN_BYTES;
      end
      supply(block_b, 1, 1, 3, 1, HEAD, 1);
    end
    ready_percent = 100;
    drain();
    $display("random merges: %0d writes behind D1's lanes, %0d of two blocks",
             behind_d1 - behind_before, two_blocks - two_before);
    if (behind_d1 == behind_before || two_blocks == two_before) begin
      fail_check("random merges wrote no block behind D1's lanes or no two blocks at once");
    end
  endtask

  initial begin
    block_t b;
    logic [VA_W-1:0] va;
    int fails_before;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    // decode path: straight-line windows, some starting inside the window
    ready_percent = 75;
    va = 48'h2000;
    for (int n = 0; n < 200; n++) begin
      if ($urandom_range(0, 4) == 0) va = window_of(va) + VA_W'(2 * $urandom_range(0, PARCELS - 1));
      b = random_block(va);
      decode_block(b);
      va = window_of(va) + `HF_WIN_BYTES;
    end
    drain();
    ready_percent = 100;
    $display("decode path: %0d micro-ops renamed", renamed);

    // capture: the trigger B, then A and B through the decoders
    build_loop();
    decode_block(block_b);
    decode_block(block_a);
    decode_block(block_b);
    drain();
    if (captures != 1) fail_check($sformatf("%0d captures after the loop, want 1", captures));

    // supply of two iterations, with the final facts the records hold
    for (int n = 0; n < 2; n++) begin
      supply(block_a, 0, 1, 7, 1, SECOND, 1);
      supply(block_b, 1, 1, 3, 1, HEAD, 1);
    end
    drain();
    if (hits != 4) fail_check($sformatf("%0d blocks supplied, want 4", hits));

    // record check: a target, a direction and an end that the line checks accept, then
    // a cut end of B
    fails_before = end_mismatch;
    supply(block_a, 0, 1, 7, 1, 48'h5000, 0);
    supply(block_a, 0, 1, 7, 0, 48'h0, 0);
    supply(block_a, 0, 1, 5, 1, SECOND, 0);
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    supply(block_b, 1, 1, 1, 0, 48'h0, 0);
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    supply(block_b, 1, 1, 3, 1, HEAD, 1);
    drain();
    if (end_mismatch - fails_before != 4) begin
      fail_check($sformatf("%0d ends of supply by mismatch, want 4", end_mismatch - fails_before));
    end

    // A's exit is a return; a final prediction of a plain indirect jump there has the right
    // end and target but no pop, so the delivery stage fails the block
    fails_before = end_mismatch;
    supply(block_a, 0, 1, 7, 1, SECOND, 0, `HF_CFI_JALR);
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    supply(block_b, 1, 1, 3, 1, HEAD, 1);
    drain();
    if (end_mismatch - fails_before != 1) begin
      fail_check($sformatf("%0d ends of supply by mismatch after a stale exit kind, want 1",
                           end_mismatch - fails_before));
    end

    // ends of supply by predictor flush and by redirect, then a discard
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    #1 pred_flush = 1'b1;
    @(posedge clk);
    #1 pred_flush = 1'b0;
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    rd_valid = 1'b1;
    rd_keep = 1'b1;
    rd_ptr = next_ptr - 1'b1;
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_keep = 1'b0;
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    drain();
    supply_dropped(block_b, 1);
    supply(block_a, 0, 1, 7, 1, SECOND, 1);
    uc_inv_all = 1'b1;
    @(posedge clk);
    #1 uc_inv_all = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    supply(block_a, 0, 0, 7, 1, SECOND, 1);
    drain();
    // a body of one block of eight compressed instructions, the width of a queue row,
    // supplied under rename back-pressure
    b.start = 48'h6000;
    b.end_parcel = 7;
    b.taken = 1'b1;
    b.target = 48'h6000;
    b.insns.delete();
    for (int n = 0; n < 7; n++) b.insns.push_back(c_addi(48'h6000 + VA_W'(2 * n), 20 + n, 9 + n));
    b.insns.push_back(c_bnez(48'h600e, 48'h6000));
    decode_block(b);
    decode_block(b);
    drain();
    if (captures != 2) fail_check($sformatf("%0d captures after the second loop, want 2", captures));
    ready_percent = 15;
    for (int n = 0; n < 12; n++) supply(b, 0, 1, 7, 1, 48'h6000, 1);
    drain();
    ready_percent = 100;

    // a straddle of older blocks in predecode, then one that needs the stage's block
    straddle_ahead(12, 0);
    supply(b, 0, 1, 7, 1, 48'h6000, 1);
    straddle_ahead(12, 1);
    supply(b, 0, 1, 7, 1, 48'h6000, 0);
    pdec_busy = 1'b0;
    pdec_wait = 1'b0;
    supply(b, 0, 1, 7, 1, 48'h6000, 1);
    drain();

    if (end_flush != 1) fail_check($sformatf("%0d ends of supply by flush, want 1", end_flush));
    if (end_redirect != 2) fail_check($sformatf("%0d ends of supply by redirect, want 2", end_redirect));
    if (end_discard != 1) fail_check($sformatf("%0d ends of supply by discard, want 1", end_discard));
    if (discards != 1) fail_check($sformatf("%0d bodies discarded, want 1", discards));

    write_queue_cases(b);

    merged_writes();

    two_entry_cases();

    write_cycle_events();

    random_merges(200);

    stale_straddle();

    write_cycle_reset();

    $display("tb_uopc_e: %0d micro-ops renamed, %0d blocks supplied, %0d captures, queue peak %0d",
             renamed, hits, captures, queue_peak);
    $display("tb_uopc_e: %0d writes behind D1's lanes, %0d of two blocks", behind_d1, two_blocks);
    if (errors == 0) $display("PASS tb_uopc_e");
    else $display("FAIL tb_uopc_e: %0d errors", errors);
    $finish;
  end

endmodule

module uopc_e_bind;
  bind hf_uopc hf_uopc_checker u_uopc_checker (.*);
  bind hf_uopc_queue hf_uopc_queue_checker u_queue_checker (.*);
endmodule
