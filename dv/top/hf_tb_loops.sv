`include "hf_defs.vh"

class hf_tb_loops extends hf_tb_directed;

  localparam bit [63:0] Head = 64'h8000_0000;
  localparam int WindowBytes = `HF_WIN_BYTES;

  // Every loop exits into 1 KiB of addi, so fetch past the end of the trace meets no backward
  // transfer that could capture a body of its own.
  function void trailer(bit [63:0] va);
    void'(pad(va, 512, CAddiA1));
  endfunction

  // trace entry at which the measured part of a two-part program starts, written beside it
  int phase_start;

  function bit write_phase(string dir, string name);
    int fd;
    if (!write(dir, name)) return 0;
    fd = $fopen({dir, "/", name, ".phase"}, "w");
    $fwrite(fd, "%0d\n", phase_start);
    $fclose(fd);
    return 1;
  endfunction

  // A loop of four micro-ops and an indirect jump on, whose capture replaces any body left by a
  // wrong path. Before the measured part it runs 16 times, and that part starts at its ninth
  // iteration, after the capture and far enough ahead of the next one.
  localparam bit [63:0] Settle = Head + 64'h300;

  function void place_settle();
    void'(pad(Settle, 3, CAddiA2));
    cbranch(Settle + 6, Settle, 1);
    place(Settle + 8, CJrA5);
  endfunction

  function void walk_settle(int iterations = 16);
    for (int i = 0; i < iterations; i++) begin
      if (iterations == 16 && i == 8) phase_start = pcs.size();
      walk(Settle, Settle + 6);
    end
    walk(Settle + 8, Settle + 8);
  endfunction

  function void call(bit [63:0] va, bit [63:0] target);
    place(va, hf_tb_refdec::enc_j(21'(target - va), 5'd1));
  endfunction

  // The body holds two calls, each to a leaf with its own return, and a back edge in the window
  // after the first: six blocks and 13 micro-ops an iteration.
  function bit gen_call(string dir, int rounds);
    bit [63:0] leaf1 = Head + 64'h200;
    bit [63:0] leaf2 = Head + 64'h240;
    clear();
    void'(pad(Head, 2, CAddiA0));
    call(Head + 4, leaf1);
    place(Head + 8, CAddiA1);
    call(Head + 10, leaf2);
    void'(pad(Head + 14, 2, CAddiA2));
    cbranch(Head + 18, Head, 1);
    trailer(Head + 20);
    void'(pad(leaf1, 2, CAddiA0));
    place(leaf1 + 4, CRet);
    place(leaf2, CAddiA1);
    place(leaf2 + 2, CRet);
    for (int r = 0; r < rounds; r++) begin
      walk(Head, Head + 4);
      walk(leaf1, leaf1 + 4);
      walk(Head + 8, Head + 10);
      walk(leaf2, leaf2 + 2);
      walk(Head + 14, Head + 18);
    end
    walk(Head + 20, Head + 26);
    return write(dir, "lb_call");
  endfunction

  // A window of addi and a second window whose forward branch skips two of its instructions in
  // every period-th iteration, so that block leaves the captured body's shape there.
  function bit gen_mismatch(string dir, int rounds, int period);
    bit [63:0] second = Head + WindowBytes;
    clear();
    void'(pad(Head, WindowBytes / 2, CAddiA0));
    place(second, CAddiA1);
    cbranch(second + 2, second + 8, 0);
    void'(pad(second + 4, 3, CAddiA2));
    cbranch(second + 10, Head, 1);
    trailer(second + 12);
    for (int r = 0; r < rounds; r++) begin
      walk(Head, second + 2);
      if (r % period == period - 1) walk(second + 8, second + 10);
      else walk(second + 4, second + 10);
    end
    walk(second + 12, second + 18);
    return write(dir, "lb_mismatch");
  endfunction

  // a body of uops compressed instructions in full windows, the last a jump back to the head
  function bit gen_straight(string dir, string name, int uops, int rounds);
    clear();
    void'(pad(Head, uops - 1, CAddiA0));
    cj(Head + 2 * (uops - 1), Head);
    trailer(Head + 2 * uops);
    for (int r = 0; r < rounds; r++) walk(Head, Head + 2 * (uops - 1));
    return write(dir, name);
  endfunction

  // blocks windows, each an addi and a jump to the next window, the last jump back to the head
  function bit gen_chain(string dir, string name, int blocks, int rounds);
    bit [63:0] last = Head + WindowBytes * (blocks - 1);
    clear();
    for (int b = 0; b < blocks; b++) begin
      bit [63:0] start = Head + WindowBytes * b;
      place(start, CAddiA0);
      if (b + 1 < blocks) cj(start + 2, start + WindowBytes);
    end
    cj(last + 2, Head);
    trailer(last + 4);
    for (int r = 0; r < rounds; r++)
      for (int b = 0; b < blocks; b++) walk(Head + WindowBytes * b, Head + WindowBytes * b + 2);
    return write(dir, name);
  endfunction

  // Four windows looped by a jal, with a 32-bit addi across each of the first three window ends
  // of this build, so the body holds blocks that start one parcel in and records that dangle.
  function bit gen_straddle(string dir, int rounds);
    bit [63:0] pc = Head;
    bit [63:0] jump;
    clear();
    for (int w = 0; w < 4; w++) begin
      bit [63:0] last = Head + WindowBytes * w + WindowBytes - 2;
      if (w == 3) last -= 2;
      pc = pad(pc, int'((last - pc) / 2), CAddiA0);
      if (w == 3) begin
        jal(pc, Head);
        jump = pc;
      end else place(pc, AddiA3);
      pc += 4;
    end
    trailer(pc);
    for (int r = 0; r < rounds; r++) walk(Head, jump);
    return write(dir, "lb_straddle");
  endfunction

  // A loop of 12 micro-ops in two windows. Each of the rounds enters it with the branch at the
  // head taken, so the first block differs from the body, runs two iterations and leaves through
  // the tail not taken into 56 addi and an indirect jump back. A capture started at the first tail
  // runs on past the second into the addi. The same loop then runs 300 iterations.
  function bit gen_exit_overflow(string dir, int rounds);
    bit [63:0] tail = Head + 22;
    bit [63:0] exit_jump = Head + 24 + 2 * 56;
    bit [63:0] after = Head + 64'h400;
    clear();
    cbranch(Head, Head + 4, 1);
    void'(pad(Head + 2, 10, CAddiA0));
    cbranch(tail, Head, 1);
    void'(pad(tail + 2, 56, CAddiA1));
    place(exit_jump, CJrA4);
    place_settle();
    trailer(after);
    for (int r = 0; r <= rounds; r++) begin
      bit last = r == rounds;
      if (last) walk_settle();
      walk(Head, Head);
      walk(Head + 4, tail);
      for (int i = 1; i < (last ? 300 : 2); i++) walk(Head, tail);
      walk(tail + 2, exit_jump);
    end
    walk(after, after + 6);
    return write_phase(dir, "lb_exit_overflow");
  endfunction

  // A loop of three windows and 19 micro-ops whose exit branch is its second or third
  // instruction. Each round runs two iterations, and the second leaves through the exit into
  // code that ends in an indirect jump. The jump goes to the next round in even rounds and to 60
  // addi and a jump back in odd ones, so it is always mispredicted, and the capture started at
  // the tail of the first iteration appends the code at the predicted target as its wrong path
  // until the mispredict. A branch before the exit and one after it skip addi at random, so the
  // capture holds four to seven micro-ops when its wrong path starts. Until 40 rounds before the
  // end, a round starts with two iterations of a 50 micro-op loop whose capture overflows, so
  // that the overflow tail is another one again and the next round can capture. The last 40
  // rounds start with four iterations of the short loop instead, so that no body left by a wrong
  // path supplies the first iteration and every round starts a capture. The loop then runs 300
  // iterations.
  function bit gen_wrong_path_overflow(string dir, int rounds);
    bit [63:0] exit_branch = Head + 4;
    bit [63:0] second = Head + WindowBytes;
    bit [63:0] third = Head + 2 * WindowBytes;
    bit [63:0] tail = third + 4;
    bit [63:0] leave = Head + 64'h40;
    bit [63:0] jump = leave + 6;
    bit [63:0] far = Head + 64'h100;
    bit [63:0] back = far + 2 * 60;
    bit [63:0] decoy = Head + 64'h200;
    bit [63:0] decoy_tail = decoy + 2 * 49;
    bit [63:0] after = Head + 64'h400;
    bit [31:0] seed = 32'h1234_5678;
    clear();
    cbranch(Head, exit_branch, 1);
    place(Head + 2, CAddiA0);
    cbranch(exit_branch, leave, 0);
    void'(pad(exit_branch + 2, 5, CAddiA0));
    void'(pad(second, 8, CAddiA1));
    void'(pad(third, 2, CAddiA2));
    cbranch(tail, Head, 1);
    cbranch(leave, jump, 1);
    void'(pad(leave + 2, 2, CAddiA0));
    place(jump, CJrA4);
    void'(pad(far, 60, CAddiA1));
    place(back, CJrA5);
    void'(pad(decoy, 49, CAddiA2));
    cbranch(decoy_tail, decoy, 1);
    place(decoy_tail + 2, CJrA4);
    place_settle();
    trailer(after);
    for (int r = 0; r <= rounds; r++) begin
      bit last = r == rounds;
      if (last) walk_settle();
      if (r < rounds - 40) begin
        walk(decoy, decoy_tail);
        walk(decoy, decoy_tail + 2);
      end else if (!last) walk_settle(4);
      for (int i = 0; i < (last ? 300 : 1); i++) walk(Head, tail);

      // last iteration, skipping addi at random
      seed = seed * 32'd1103515245 + 32'd12345;
      if (seed[16] && !last) begin
        walk(Head, Head);
        walk(exit_branch, exit_branch);
      end else walk(Head, exit_branch);
      if (seed[17] && !last) begin
        walk(leave, leave);
        walk(jump, jump);
      end else walk(leave, jump);
      if (r % 2 == 1 && !last) walk(far, back);
    end
    walk(after, after + 6);
    return write_phase(dir, "lb_wrong_path_overflow");
  endfunction

  // the trace cut to its first count instructions
  function void cut(int count);
    while (pcs.size() > count) begin
      void'(pcs.pop_back());
      void'(insns.pop_back());
    end
  endfunction

  // An inner loop whose 32-bit back edge, a bne at 0x2e, starts at the last parcel of its 16-byte
  // window and runs 16 times, in a middle loop of 8 closed by a bne at 0x3c, in an outer loop
  // closed by a jal at 0x4e.
  function bit gen_edge_straddle(string dir, int count);
    clear();
    place_parcels(Head, '{
        16'h3229, 16'h51b5, 16'hda14, 16'h2653, 16'hc01a, 16'h9e03, 16'hf6b2, 16'h7299,
        16'h45c3, 16'h20c4, 16'h54a6, 16'h22c3, 16'hfa4e, 16'hbda7, 16'hc756, 16'h9a53,
        16'he206, 16'hc993, 16'hc8f3, 16'h4203, 16'h0e81, 16'h2223, 16'hc6a6, 16'h91e3,
        16'hfe62, 16'h8073, 16'h1353, 16'h0843, 16'hf016, 16'h3d8c, 16'h92e3, 16'hfc83,
        16'h8e13, 16'h9254, 16'h2a13, 16'h4261, 16'h3273, 16'h98f9, 16'h0eee, 16'hf06f,
        16'hfb3f});
    while (pcs.size() < count) begin
      for (int m = 0; m < 8; m++) begin
        walk(Head, Head + 'h0e);
        for (int i = 0; i < 16; i++) walk(Head + 'h10, Head + 'h2e);
        walk(Head + 'h32, Head + 'h3c);
      end
      walk(Head + 'h40, Head + 'h4e);
    end
    cut(count);
    return write(dir, "lb_edge_straddle");
  endfunction

  // A loop of three blocks: six instructions with a forward beq at 0x0c that is never taken, five
  // to the last parcel of the next window, and the back-edge bne at 0x20, 200 iterations. A jal at
  // 0x24 then goes to 0x30 and a jal at 0x3c back to the head.
  function bit gen_stale_body(string dir, int count);
    clear();
    place_parcels(Head, '{
        16'h8f23, 16'hc793, 16'h01aa, 16'h98ce, 16'h12a2, 16'h7dda, 16'h8e63, 16'h00a4,
        16'h150a, 16'h6683, 16'h61c5, 16'ha797, 16'h92ec, 16'hb9b4, 16'h27d3, 16'hc20e,
        16'h90e3, 16'hfe62, 16'h006f, 16'h00c0, 16'h2bd1, 16'h694a, 16'hb9a7, 16'hd6bc,
        16'h90d5, 16'h4e9a, 16'h71b7, 16'hec73, 16'ha747, 16'h4a11, 16'hf06f, 16'hfc5f});
    while (pcs.size() < count) begin
      for (int i = 0; i < 200; i++) walk(Head, Head + 'h20);
      walk(Head + 'h24, Head + 'h24);
      walk(Head + 'h30, Head + 'h3c);
    end
    cut(count);
    return write(dir, "lb_stale_body");
  endfunction

endclass
