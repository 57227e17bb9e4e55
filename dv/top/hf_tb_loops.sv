`include "hf_defs.vh"

class hf_tb_loops extends hf_tb_directed;

  localparam bit [63:0] Head = 64'h8000_0000;
  localparam int WindowBytes = `HF_WIN_BYTES;

  // Every loop exits into 1 KiB of addi, so fetch past the end of the trace meets no backward
  // transfer that could capture a body of its own.
  function void trailer(bit [63:0] va);
    void'(pad(va, 512, CAddiA1));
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

endclass
