`include "hf_defs.vh"

// synthetic programs for the micro-op cache cases: code is placed by virtual address, the trace is
// walked by hand, and pages outside the program window are backed through alias pages
class hf_tb_directed;

  // backing pages, Bare mode only: a BTB alias of page 0x80000 and a micro-op cache partial-tag
  // alias of it
  localparam bit [31:0] BtbAliasPage = 32'h0008_8008;
  localparam bit [31:0] BtbAliasBacking = 32'h0008_0008;
  localparam bit [31:0] UcAliasPage = 32'h000c_0000;
  localparam bit [31:0] UcAliasBacking = 32'h0008_0010;

  localparam bit [15:0] CAddiA0 = 16'h0505;
  localparam bit [15:0] CAddiA1 = 16'h0585;
  localparam bit [15:0] CAddiA2 = 16'h0605;
  localparam bit [31:0] AddiA3 = 32'h0016_8693;
  localparam bit [15:0] CJrA4 = 16'h8702;
  localparam bit [15:0] CJrA5 = 16'h8782;
  localparam bit [15:0] CRet = 16'h8082;
  localparam bit [31:0] JrT2 = 32'h0003_8067;

  hf_tb_refdec refdec;
  bit [31:0] code[bit [63:0]];
  bit [63:0] pcs[$];
  bit [31:0] insns[$];
  bit ok;

  function new();
    refdec = new();
  endfunction

  static function void map_aliases();
    hf_tb_pkg::alias_page[BtbAliasPage] = BtbAliasBacking;
    hf_tb_pkg::alias_page[UcAliasPage] = UcAliasBacking;
  endfunction

  static function bit [63:0] backing(bit [63:0] va);
    if (va[43:12] == BtbAliasPage) return {BtbAliasBacking, va[11:0]};
    if (va[43:12] == UcAliasPage) return {UcAliasBacking, va[11:0]};
    return va;
  endfunction

  // compressed encoders
  static function bit [15:0] enc_cj(bit [11:0] off);
    return {3'b101, off[11], off[4], off[9:8], off[10], off[6], off[7], off[3:1], off[5], 2'b01};
  endfunction

  static function bit [15:0] enc_cb(bit taken_if_nonzero, bit [8:0] off, bit [2:0] rs1p);
    return {2'b11, taken_if_nonzero, off[8], off[4:3], rs1p, off[7:6], off[2:1], off[5], 2'b01};
  endfunction

  function void clear();
    code.delete();
    pcs.delete();
    insns.delete();
    ok = 1;
  endfunction

  function void place(bit [63:0] va, bit [31:0] insn);
    code[va] = insn;
  endfunction

  // n compressed instructions from va; returns the address after them
  function bit [63:0] pad(bit [63:0] va, int n, bit [15:0] insn);
    for (int k = 0; k < n; k++) place(va + 2 * k, 32'(insn));
    return va + 2 * n;
  endfunction

  function void cj(bit [63:0] va, bit [63:0] target);
    place(va, 32'(enc_cj(12'(target - va))));
  endfunction

  function void jal(bit [63:0] va, bit [63:0] target);
    place(va, hf_tb_refdec::enc_j(21'(target - va), 5'd0));
  endfunction

  // c.bnez s0 or c.beqz s0
  function void cbranch(bit [63:0] va, bit [63:0] target, bit nonzero);
    place(va, 32'(enc_cb(nonzero, 9'(target - va), 3'd0)));
  endfunction

  // sequential trace entries from va up to and including the instruction at last
  function void walk(bit [63:0] va, bit [63:0] last);
    while (va <= last) begin
      if (!code.exists(va)) begin
        $display("ERROR directed program: no instruction at %h", va);
        ok = 0;
        return;
      end
      pcs.push_back(va);
      insns.push_back(code[va]);
      va += hf_tb_refdec::insn_bytes(code[va]);
    end
  endfunction

  // every step of the trace is the fall-through or the encoded target
  function bit check();
    for (int i = 0; i + 1 < pcs.size(); i++) begin
      bit [`HF_UOP_W-1:0] u;
      bit [2:0] cfi;
      bit [63:0] next;
      bit [63:0] target;
      u = refdec.decode(pcs[i], insns[i]);
      cfi = u[`HF_UOP_CFI_LSB+:`HF_CFI_W];
      next = pcs[i] + hf_tb_refdec::insn_bytes(insns[i]);
      target = pcs[i] + 64'(signed'(u[`HF_UOP_IMM_LSB+:`HF_UOP_IMM_W]));
      if (cfi == `HF_CFI_NONE && pcs[i+1] != next ||
          (cfi == `HF_CFI_JAL || cfi == `HF_CFI_CALL) && pcs[i+1] != target ||
          cfi == `HF_CFI_BR && pcs[i+1] != next && pcs[i+1] != target ||
          cfi != `HF_CFI_NONE && cfi != `HF_CFI_JAL && cfi != `HF_CFI_CALL && cfi != `HF_CFI_BR &&
          cfi != `HF_CFI_JALR && cfi != `HF_CFI_RET) begin
        $display("ERROR directed program: step %0d from %h (%h) to %h", i, pcs[i], insns[i],
                 pcs[i+1]);
        return 0;
      end
    end
    return ok;
  endfunction

  function bit write(string dir, string name);
    int fd;
    bit [127:0] words[int unsigned];
    int unsigned last;
    if (!check()) return 0;
    last = 0;
    foreach (code[va]) begin
      bit [63:0] pa;
      int bytes;
      bytes = hf_tb_refdec::insn_bytes(code[va]);
      for (int k = 0; k < bytes; k++) begin
        int unsigned word;
        pa = backing(va + k) - hf_tb_pkg::PROG_BASE;
        word = int'(pa >> 4);
        if (pa >= 64'(hf_tb_pkg::MEM_WORDS) * 16) begin
          $display("ERROR directed program %s: %h is outside the memory model", name, va + k);
          return 0;
        end
        if (!words.exists(word)) words[word] = '0;
        words[word][8*pa[3:0]+:8] = code[va][8*k+:8];
        if (word > last) last = word;
      end
    end
    fd = $fopen({dir, "/", name, ".mem"}, "w");
    for (int unsigned w = 0; w <= last; w++) $fwrite(fd, "%032h\n", words.exists(w) ? words[w] : '0);
    $fclose(fd);
    fd = $fopen({dir, "/", name, ".trace"}, "w");
    foreach (pcs[i]) $fwrite(fd, "%016h %08h\n", pcs[i], insns[i]);
    $fclose(fd);
    $display("directed program %s: %0d instructions", name, pcs.size());
    return 1;
  endfunction

  // parcels from va, one instruction per 16-bit parcel or pair of parcels by the length bits
  function void place_parcels(bit [63:0] va, bit [15:0] parcels[$]);
    int k = 0;
    while (k < parcels.size()) begin
      if (parcels[k][1:0] == 2'b11) begin
        place(va + 2 * k, {parcels[k+1], parcels[k]});
        k += 2;
      end else begin
        place(va + 2 * k, 32'(parcels[k]));
        k++;
      end
    end
  endfunction

  // Windows 0x80 apart, each fifteen compressed addi and a jal at parcel 15 to the next window,
  // so the block after each jal holds no micro-op. With a plain block the last window jumps to a
  // window of seven addi and a c.j back to the first, and window 2 ends with a 32-bit addi across
  // the window end and a c.j after it instead of the jal. Without it the last jal goes to the
  // first window.
  function bit gen_straddle_jal(string dir, string name, int windows, bit plain, int rounds);
    bit [63:0] base = 64'h8000_0000;
    bit [63:0] tail = base + 64'h80 * windows;
    clear();
    for (int w = 0; w < windows; w++) begin
      bit [63:0] start = base + 64'h80 * w;
      bit [63:0] next = w + 1 < windows ? start + 64'h80 : plain ? tail : base;
      void'(pad(start, 15, CAddiA0));
      if (plain && w == 2) begin
        place(start + 30, AddiA3);
        cj(start + 34, next);
      end else jal(start + 30, next);
    end
    if (plain) begin
      void'(pad(tail, 7, CAddiA1));
      cj(tail + 14, base);
    end
    for (int r = 0; r < rounds; r++) begin
      for (int w = 0; w < windows; w++) begin
        bit [63:0] start = base + 64'h80 * w;
        walk(start, plain && w == 2 ? start + 34 : start + 30);
      end
      if (plain) walk(tail, tail + 14);
    end
    return write(dir, name);
  endfunction

  // chain blocks of 14 addi and a c.j, the last a jal to the turn, whose bne goes back to the
  // chain once before the jal to head
  function void ring_body(bit [63:0] chain[$], bit [63:0] turn, bit [63:0] head);
    foreach (chain[k]) begin
      void'(pad(chain[k], 14, CAddiA1));
      if (k + 1 < chain.size()) cj(chain[k] + 28, chain[k+1]);
      else jal(chain[k] + 28, turn);
    end
    place(turn, hf_tb_refdec::enc_b(13'(chain[0] - turn), 5'd0, 5'd8, 3'b001));
    jal(turn + 4, head);
  endfunction

  function void walk_ring(bit [63:0] chain[$], bit [63:0] turn);
    for (int pass = 0; pass < 2; pass++) begin
      foreach (chain[k]) walk(chain[k], chain[k] + 28);
      walk(turn, pass == 0 ? turn : turn + 4);
    end
  endfunction

  // A window of addi that ends with a jal at parcel 15 leads into a chain of 48 windows in the
  // micro-op cache sets 2 and 3, two to a line and 24 to a set, run twice through a branch in
  // set 2, then back. Each chain window holds 15 micro-ops, so a set keeps three of them and no
  // chain block is delivered from the micro-op cache, and the micro-BTB holds every block, so no
  // F2 override discards one.
  function bit gen_straddle_ring(string dir, int rounds);
    bit [63:0] head = 64'h8000_0000;
    bit [63:0] turn = 64'h8000_f840;
    bit [63:0] chain[$];
    clear();
    for (int k = 0; k < 48; k++) chain.push_back(64'h8001_0040 + 64'h400 * (k / 2) + 64'h20 * (k % 2));
    void'(pad(head, 15, CAddiA0));
    jal(head + 30, chain[0]);
    ring_body(chain, turn, head);
    for (int r = 0; r < rounds; r++) begin
      walk(head, head + 30);
      walk_ring(chain, turn);
    end
    return write(dir, "straddle_ring");
  endfunction

  // As straddle_ring, with the head window ending in a bne at parcel 15 that is never taken,
  // so the block after the straddle holds thirteen addi and a jal to the chain. That
  // block, the chain and the turn lie in micro-op cache sets 1 and 2, so none of them hits
  // and the block after the straddle goes through the icache behind the head's line.
  function bit gen_straddle_fall_ring(string dir, int rounds);
    bit [63:0] head = 64'h8000_0000;
    bit [63:0] next = head + 64'h20;
    bit [63:0] turn = 64'h8000_f820;
    bit [63:0] chain[$];
    clear();
    for (int k = 0; k < 48; k++) chain.push_back(64'h8001_0020 + 64'h400 * (k / 2) + 64'h20 * (k % 2));
    void'(pad(head, 15, CAddiA0));
    place(head + 30, hf_tb_refdec::enc_b(13'(head - (head + 30)), 5'd10, 5'd10, 3'b001));
    void'(pad(next + 2, 13, CAddiA1));
    jal(next + 28, chain[0]);
    ring_body(chain, turn, head);
    for (int r = 0; r < rounds; r++) begin
      walk(head, head + 30);
      walk(next + 2, next + 28);
      walk_ring(chain, turn);
    end
    return write(dir, "straddle_fall_ring");
  endfunction

  // Loop A of four blocks, whose third ends with a jal across its window end, and loop B of five
  // blocks with a call, entered in turn from a dispatch at 0x8000_0000. The parcels place the
  // jal at the last parcel of a 16-byte window.
  function bit gen_lb_stale_straddle(string dir, int rounds, int trips_a, int trips_b);
    clear();
    place_parcels(64'h8000_0000, '{16'h006f, 16'h0461, 16'h006f, 16'h33e1, 16'hf06f, 16'hff9f});
    place_parcels(64'h8001_0046, '{16'h881b, 16'hf307, 16'h39d3, 16'h5a02, 16'h2f9e, 16'h006f,
                                   16'h0340});
    place_parcels(64'h8001_0084, '{16'h7d53, 16'hc216, 16'hada3, 16'h2e46, 16'hc750, 16'h006f,
                                   16'h0380});
    place_parcels(64'h8001_00c6, '{16'h0bda, 16'h8c53, 16'hf208, 16'h2a22, 16'h006f, 16'h0320});
    place_parcels(64'h8001_0100, '{16'h4aad, 16'h3093, 16'h4008, 16'h6a73, 16'hd997, 16'h9ee3,
                                   16'hf241, 16'hf06f, 16'hef7e});
    place_parcels(64'h8001_0342, '{16'h0e8d, 16'hbc13, 16'hf5c3, 16'h7ede, 16'h006f, 16'h0360});
    place_parcels(64'h8001_0380, '{16'h6a8e, 16'h50a4, 16'h1bc3, 16'hc8c6, 16'h00ef, 16'h0780,
                                   16'h006f, 16'h0380});
    place_parcels(64'h8001_03c4, '{16'h1b47, 16'hdbef, 16'h06d3, 16'hc205, 16'hc524, 16'h9ae3,
                                   16'hf641, 16'hf06f, 16'hc37e});
    place_parcels(64'h8001_0400, '{16'h8817, 16'h00d7, 16'h8082});
    for (int r = 0; r < rounds; r++) begin
      walk(64'h8000_0000, 64'h8000_0000);
      for (int t = 0; t < trips_a; t++) begin
        walk(64'h8001_0046, 64'h8001_0050);
        walk(64'h8001_0084, 64'h8001_008e);
        walk(64'h8001_00c6, 64'h8001_00ce);
        walk(64'h8001_0100, 64'h8001_010a);
      end
      walk(64'h8001_010e, 64'h8001_010e);
      walk(64'h8000_0004, 64'h8000_0004);
      for (int t = 0; t < trips_b; t++) begin
        walk(64'h8001_0342, 64'h8001_034a);
        walk(64'h8001_0380, 64'h8001_0388);
        walk(64'h8001_0400, 64'h8001_0404);
        walk(64'h8001_038c, 64'h8001_038c);
        walk(64'h8001_03c4, 64'h8001_03ce);
      end
      walk(64'h8001_03d2, 64'h8001_03d2);
      walk(64'h8000_0008, 64'h8000_0008);
    end
    return write(dir, "lb_stale_straddle");
  endfunction

  // twelve 32-bit addi from a window start, a bne back to the start and a jal back after it
  function bit gen_loop_two_window(string dir, int rounds, int trips);
    bit [63:0] head = 64'h8000_0000;
    clear();
    for (int k = 0; k < 12; k++) place(head + 4 * k, AddiA3);
    place(head + 48, hf_tb_refdec::enc_b(13'(-48), 5'd0, 5'd8, 3'b001));
    jal(head + 52, head);
    for (int r = 0; r < rounds; r++) begin
      for (int t = 0; t < trips; t++) walk(head, head + 48);
      walk(head + 52, head + 52);
    end
    return write(dir, "loop_two_window");
  endfunction

  // A loop over three windows of 13, 14 and 2 micro-ops closed by a c.bnez, then four
  // instructions and a jal back to the top
  function bit gen_loop_three_window(string dir, int rounds, int trips);
    bit [63:0] head = 64'h8000_0000;
    clear();
    place_parcels(head, '{16'h2a44, 16'hbff3, 16'h914e, 16'h485a, 16'h87f6, 16'h7241, 16'hf49c,
                          16'h5fc1, 16'hfc42, 16'he320, 16'hb20c, 16'h08cc, 16'hb02f, 16'h197e,
                          16'h4e17, 16'ha65e, 16'hd474, 16'hbd5a, 16'h0095, 16'h97c1, 16'h4c0c,
                          16'h97d3, 16'h2191, 16'hc0b4, 16'h490a, 16'h878d, 16'h7e5c, 16'h1356,
                          16'had73, 16'h8991, 16'h829d, 16'hff9a, 16'hc85e, 16'hffdd, 16'hb5c3,
                          16'h50de, 16'hee17, 16'h049e, 16'h2290, 16'hf06f, 16'hfb3f});
    for (int r = 0; r < rounds; r++) begin
      for (int t = 0; t < trips; t++) walk(head, head + 64'h42);
      walk(head + 64'h44, head + 64'h4e);
    end
    return write(dir, "loop_three_window");
  endfunction

  // A loop of insns instructions closed by a c.bnez, in which every 32-byte window ends with a
  // 32-bit addi at parcel 15 across the window end. The instructions before it are compressed or
  // 32-bit addi in a fixed pseudo-random order.
  function bit gen_straddle_windows(string dir, string name, int insns, int trips);
    bit [63:0] head = 64'h8000_0000;
    bit [63:0] va = head;
    bit [31:0] state = 32'h1d87_2b41;
    clear();
    for (int n = 0; n < insns - 1; n++) begin
      int parcel = int'(va[4:1]);
      state = state * 1103515245 + 12345;
      if (parcel == 15 || parcel < 14 && state[16]) begin
        place(va, AddiA3);
        va += 4;
      end else begin
        place(va, 32'(state[17] ? CAddiA0 : CAddiA1));
        va += 2;
      end
    end
    cbranch(va, head, 1);
    for (int t = 0; t < trips; t++) walk(head, va);
    return write(dir, name);
  endfunction

  // Straight-line windows as in straddle_windows over the given number of bytes, run once, so
  // that every line is refilled while fetch runs through it. A jal back to the start closes the
  // code and is never reached.
  function bit gen_refill_windows(string dir, string name, int bytes);
    bit [63:0] head = 64'h8000_0000;
    bit [63:0] va = head;
    bit [31:0] state = 32'h5a3c_96e1;
    clear();
    while (va < head + 64'(bytes)) begin
      int parcel = int'(va[4:1]);
      state = state * 1103515245 + 12345;
      if (parcel == 15 || parcel < 14 && state[16]) begin
        place(va, AddiA3);
        va += 4;
      end else begin
        place(va, 32'(state[17] ? CAddiA0 : CAddiA1));
        va += 2;
      end
    end
    walk(head, va - 2);
    jal(va, head);
    return write(dir, name);
  endfunction

  // A1 and A2 end in a taken indirect jump. A1' and A2' share their BTB set and tag but not their
  // micro-BTB tag, and hold no control transfer where the jump is: in A1' a compressed addi ends
  // at that parcel, in A2' a 32-bit addi covers it. The aliases are too far for a direct jump.
  function bit gen_bogus_exit(string dir, int rounds);
    bit [63:0] a1 = 64'h8000_0040;
    bit [63:0] a2 = 64'h8000_0080;
    bit [63:0] a1_alias = a1 ^ 64'h0800_8000;
    bit [63:0] a2_alias = a2 ^ 64'h0800_8000;
    bit [63:0] va;
    clear();
    void'(pad(a1, 3, CAddiA0));
    place(a1 + 6, CJrA5);
    void'(pad(a1_alias, 16, CAddiA1));
    place(a1_alias + 32, CJrA4);
    void'(pad(a2, 5, CAddiA0));
    place(a2 + 10, CJrA5);
    va = pad(a2_alias, 5, CAddiA2);
    place(va, AddiA3);
    void'(pad(va + 4, 9, CAddiA2));
    place(a2_alias + 32, CJrA4);
    for (int r = 0; r < rounds; r++) begin
      walk(a1, a1 + 6);
      walk(a1_alias, a1_alias + 32);
      walk(a2, a2 + 10);
      walk(a2_alias, a2_alias + 32);
    end
    return write(dir, "uc_bogus_exit");
  endfunction

  // 32-bit jumps through windows, the last one to back
  function void place_chain(bit [63:0] windows[$], bit [63:0] back);
    foreach (windows[k]) jal(windows[k], k + 1 < windows.size() ? windows[k+1] : back);
  endfunction

  function void walk_chain(bit [63:0] windows[$]);
    foreach (windows[k]) walk(windows[k], windows[k]);
  endfunction

  // eight windows at a stride of 1 KiB from base, all in the micro-op cache set of base
  function void set_windows(bit [63:0] base, int first, ref bit [63:0] windows[$]);
    for (int k = first; k < first + 8; k++) windows.push_back(base + 64'h400 * k);
  endfunction

  // An inner loop of a filler and a c.bnez, with the c.bnez of the outer loop right after it. The
  // block that leaves the inner loop starts at its filler and takes the outer back edge, with the
  // inner back edge in slot 0, not taken, ending one parcel before the exit.
  function bit gen_exit_pair(string dir, int passes, int trips);
    bit [63:0] outer = 64'h8000_0000;
    bit [63:0] inner = outer + 2;
    clear();
    place(outer, 32'(CAddiA0));
    place(inner, 32'(CAddiA1));
    cbranch(inner + 2, inner, 1);
    cbranch(inner + 4, outer, 1);
    for (int p = 0; p < passes; p++) begin
      walk(outer, inner + 2);
      for (int t = 1; t < trips; t++) walk(inner, inner + 2);
      walk(inner, inner + 4);
    end
    return write(dir, "exit_pair");
  endfunction

  // A loop window with its back edge at parcel 10 and five instructions after it runs for a fixed
  // trip count. Every second round a thrash of its micro-op cache set drops the cached blocks, so
  // the short block is cached again before the exit iteration asks for the long one.
  function bit gen_loop_exit(string dir, int rounds, int trips);
    bit [63:0] loop = 64'h8000_0000;
    bit [63:0] tail = loop + 32;
    bit [63:0] thrash[$];
    clear();
    void'(pad(loop, 10, CAddiA0));
    cbranch(loop + 20, loop, 1);
    void'(pad(loop + 22, 5, CAddiA1));
    void'(pad(tail, 2, CAddiA2));
    set_windows(loop, 1, thrash);
    place(tail + 4, hf_tb_refdec::enc_b(13'(thrash[0] - (tail + 4)), 5'd0, 5'd8, 3'b000));
    cj(tail + 8, loop);
    place_chain(thrash, loop);
    for (int r = 0; r < rounds; r++) begin
      for (int t = 0; t < trips; t++) walk(loop, loop + 20);
      walk(loop + 22, tail + 4);
      if (r % 2 == 0) walk(tail + 8, tail + 8);
      else walk_chain(thrash);
    end
    return write(dir, "uc_loop_exit");
  endfunction

  // A loop head block holds a filler, the inner loop's backward branch and a jalr x0, 0(x7), whose
  // target (one of two) follows a random branch run before the inner loop, trips branches back in
  // the history. Each pass starts at the random branch and returns to it from either target.
  function bit gen_ind_loop(string dir, string name, int trips, int passes);
    bit [63:0] top = 64'h8000_0000;
    bit [63:0] head = top + 64;
    bit [63:0] jump = head + 4;
    bit [63:0] target[2];
    bit [31:0] lcg = 32'h1234_5678;
    clear();
    target[0] = top + 128;
    target[1] = top + 192;
    place(top, 32'(CAddiA0));
    cbranch(top + 2, top + 8, 1);
    void'(pad(top + 4, 2, CAddiA1));
    cj(top + 8, head);
    place(head, 32'(CAddiA2));
    cbranch(head + 2, head, 1);
    place(jump, hf_tb_refdec::enc_i(12'd0, 5'd7, 3'b000, 5'd0, 7'b1100111));
    cj(target[0], top);
    cj(target[1], top);
    for (int n = 0; n < passes; n++) begin
      bit taken;
      lcg = lcg * 32'd1103515245 + 32'd12345;
      taken = lcg[16];
      if (taken) begin
        walk(top, top + 2);
        walk(top + 8, top + 8);
      end else walk(top, top + 8);
      for (int t = 0; t < trips; t++) walk(head, head + 2);
      walk(jump, jump);
      walk(target[taken], target[taken]);
    end
    return write(dir, name);
  endfunction

  // Sixty windows chained by jumps, each with a compressed branch and a jump at positions that
  // differ from window to window, so FTQ entries are reused by blocks with other branch positions.
  function bit gen_ftq_reuse(string dir, int rounds);
    bit [63:0] base = 64'h8000_0000;
    int branch_at[60];
    int jump_at[60];
    clear();
    for (int w = 0; w < 60; w++) begin
      bit [63:0] start = base + 32 * w;
      branch_at[w] = (3 * w) % 11;
      jump_at[w] = branch_at[w] + 1 + w % 4;
      void'(pad(start, branch_at[w], CAddiA0));
      cbranch(start + 2 * branch_at[w], start + 32, 1);
      void'(pad(start + 2 * branch_at[w] + 2, jump_at[w] - branch_at[w] - 1, CAddiA1));
      cj(start + 2 * jump_at[w], w == 59 ? base : start + 32);
    end
    cj(base + 32 * 60, base);
    for (int r = 0; r < rounds; r++)
    for (int w = 0; w < 60; w++) begin
      bit [63:0] start = base + 32 * w;
      if ((r + w) % 7 == 3) begin
        walk(start, start + 2 * branch_at[w]);
        if (w == 59) walk(base + 32 * 60, base + 32 * 60);
      end else walk(start, start + 2 * jump_at[w]);
    end
    return write(dir, "uc_ftq_reuse");
  endfunction

  // A 32-bit addi at parcel 15 of window N (set 0) ends in window N+1 (set 1). Rounds thrash
  // neither set, set 0, set 1 or both, so the two blocks take the four combinations of micro-op
  // cache and icache paths. Every eighth round from round 31 also runs a straddle across a page
  // end, where the fault tests put their fault.
  function bit gen_straddle(string dir, int rounds);
    bit [63:0] n = 64'h8000_0000;
    bit [63:0] n1 = n + 32;
    bit [63:0] page_n = 64'h8000_5fe0;
    bit [63:0] page_n1 = 64'h8000_6000;
    bit [63:0] dispatch = 64'h8000_0100;
    bit [63:0] trampoline = dispatch + 64'h40;
    bit [63:0] set0[$];
    bit [63:0] set1[$];
    bit [63:0] both[$];
    bit [63:0] exit_jump;
    bit [63:0] va;
    clear();
    void'(pad(n, 15, CAddiA0));
    place(n + 30, AddiA3);
    exit_jump = pad(n1 + 2, 5, CAddiA1);
    cj(exit_jump, dispatch);

    // dispatch: four branches to trampolines, then back to N
    set_windows(n, 1, set0);
    set_windows(n1, 1, set1);
    set_windows(n, 9, both);
    set_windows(n1, 9, both);
    for (int k = 0; k < 4; k++)
      place(dispatch + 4 * k, hf_tb_refdec::enc_b(13'(trampoline + 4 * k - (dispatch + 4 * k)),
                                                   5'd0, 5'd8, 3'b000));
    cj(dispatch + 16, n);
    jal(trampoline, set0[0]);
    jal(trampoline + 4, set1[0]);
    jal(trampoline + 8, both[0]);
    jal(trampoline + 12, page_n);
    place_chain(set0, n);
    place_chain(set1, n);
    place_chain(both, n);
    void'(pad(page_n, 15, CAddiA2));
    place(page_n + 30, AddiA3);
    va = pad(page_n1 + 2, 3, CAddiA1);
    jal(va, n);

    for (int r = 0; r < rounds; r++) begin
      int mode = (r / 2 + r) % 4;
      walk(n, exit_jump);
      if (r % 8 == 7 && r >= 31) begin
        walk(dispatch, dispatch + 12);
        walk(trampoline + 12, trampoline + 12);
        walk(page_n, va);
      end else if (mode == 0) walk(dispatch, dispatch + 16);
      else begin
        walk(dispatch, dispatch + 4 * (mode - 1));
        walk(trampoline + 4 * (mode - 1), trampoline + 4 * (mode - 1));
        if (mode == 1) walk_chain(set0);
        else if (mode == 2) walk_chain(set1);
        else walk_chain(both);
      end
    end
    return write(dir, "uc_straddle");
  endfunction

  // Four contexts of one branch T that differ only in history bits 323 to 334, behind a loop of
  // 160 two-branch iterations, so they share the T1 to T7 entries of T. A pair of flipped bits nine
  // apart leaves the T8 row unchanged and changes the T8 tag, so each two contexts of opposite
  // outcome contend for one T8 row, and an allocation fails whenever the row holds a useful entry
  // of the other context.
  function bit gen_decay(string dir, int rounds);
    bit [63:0] prefix = 64'h8000_1000;
    bit [63:0] loop = prefix + 32 * 20;
    bit [63:0] target = loop + 32;
    bit [63:0] back = target + 32;
    bit [31:0] state = 32'h2545_f491;
    clear();
    for (int i = 0; i < 20; i++) begin
      bit [63:0] w = prefix + 32 * i;
      void'(pad(w, 3, CAddiA0));
      cbranch(w + 6, w + 32, 1);
      void'(pad(w + 8, 12, CAddiA1));
    end
    cbranch(loop, loop + 32, 0);
    place(loop + 2, 32'(CAddiA2));
    cbranch(loop + 4, loop, 1);
    void'(pad(loop + 6, 13, CAddiA1));
    void'(pad(target, 3, CAddiA0));
    cbranch(target + 6, back, 1);
    void'(pad(target + 8, 12, CAddiA2));
    cj(back, prefix);
    for (int r = 0; r < rounds; r++) begin
      bit [19:0] bits;
      int variant;
      state = state * 1103515245 + 12345;
      variant = int'(state[17:16]);
      bits = '0;
      if (variant[0]) begin
        bits[3]  = 1;
        bits[12] = 1;
      end
      if (variant[1]) bits[14] = 1;
      // bit 19 is the oldest and runs first
      for (int i = 0; i < 20; i++) begin
        bit [63:0] w = prefix + 32 * i;
        if (bits[19-i]) walk(w, w + 6);
        else walk(w, w + 30);
      end
      for (int t = 0; t < 160; t++) walk(loop, loop + 4);
      walk(loop + 6, loop + 30);
      if (variant[0]) walk(target, target + 6);
      else walk(target, target + 30);
      walk(back, back);
    end
    return write(dir, "decay_rows");
  endfunction

  // A ring of windows longer than the micro-BTB, each with a branch at parcel 7 to the next
  // window. The first two rounds run every branch not taken, so the micro-op cache holds lines to
  // parcel 15; later rounds take them. A redirect to any block then has a cold micro-BTB entry, a
  // line that reaches past the taken exit and a BTB entry that ends the block at parcel 7.
  function bit gen_cold_ubtb(string dir, int windows, int rounds);
    bit [63:0] base = 64'h8000_0000;
    bit [63:0] last = base + 32 * windows;
    clear();
    for (int w = 0; w < windows; w++) begin
      bit [63:0] start = base + 32 * w;
      void'(pad(start, 7, CAddiA0));
      cbranch(start + 14, start + 32, 1);
      void'(pad(start + 16, 8, CAddiA1));
    end
    jal(last, base);
    for (int r = 0; r < rounds; r++) begin
      for (int w = 0; w < windows; w++) begin
        bit [63:0] start = base + 32 * w;
        walk(start, r < 2 ? start + 30 : start + 14);
      end
      walk(last, last);
    end
    return write(dir, "uc_cold_ubtb");
  endfunction

  // A two-window loop at A and the same loop at B, whose address gives the same partial tag and
  // set, alternate by visits of a fixed trip count. The two bodies use other registers, so a
  // line of one delivered for the other is a micro-op mismatch.
  function bit gen_alias(string dir, int visits, int trips);
    bit [63:0] a = 64'h8000_0000;
    bit [63:0] b = {UcAliasPage, 12'h400};
    clear();
    void'(pad(a, 15, CAddiA0));
    cbranch(a + 30, a, 1);
    place(a + 32, CJrA5);
    void'(pad(b, 15, CAddiA1));
    cbranch(b + 30, b, 1);
    place(b + 32, CJrA4);
    for (int v = 0; v < visits; v++) begin
      bit [63:0] start = v % 2 == 0 ? a : b;
      for (int t = 0; t < trips; t++) walk(start, start + 30);
      walk(start + 32, start + 32);
    end
    return write(dir, "uc_alias");
  endfunction

  // Pairs of windows 16 KiB apart share an icache set in two ways and run in a ring A0, B0, A1,
  // B1 and so on, so a redirect to A after B was delivered meets B's way in the set way table.
  // Every odd A ends in a 32-bit addi across its window end, the worst case of the budget.
  function bit gen_stale_way(string dir, int pairs, int rounds);
    bit [63:0] base = 64'h8000_0000;
    bit [63:0] other = base + 64'h4000;
    clear();
    for (int k = 0; k < pairs; k++) begin
      bit [63:0] a = base + 64 * k;
      bit [63:0] b = other + 64 * k;
      if (k % 2 == 0) begin
        void'(pad(a, 5, CAddiA0));
        jal(a + 10, b);
      end else begin
        void'(pad(a, 15, CAddiA0));
        place(a + 30, AddiA3);
        jal(a + 34, b);
      end
      void'(pad(b, 3, CAddiA1));
      jal(b + 6, base + 64 * ((k + 1) % pairs));
    end
    for (int r = 0; r < rounds; r++)
    for (int k = 0; k < pairs; k++) begin
      bit [63:0] a = base + 64 * k;
      bit [63:0] b = other + 64 * k;
      walk(a, k % 2 == 0 ? a + 10 : a + 34);
      walk(b, b + 6);
    end
    return write(dir, "stale_way");
  endfunction

  // Six lines of one icache set, 16 KiB apart, each entered at eight parcels. Pass p visits the
  // lines in its own order at entry p, so lines keep moving between the four ways, and an entry
  // is reached from the same predecessor only once a round, whose way may be stale by then.
  function bit gen_way_cost(string dir, int rounds);
    bit [63:0] base = 64'h8000_0100;
    bit [63:0] order[$];
    clear();
    for (int p = 0; p < 8; p++) begin
      int lines[6];
      foreach (lines[i]) lines[i] = i;
      for (int i = 5; i > 0; i--) begin
        int j = (5 * p + i * i + 3 * p * i + 1) % (i + 1);
        int swap = lines[i];
        lines[i] = lines[j];
        lines[j] = swap;
      end
      foreach (lines[i]) order.push_back(base + 64'h4000 * lines[i] + 8 * p);
    end
    foreach (order[n]) begin
      place(order[n], 32'(CAddiA0));
      jal(order[n] + 2, order[(n + 1) % order.size()]);
    end
    for (int r = 0; r < rounds; r++)
      foreach (order[n]) walk(order[n], order[n] + 2);
    return write(dir, "way_cost");
  endfunction

  // A ring of 192 taken blocks, more than the micro-BTB holds, so every block is predicted by
  // an F2 override. Every other block lies in one of six sets that sixteen lines share and
  // misses, so fetch waits on refills while younger blocks are overridden behind it.
  function bit gen_override_lag(string dir, int rounds);
    bit [63:0] order[$];
    clear();
    for (int j = 0; j < 96; j++) begin
      order.push_back(64'h8000_0200 + 64 * (j % 6) + 64'h4000 * (j / 6));
      order.push_back(64'h8000_0800 + 64 * j);
    end
    foreach (order[n]) begin
      bit [63:0] after = pad(order[n], 2, n % 2 == 0 ? CAddiA0 : CAddiA1);
      jal(after, order[(n + 1) % order.size()]);
    end
    for (int r = 0; r < rounds; r++)
      foreach (order[n]) walk(order[n], order[n] + 4);
    return write(dir, "override_lag");
  endfunction

  // Calls nested depth deep, each function in a line of its own with its call and its return in
  // separate blocks, so no return shares a BTB entry with another transfer. Past 32 calls the
  // return stack wraps, and the returns that reach overwritten entries are the only ones that
  // can mispredict once the BTB is trained.
  function bit gen_ras_overflow(string dir, int depth, int rounds);
    bit [63:0] main = 64'h8000_0000;
    bit [63:0] functions[$];
    clear();
    for (int k = 0; k < depth; k++) functions.push_back(64'h8000_1000 + 64 * k);
    place(main, hf_tb_refdec::enc_j(21'(functions[0] - main), 5'd1));
    jal(main + 4, main);
    for (int k = 0; k < depth; k++) begin
      place(functions[k], 32'(CAddiA0));
      if (k + 1 < depth) begin
        place(functions[k] + 2, hf_tb_refdec::enc_j(21'(functions[k+1] - functions[k] - 2), 5'd1));
        place(functions[k] + 6, 32'(CRet));
      end else place(functions[k] + 2, 32'(CRet));
    end
    for (int r = 0; r < rounds; r++) begin
      walk(main, main);
      foreach (functions[k]) walk(functions[k], functions[k] + 2);
      for (int k = depth - 2; k >= 0; k--) walk(functions[k] + 6, functions[k] + 6);
      walk(main + 4, main + 4);
    end
    return write(dir, "ras_overflow");
  endfunction

  // Six functions 32 KiB apart share a BTB set and an icache set, and are called in turn from a
  // loop at 0x80000820. A function runs through its first window, the second half of a line, into
  // the next line and returns from there. The first windows and the loop's first block share one
  // micro-op cache set, one block more than its ways, and the second windows fill another. So a
  // second window usually follows a first window fetched through the icache, is sent to the icache
  // itself, waits for its refill and then hits in the micro-op cache. Odd functions jump over part
  // of it.
  function bit gen_refill_calls(string dir, int rounds);
    bit [63:0] main = 64'h8000_0820;
    bit [63:0] functions[$];
    clear();
    for (int k = 0; k < 6; k++) functions.push_back(64'h8000_1020 + 64'h8000 * k);
    for (int k = 0; k < 6; k++)
      place(main + 4 * k, hf_tb_refdec::enc_j(21'(functions[k] - main - 4 * k), 5'd1));
    jal(main + 24, main);
    foreach (functions[k]) begin
      bit [63:0] second = functions[k] + 32;
      void'(pad(functions[k], 16, CAddiA0));
      if (k % 2 == 1) begin
        void'(pad(second, 4, CAddiA1));
        jal(second + 8, second + 16);
        void'(pad(second + 12, 2, CAddiA2));
        place(second + 16, 32'(CRet));
      end else begin
        void'(pad(second, 10, CAddiA1));
        place(second + 20, 32'(CRet));
      end
    end
    for (int r = 0; r < rounds; r++) begin
      foreach (functions[k]) begin
        bit [63:0] second = functions[k] + 32;
        walk(main + 4 * k, main + 4 * k);
        walk(functions[k], functions[k] + 30);
        if (k % 2 == 1) begin
          walk(second, second + 8);
          walk(second + 16, second + 16);
        end else begin
          walk(second, second + 20);
        end
      end
      walk(main + 24, main + 24);
    end
    return write(dir, "refill_calls");
  endfunction

  // Two windows 1 KiB apart, in one micro-op cache set, are each called at parcel 0 and reached
  // through a 32-bit addi at parcel 15 of the window before, whose upper half is the c.addi at
  // parcel 0. A call's block holds nine micro-ops and takes two ways. The block after the addi
  // skips parcel 0, holds eight and replaces the other in one way, so each fill replaces the
  // other fill of its block. A one-way fill of the second window then often lands in a way that
  // the first window's fill freed, below its own two-way line.
  function bit gen_overlap_pair(string dir, int rounds);
    bit [63:0] main = 64'h8000_0000;
    bit [63:0] starts[2] = '{64'h8000_04a0, 64'h8000_08a0};
    clear();
    foreach (starts[k]) begin
      bit [63:0] lead_in = starts[k] - 32;
      void'(pad(lead_in, 15, CAddiA0));
      place(lead_in + 30, {CAddiA0, 16'h0693});
      void'(pad(starts[k], 8, CAddiA0));
      place(starts[k] + 16, 32'(CRet));
      void'(pad(starts[k] + 18, 7, CAddiA1));
    end
    foreach (starts[k]) begin
      place(main + 4 * k, hf_tb_refdec::enc_j(21'(starts[k] - main - 4 * k), 5'd1));
      place(main + 8 + 4 * k, hf_tb_refdec::enc_j(21'(starts[k] - 32 - main - 8 - 4 * k), 5'd1));
    end
    jal(main + 16, main);
    for (int r = 0; r < rounds; r++) begin
      foreach (starts[k]) begin
        walk(main + 4 * k, main + 4 * k);
        walk(starts[k], starts[k] + 16);
      end
      foreach (starts[k]) begin
        walk(main + 8 + 4 * k, main + 8 + 4 * k);
        walk(starts[k] - 32, starts[k] + 16);
      end
      walk(main + 16, main + 16);
    end
    return write(dir, "overlap_pair");
  endfunction

  // A call from M to the leaf F returns through the stack and leaves it empty. M then jumps to G
  // without a call, so the return of G always pops an empty stack and always goes to R, the
  // target its BTB slot learns. The stale entries hold M + 4 or nothing, never R.
  function bit gen_ras_empty(string dir, int rounds);
    bit [63:0] main = 64'h8000_0000;
    bit [63:0] leaf = 64'h8000_0400;
    bit [63:0] other = 64'h8000_0800;
    bit [63:0] resume = 64'h8000_0c00;
    clear();
    place(main, hf_tb_refdec::enc_j(21'(leaf - main), 5'd1));
    jal(main + 4, other);
    place(leaf, 32'(CAddiA0));
    place(leaf + 2, 32'(CRet));
    place(other, 32'(CAddiA1));
    place(other + 2, 32'(CRet));
    place(resume, 32'(CAddiA2));
    jal(resume + 2, main);
    for (int r = 0; r < rounds; r++) begin
      walk(main, main);
      walk(leaf, leaf + 2);
      walk(main + 4, main + 4);
      walk(other, other + 2);
      walk(resume, resume + 2);
    end
    return write(dir, "ras_empty");
  endfunction

  // One leaf is called from two sites in turn, so the return target the micro-BTB holds for the
  // leaf's return is the other site's half of the time. Every block ends in a taken transfer.
  // The leaf returns from its first block, or, with hops, from the block after that many jumps.
  function bit gen_ras_alternate(string dir, string name, int rounds, int hops);
    bit [63:0] main = 64'h8000_0000;
    bit [63:0] leaf = 64'h8000_0400;
    clear();
    place(main, hf_tb_refdec::enc_j(21'(leaf - main), 5'd1));
    place(main + 4, hf_tb_refdec::enc_j(21'(leaf - main - 4), 5'd1));
    jal(main + 8, main);
    for (int h = 0; h < hops; h++) begin
      place(leaf + 64 * h, 32'(CAddiA0));
      jal(leaf + 64 * h + 2, leaf + 64 * (h + 1));
    end
    place(leaf + 64 * hops, 32'(CAddiA0));
    place(leaf + 64 * hops + 2, 32'(CRet));
    for (int r = 0; r < rounds; r++) begin
      walk(main, main);
      for (int h = 0; h <= hops; h++) walk(leaf + 64 * h, leaf + 64 * h + 2);
      walk(main + 4, main + 4);
      for (int h = 0; h <= hops; h++) walk(leaf + 64 * h, leaf + 64 * h + 2);
      walk(main + 8, main + 8);
    end
    return write(dir, name);
  endfunction

  // A leaf is called from two sites in turn, and its return lines fill different ways: the
  // return line of site B shares its set with a line that is fetched once before it. The return
  // takes the call's address from the stage record at F0, and the micro-BTB entry keeps the way of
  // one site's line.
  function bit gen_ret_way(string dir, int rounds);
    bit [63:0] start = 64'h8000_0000;
    bit [63:0] site_a = 64'h8000_0008;
    bit [63:0] site_b = 64'h8000_2008;
    bit [63:0] other = 64'h8000_6000;
    bit [63:0] leaf = 64'h8000_0400;
    clear();
    jal(start, other);
    jal(other, site_a);
    place(site_a, hf_tb_refdec::enc_j(21'(leaf - site_a), 5'd1));
    jal(site_a + 4, site_b);
    place(site_b, hf_tb_refdec::enc_j(21'(leaf - site_b), 5'd1));
    jal(site_b + 4, site_a);
    place(leaf, 32'(CAddiA0));
    place(leaf + 2, 32'(CRet));
    walk(start, start);
    walk(other, other);
    for (int r = 0; r < rounds; r++) begin
      walk(site_a, site_a);
      walk(leaf, leaf + 2);
      walk(site_a + 4, site_a + 4);
      walk(site_b, site_b);
      walk(leaf, leaf + 2);
      walk(site_b + 4, site_b + 4);
    end
    return write(dir, "ret_way");
  endfunction

  // A one-block loop: fillers compressed addi and a c.bnez taken back to the first, blocks times.
  function bit gen_branch_loop(string dir, string name, int fillers, int blocks);
    bit [63:0] base = 64'h8000_0000;
    clear();
    void'(pad(base, fillers, CAddiA0));
    cbranch(base + 2 * fillers, base, 1);
    for (int b = 0; b < blocks; b++) walk(base, base + 2 * fillers);
    return write(dir, name);
  endfunction

  // Blocks 64 bytes apart, each a compressed addi and a 32-bit bne taken to the next, the last
  // back to the first.
  function bit gen_branch_chain(string dir, string name, int blocks, int rounds);
    bit [63:0] base = 64'h8000_0000;
    clear();
    for (int b = 0; b < blocks; b++) begin
      bit [63:0] start = base + 64 * b;
      bit [63:0] next = b + 1 < blocks ? start + 64 : base;
      place(start, CAddiA0);
      place(start + 2, hf_tb_refdec::enc_b(13'(next - start - 2), 5'd9, 5'd8, 3'b001));
    end
    for (int r = 0; r < rounds; r++)
      for (int b = 0; b < blocks; b++) walk(base + 64 * b, base + 64 * b + 2);
    return write(dir, name);
  endfunction

  // The head block holds a filler, the back edge of an inner loop of trips iterations and then
  // jalr x0, 0(x7), or with own_block a jal to that jump in a block of its own. The jump goes to
  // one of two targets, and each returns to the head through a choice block whose branch takes a
  // random direction; the next jump goes to the first target after a taken choice, trips
  // branches later. The trace starts at the choice block.
  function bit gen_indirect_loop(string dir, string name, int trips, int passes, bit own_block);
    bit [63:0] head = 64'h8000_0000;
    bit [63:0] jump = own_block ? head + 64'h100 : head + 4;
    bit [63:0] target_taken = head + 64'h400;
    bit [63:0] target_not = head + 64'h800;
    bit [63:0] choice = head + 64'hc00;
    bit [63:0] choice_taken = choice + 64'h40;
    bit [31:0] state = 32'h6a09_e667;
    clear();
    place(head, CAddiA0);
    cbranch(head + 2, head, 1);
    if (own_block) jal(head + 4, jump);
    place(jump, JrT2);
    place(target_taken, CAddiA1);
    jal(target_taken + 2, choice);
    place(target_not, CAddiA2);
    jal(target_not + 2, choice);
    place(choice, CAddiA0);
    cbranch(choice + 2, choice_taken, 1);
    jal(choice + 4, head);
    jal(choice_taken, head);
    for (int p = 0; p < passes; p++) begin
      bit taken;
      state = state * 32'd1103515245 + 32'd12345;
      taken = state[16];
      walk(choice, choice + 2);
      if (taken) walk(choice_taken, choice_taken);
      else walk(choice + 4, choice + 4);
      for (int t = 0; t < trips; t++) walk(head, head + 2);
      if (own_block) walk(head + 4, head + 4);
      walk(jump, jump);
      walk(taken ? target_taken : target_not, (taken ? target_taken : target_not) + 2);
    end
    return write(dir, name);
  endfunction

endclass
