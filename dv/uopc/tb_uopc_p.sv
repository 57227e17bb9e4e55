`include "hf_defs.vh"

// hf_uopc of build P with its micro-op cache, fed by models of predecode, fetch and the
// two redirect broadcasts
module tb_uopc_p;

  localparam int DRAIN_CYCLES = 6;

  `include "hf_uopc_tb.svh"

  // predecode holds a block while its record is valid
  assign pdec_busy = pd_valid;

  function automatic logic [PTR_W-1:0] ptr_before(input logic [PTR_W-1:0] ptr);
    return ptr[PTR_W-2:0] == 0 ? {~ptr[PTR_W-1], 6'(`HF_FTQ_DEPTH - 1)} : ptr - 1'b1;
  endfunction

  // rename takes what is shown unless a case holds it
  bit rename_hold = 1'b0;

  always @(negedge clk) begin
    m_uop_ready <= !rename_hold;
  end

  // fills and delivered blocks
  int fills = 0;
  int hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      fills += int'(events[`HF_EVD_UC_FILL]);
      hits += int'(events[`HF_EVD_UC_HIT]);
    end
  end

  // no case here expects the delivery stage to fail a block
  always @(posedge clk) begin
    if (rst_n && uc_fail) fail_check("delivery stage failed a block");
  end

  task automatic expect_line(input string what, input logic [VA_W-1:0] va, input int end_parcel,
                             input bit want);
    bit hit;
    uc_lk_va  = va;
    uc_lk_end = end_parcel[OFF_W-1:0];
    #1 hit = uc_lk_hit;
    if (hit != want) fail_check($sformatf("%s: lookup of %h end %0d %s", what, va, end_parcel,
                                          hit ? "hits" : "misses"));
  endtask

  // One block from the micro-op cache: IF0 lookup, IF1 read of its ways, IF2 full tag
  // compare and take with the FTQ's final prediction and, for a block that keeps the
  // first half of a straddle, the next block's.
  typedef struct {
    int end_parcel;
    bit taken;
    logic [VA_W-1:0] target;
    logic [CFI_W-1:0] cfi;
  } final_t;

  task automatic issue_uc(input block_t b, input logic [PTR_W-1:0] ptr, input bit skip,
                          input final_t own, input final_t next);
    uc_lk_va  = b.start;
    uc_lk_end = b.end_parcel[OFF_W-1:0];
    #1;
    if (!uc_lk_hit) fail_check($sformatf("lookup %h end %0d misses", b.start, b.end_parcel));
    uc_rd_set = b.start[9:5] ^ {2'b00, b.start[4:2]};
    uc_rd_way = uc_lk_way;
    uc_rd_pair = uc_lk_pair;
    uc_rd_pair_way = uc_lk_pair_way;
    @(posedge clk);
    #1 uc_rd_valid = 1'b1;
    @(posedge clk);
    #1 uc_rd_valid = 1'b0;
    uc_if2_va = b.start;
    #0 if (!uc_cmp_ok) fail_check($sformatf("line of %h fails the full compare", b.start));
    if (uc_busy) fail_check("take while the delivery stage holds a block");
    uc_take = 1'b1;
    uc_take_ptr = ptr;
    uc_if2_va = b.start;
    uc_take_end = b.end_parcel[OFF_W-1:0];
    uc_head_skip = skip;
    ue_final = 1'b1;
    ue_end = own.end_parcel[OFF_W-1:0];
    ue_taken = own.taken;
    ue_target = own.target;
    ue_cfi = own.cfi;
    un_final = next.end_parcel >= 0;
    un_end = next.end_parcel[OFF_W-1:0];
    un_taken = next.taken;
    un_target = next.target;
    un_cfi = next.cfi;
    @(posedge clk);
    #1 uc_take = 1'b0;
    ue_final = 1'b0;
    un_final = 1'b0;
    uc_head_skip = 1'b0;
  endtask

  // waits for the stage to write or fail its block; returns the cycle of the write
  task automatic await_pop(input string what, output longint pop_cycle);
    int wait_cycles;
    wait_cycles = 0;
    pop_cycle = -1;
    while (!uc_pop && !uc_fail && wait_cycles < 2000) begin
      @(posedge clk);
      #1 wait_cycles++;
    end
    if (!uc_pop) fail_check($sformatf("%s not delivered from the micro-op cache", what));
    else pop_cycle = cycle;
    @(posedge clk);
    #1;
  endtask

  localparam final_t NO_NEXT = '{-1, 1'b0, '0, `HF_CFI_NONE};

  task automatic supply(input block_t b, input bit skip, input final_t own, input final_t next,
                        input bit straddle_taken, inout block_t copy);
    longint pop_cycle;
    copy = b;
    copy.ptr = next_ptr;
    next_ptr = ptr_after(next_ptr);
    issue_uc(copy, copy.ptr, skip, own, next);
    expect_block(copy, own.end_parcel, own.taken, straddle_taken);
    await_pop($sformatf("block %h", b.start), pop_cycle);
  endtask

  // The backend redirect reaches fetch and decode as a drop of every block in its arrival
  // cycle, and the predictors one cycle later with the block it names, which a straddle
  // mispredict has already moved to the block after the straddle.
  task automatic backend_redirect(input logic [PTR_W-1:0] named, input bit mispred,
                                  input bit first);
    rd_valid = 1'b1;
    rd_all = 1'b1;
    rd_keep = 1'b0;
    rd_flush_self = 1'b1;
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_all = 1'b0;
    rd_flush_self = 1'b0;
    bp_rd_valid = 1'b1;
    bp_rd_all = 1'b0;
    bp_rd_keep = mispred || !first;
    bp_rd_flush_self = 1'b1;
    bp_rd_ptr = named;
    bp_rd_mispred = mispred;
    @(posedge clk);
    #1 bp_rd_valid = 1'b0;
    bp_rd_keep = 1'b0;
    bp_rd_flush_self = 1'b0;
    bp_rd_mispred = 1'b0;
  endtask

  // A: fifteen compressed addi and a bne at parcel 15 whose second half lies in the next
  // window; B: the block of the next window that ends at parcel 0 with the bne taken.
  task automatic straddle_pair(input logic [VA_W-1:0] window, output block_t a, output block_t b);
    a.start = window;
    a.end_parcel = PARCELS - 1;
    a.taken = 1'b0;
    a.target = '0;
    a.insns.delete();
    for (int n = 0; n < PARCELS - 1; n++) a.insns.push_back(c_addi(window + VA_W'(2 * n), 1 + n, n + 1));
    a.insns.push_back(branch(window + VA_W'(2 * (PARCELS - 1)), window, 1'b1));
    b.start = window + `HF_WIN_BYTES;
    b.end_parcel = 0;
    b.taken = 1'b1;
    b.target = window;
    b.insns.delete();
  endtask

  // a block of eight compressed addi from the window start, or n of them
  function automatic block_t plain_block(input logic [VA_W-1:0] window, input int count = 8);
    block_t b;
    b.start = window;
    b.end_parcel = count - 1;
    b.taken = 1'b0;
    b.target = '0;
    b.insns.delete();
    for (int n = 0; n < count; n++) b.insns.push_back(c_addi(window + VA_W'(2 * n), 16 + n % 15, n + 3));
    return b;
  endfunction

  // a fresh window in each micro-op cache set in turn, so that the cases share no line
  logic [VA_W-1:0] window_next = 48'h10_0000;

  function automatic logic [VA_W-1:0] fresh_pair();
    logic [VA_W-1:0] w;
    w = window_next;
    window_next = window_next + 48'h1_0040;
    return w;
  endfunction

  // The empty block after a straddle is filled once, hits with its end at parcel 0 behind
  // its straddling block from the cache, delivers no micro-op and reports the straddling
  // transfer at parcel 0 in its write-back.
  task automatic empty_filled();
    block_t a;
    block_t b;
    block_t a_copy;
    block_t b_copy;
    int fills_before;
    final_t a_final;
    final_t b_final;
    logic [PTR_W-1:0] b_ptr;
    bit seen_sw;
    bit seen_uw;
    straddle_pair(fresh_pair(), a, b);
    fills_before = fills;
    decode_block(a, 1'b1);
    decode_block(b);
    drain();
    if (fills - fills_before != 2) fail_check($sformatf("%0d fills after a straddle and its empty block, want 2",
                                                        fills - fills_before));
    expect_line("empty block", b.start, 0, 1'b1);
    expect_line("empty block past parcel 0", b.start, 1, 1'b0);
    expect_line("straddling block", a.start, PARCELS - 1, 1'b1);

    // A from the cache, with B's final prediction of the straddle taken
    a_final = '{PARCELS - 1, 1'b0, '0, `HF_CFI_NONE};
    b_final = '{0, 1'b1, a.start, `HF_CFI_BR};
    b_ptr = ptr_after(next_ptr);
    seen_sw = 1'b0;
    fork
      begin
        repeat (12) begin
          @(posedge clk);
          if (sw_valid && sw_ptr == b_ptr) seen_sw = 1'b1;
        end
      end
    join_none
    supply(a, 1'b0, a_final, b_final, 1'b1, a_copy);
    if (!uc_straddle_valid || uc_straddle_ptr != b_ptr) begin
      fail_check($sformatf("no straddle record for pointer %h after a delivered first half", b_ptr));
    end

    // B from its empty line: no micro-op, the straddle reported at parcel 0
    seen_uw = 1'b0;
    fork
      begin
        repeat (12) begin
          @(posedge clk);
          if (uw_valid && uw_ptr == b_ptr) begin
            seen_uw = 1'b1;
            if (uw_slot_valid[0] !== 1'b1 || uw_slot_off[0+:OFF_W] != 0 ||
                uw_slot_cfi[0+:CFI_W] != `HF_CFI_BR || uw_slot_rvc[0] !== 1'b1 ||
                uw_slot_target[0+:VA_W] != a.start || uw_slot_valid[1] !== 1'b0) begin
              fail_check("write-back of the empty block does not report the straddle at parcel 0");
            end
          end
        end
      end
    join_none
    supply(b, 1'b1, b_final, NO_NEXT, 1'b0, b_copy);
    drain();
    if (!seen_sw) fail_check("straddle not written into the next block's FTQ entry");
    if (!seen_uw) fail_check("no write-back of the empty block");
    if (first_renamed.exists(b_ptr)) fail_check("the empty block delivered a micro-op");

    // B again through predecode, behind A through the icache: its line is held
    fills_before = fills;
    decode_block(a, 1'b1);
    decode_block(b);
    drain();
    if (fills - fills_before != 0) fail_check($sformatf("%0d fills of a straddle pair already held, want 0",
                                                        fills - fills_before));
  endtask

  // A redirect from predecode or F2 reaches both broadcasts in the same cycle.
  task automatic early_redirect(input logic [PTR_W-1:0] named);
    rd_valid = 1'b1;
    rd_keep = 1'b1;
    rd_ptr = named;
    bp_rd_valid = 1'b1;
    bp_rd_keep = 1'b1;
    bp_rd_ptr = named;
    @(posedge clk);
    #1 rd_valid = 1'b0;
    rd_keep = 1'b0;
    bp_rd_valid = 1'b0;
    bp_rd_keep = 1'b0;
  endtask

  // returns in the cycle the instruction buffer takes the record of the given pointer
  task automatic await_capture(input logic [PTR_W-1:0] ptr);
    #0.5;
    while (!(pd_valid && pd_ready && pd_ptr == ptr)) begin
      @(posedge clk);
      #1;
    end
  endtask

  // An empty block is not filled when its window faults, when CTRL[0] is clear, or when
  // a fence or a redirect that discards it comes between its capture and the write of its
  // line.
  typedef enum {
    NONE,
    FAULT,
    CTRL_CLEAR,
    FENCE,
    NAMED,
    DISCARDED
  } spoil_t;

  task automatic empty_spoiled(input spoil_t how, input int delay);
    block_t a;
    block_t b;
    bit want;
    straddle_pair(fresh_pair(), a, b);
    decode_block(a, 1'b1);
    drain();
    b.ptr = next_ptr;
    next_ptr = ptr_after(next_ptr);
    if (how == CTRL_CLEAR) cfg_ctrl = 32'd0;
    fork
      predecode(b, how == FAULT);
      begin
        await_capture(b.ptr);
        repeat (delay) begin
          @(posedge clk);
          #1;
        end
        if (how == FENCE) begin
          fence_hold = 1'b1;
          @(posedge clk);
          #1 fence_hold = 1'b0;
        end
        if (how == NAMED) early_redirect(b.ptr);
        if (how == DISCARDED) early_redirect(a.ptr);
      end
    join
    drain();
    cfg_ctrl = 32'd1 << `HF_CTRL_UC_EN;
    want = how == NONE;
    expect_line($sformatf("empty block, %s %0d cycles after its capture", how.name(), delay), b.start,
                0, want);
  endtask

  // The record of the empty block comes some cycles after that of the block before it, so
  // that in some of the cases the fill of the block before takes the write port first. With
  // an early redirect of the block before, neither is filled.
  int empty_waits = 0;

  always @(posedge clk) begin
    if (rst_n && dut.g_cache.u_fill.empty_reg && |dut.g_cache.u_fill.done_reg) empty_waits++;
  end

  task automatic empty_after(input int gap, input bit redirect);
    block_t a;
    block_t b;
    straddle_pair(fresh_pair(), a, b);
    a.ptr = next_ptr;
    b.ptr = ptr_after(a.ptr);
    next_ptr = ptr_after(b.ptr);
    a.straddle_taken = 1'b1;
    expect_block(a, a.end_parcel, a.taken, 1'b1);
    fork
      predecode(a);
      begin
        await_capture(a.ptr);
        repeat (gap + 1) @(posedge clk);
        #2 predecode(b);
      end
      if (redirect) begin
        await_capture(b.ptr);
        @(posedge clk);
        #1 early_redirect(a.ptr);
      end
    join
    drain();
    if (redirect) begin
      expect_line($sformatf("empty block %0d cycles behind a redirected block", gap), b.start, 0,
                  1'b0);
    end else begin
      expect_line($sformatf("block before an empty block %0d cycles behind it", gap), a.start,
                  PARCELS - 1, 1'b1);
      expect_line($sformatf("empty block %0d cycles behind the block before", gap), b.start, 0,
                  1'b1);
    end
  endtask

  // A backend redirect after a block's last micro-op has reached rename keeps the block's
  // fill when it is a mispredict that names this block or a younger one (a straddle
  // mispredict names the block after the straddle). One that discards the block stops a
  // fill not yet written when it reaches the fill path, one cycle after its arrival.
  typedef enum {
    STRADDLE_MISPREDICT,
    OWN_MISPREDICT,
    REPLAY_FIRST,
    OLDER_MISPREDICT
  } backend_t;

  int discards_before_write = 0;

  function automatic bit last_lane_is(input logic [PTR_W-1:0] ptr, input logic [VA_W-1:0] pc);
    for (int k = 0; k < LANES; k++) begin
      if (m_uop_valid[k] && m_uop_data[UOP_W*k+`HF_UOP_FTQ_LSB+:PTR_W] == ptr &&
          m_uop_data[UOP_W*k+`HF_UOP_PC_LSB+:VA_W] == pc) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic backend_after(input backend_t how, input int delay);
    block_t a;
    block_t b;
    bit keep;
    bit held_before;
    straddle_pair(fresh_pair(), a, b);
    a.ptr = next_ptr;
    next_ptr = ptr_after(next_ptr);
    a.straddle_taken = 1'b0;
    expect_block(a, a.end_parcel, a.taken, 1'b0);
    keep = how == STRADDLE_MISPREDICT || how == OWN_MISPREDICT;
    held_before = 1'b0;
    fork
      predecode(a);
      begin
        // the straddling bne is shown to rename, taken in the next edge, and the backend
        // resolves it delay cycles after that
        #0.5;
        while (!last_lane_is(a.ptr, a.start + 30)) begin
          @(posedge clk);
          #1;
        end
        @(posedge clk);
        repeat (delay) @(posedge clk);
        #1;
        fork
          case (how)
            STRADDLE_MISPREDICT: backend_redirect(ptr_after(a.ptr), 1'b1, 1'b0);
            OWN_MISPREDICT: backend_redirect(a.ptr, 1'b1, 1'b0);
            REPLAY_FIRST: backend_redirect(a.ptr, 1'b0, 1'b1);
            OLDER_MISPREDICT: backend_redirect(ptr_before(a.ptr), 1'b1, 1'b0);
          endcase
          begin
            // the line as it stands in the cycle the fill path sees the redirect
            @(posedge clk);
            #2;
            uc_lk_va = a.start;
            uc_lk_end = OFF_W'(PARCELS - 1);
            #1 held_before = uc_lk_hit;
          end
        join
      end
    join
    drain();
    if (!keep && !held_before) discards_before_write++;
    expect_line($sformatf("block with %s %0d cycles after its last micro-op", how.name(), delay),
                a.start, PARCELS - 1, keep || held_before);
  endtask

  // A cached block behind a decoded one is written into the queue in the cycle after the
  // decoders' last write, so its first micro-op reaches rename in the cycle after the
  // decoded block's last. The block is taken into the delivery stage in the cycle the
  // decoded block's record is offered.
  task automatic hit_behind(input block_t x, input block_t y, inout block_t y_copy);
    final_t y_final;
    y_final = '{y.end_parcel, 1'b0, '0, `HF_CFI_NONE};
    x.ptr = next_ptr;
    y_copy = y;
    y_copy.ptr = ptr_after(x.ptr);
    next_ptr = ptr_after(y_copy.ptr);
    x.straddle_taken = 1'b0;
    expect_block(x, x.end_parcel, x.taken, 1'b0);
    expect_block(y_copy, y.end_parcel, 1'b0, 1'b0);
    fork
      issue_uc(y_copy, y_copy.ptr, 1'b0, y_final, NO_NEXT);
      begin
        repeat (2) @(posedge clk);
        #1 predecode(x);
      end
    join
  endtask

  task automatic hit_behind_decode();
    block_t x;
    block_t y;
    block_t y_copy;
    logic [PTR_W-1:0] x_ptr;
    longint pop_cycle;
    y = plain_block(fresh_pair(), 6);
    decode_block(y);
    drain();
    expect_line("cached block", y.start, 5, 1'b1);
    first_renamed.delete();
    last_renamed.delete();
    x = plain_block(fresh_pair(), 8);
    x_ptr = next_ptr;
    hit_behind(x, y, y_copy);
    await_pop("block behind a decoded block", pop_cycle);
    drain();
    if (!last_renamed.exists(x_ptr) || !first_renamed.exists(y_copy.ptr)) begin
      fail_check("blocks of the timing case did not reach rename");
    end else if (first_renamed[y_copy.ptr] != last_renamed[x_ptr] + 1) begin
      fail_check($sformatf("cached block at rename %0d cycles after the decoded block, want 1",
                           first_renamed[y_copy.ptr] - last_renamed[x_ptr]));
    end
  endtask

  // With rename held, the decoders' last write takes the queue from 16 to 24 micro-ops, and a
  // cached block of 12 must wait until rename takes a group, although 16 and 12 would fit.
  task automatic hit_behind_decode_full();
    block_t x;
    block_t y;
    block_t y_copy;
    block_t p;
    longint pop_cycle;
    bit popped_early;
    y = plain_block(fresh_pair(), 12);
    decode_block(y);
    drain();
    expect_line("cached block of 12", y.start, 11, 1'b1);
    rename_hold = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    for (int n = 0; n < 2; n++) begin
      p = plain_block(fresh_pair(), 8);
      decode_block(p);
    end
    repeat (8) @(posedge clk);
    #1;
    if (dut.queue_count != 16) fail_check($sformatf("queue holds %0d micro-ops, want 16", dut.queue_count));
    x = plain_block(fresh_pair(), 8);
    hit_behind(x, y, y_copy);
    popped_early = 1'b0;
    repeat (12) begin
      if (uc_pop) popped_early = 1'b1;
      @(posedge clk);
      #1;
    end
    if (popped_early) fail_check("cached block written with no room for it behind the decoders' write");
    rename_hold = 1'b0;
    await_pop("block of 12 after rename resumed", pop_cycle);
    drain();
  endtask

  initial begin
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    empty_filled();
    $display("empty block filled and delivered: %0d fills, %0d hits", fills, hits);

    empty_spoiled(NONE, 0);
    empty_spoiled(FAULT, 0);
    empty_spoiled(CTRL_CLEAR, 0);
    for (int d = 0; d < 3; d++) begin
      empty_spoiled(FENCE, d);
      empty_spoiled(NAMED, d);
      empty_spoiled(DISCARDED, d);
    end
    for (int g = 0; g < 8; g++) begin
      empty_after(g, 1'b0);
      empty_after(g, 1'b1);
    end
    if (empty_waits == 0) fail_check("no empty block waited for the write port");

    for (int d = 0; d < 4; d++) begin
      backend_after(STRADDLE_MISPREDICT, d);
      backend_after(OWN_MISPREDICT, d);
      backend_after(REPLAY_FIRST, d);
      backend_after(OLDER_MISPREDICT, d);
    end
    if (discards_before_write == 0) fail_check("no backend redirect discarded a block before its fill");

    hit_behind_decode();
    hit_behind_decode_full();

    // an invalidate clears the empty lines with the rest
    uc_inv_all = 1'b1;
    @(posedge clk);
    #1 uc_inv_all = 1'b0;
    expect_line("empty block after an invalidate", 48'h10_0020, 0, 1'b0);

    $display("tb_uopc_p: %0d micro-ops renamed, %0d fills, %0d blocks from the micro-op cache",
             renamed, fills, hits);
    $display("tb_uopc_p: %0d cycles of an empty block waiting for the write port, %0d backend discards before a fill",
             empty_waits, discards_before_write);
    if (errors == 0) $display("PASS tb_uopc_p");
    else $display("FAIL tb_uopc_p: %0d errors", errors);
    $finish;
  end

endmodule

module uopc_p_bind;
  bind hf_uopc hf_uopc_checker u_uopc_checker (.*);
  bind hf_uopc_queue hf_uopc_queue_checker u_queue_checker (.*);
endmodule
