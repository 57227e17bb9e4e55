`include "hf_defs.vh"

class hf_tb_straddle extends hf_tb_directed;

  localparam bit [63:0] Head = 64'h8000_0000;
  localparam int WindowBytes = `HF_WIN_BYTES;
  localparam bit [31:0] AddwA4 = 32'h00b7_073b;

  bit [31:0] state;

  function int unsigned draw(int unsigned low, int unsigned high);
    state = state * 32'd1103515245 + 32'd12345;
    return low + (32'(state[30:16]) % (high - low + 1));
  endfunction

  function void trim(int count);
    while (pcs.size() > count) begin
      void'(pcs.pop_back());
      void'(insns.pop_back());
    end
  endfunction

  // one random filler at va, never past limit; returns the address after it
  function bit [63:0] filler(bit [63:0] va, bit [63:0] limit);
    bit [15:0] short_forms[3] = '{CAddiA0, CAddiA1, CAddiA2};
    if (va + 4 <= limit && draw(0, 1) == 1) begin
      place(va, draw(0, 1) ? AddiA3 : AddwA4);
      return va + 4;
    end
    place(va, 32'(short_forms[draw(0, 2)]));
    return va + 2;
  endfunction

  // The loop runs from 0x0e to a bne at 0x5e, taken 262 times a pass, and a jal at 0x66 goes back
  // to the head. In P the last instruction of every window of the loop, the bne included, starts
  // at parcel 15.
  function bit gen_edge_loop(string dir, int count);
    clear();
    place_parcels(Head, '{
        16'h159c, 16'h2a6a, 16'heeba, 16'h16c5, 16'h6d15, 16'ha036, 16'h028e, 16'h0793,
        16'hf295, 16'h4893, 16'ha084, 16'h722a, 16'h33c6, 16'ha6d3, 16'h1918, 16'heab7,
        16'h80a2, 16'h019b, 16'hd2a9, 16'hba97, 16'h813d, 16'hcfd3, 16'h0300, 16'h1770,
        16'ha597, 16'h4288, 16'he983, 16'h6ea7, 16'h769d, 16'hae83, 16'h3d34, 16'h2593,
        16'h419d, 16'h1d0a, 16'hf5c8, 16'h5e03, 16'h40ce, 16'hd8b0, 16'h6b37, 16'hde1d,
        16'h77cd, 16'h01de, 16'h4539, 16'hbae0, 16'hea37, 16'h1d9a, 16'h8c2e, 16'h98e3,
        16'hfa62, 16'h3d17, 16'h6785, 16'hf06f, 16'hf9bf});
    while (pcs.size() < count) begin
      walk(Head, Head + 'h0c);
      for (int i = 0; i < 263; i++) walk(Head + 'h0e, Head + 'h5e);
      walk(Head + 'h62, Head + 'h66);
    end
    trim(count);
    return write(dir, "edge_loop");
  endfunction

  // A random loop per seed. Up to six fillers lead from the head into a body of one to four
  // windows, whose back edge starts at the last parcel of its window: a bne that runs 20 to 300
  // iterations a pass, or in about one loop of four a jal that never exits. Up to four fillers and
  // a jal back to the head follow the bne. Fillers are compressed or 32-bit, so window ends inside
  // the body are crossed at random.
  function bit gen_edge_random(string dir, string name, int seed, int count);
    bit [63:0] va;
    bit [63:0] start;
    bit [63:0] edge_pc;
    bit [63:0] back_pc;
    bit forever_loop;
    int trips;
    int windows;

    clear();
    state = 32'h2f6b_1c05 ^ (32'(seed) * 32'h9e37_79b9);
    void'(draw(0, 1));

    va = Head;
    for (int n = draw(0, 6); n > 0; n--) va = filler(va, Head + 64'h100);
    start = va;
    windows = draw(1, 4);
    edge_pc = (start & ~64'(WindowBytes - 1)) + 64'(WindowBytes * windows - 2);
    while (va < edge_pc) va = filler(va, edge_pc);

    forever_loop = draw(0, 3) == 0;
    trips = draw(20, 300);
    if (forever_loop) jal(edge_pc, start);
    else place(edge_pc, hf_tb_refdec::enc_b(13'(start - edge_pc), 5'd11, 5'd10, 3'b001));
    va = edge_pc + 4;
    for (int n = draw(0, 4); n > 0; n--) va = filler(va, va + 4);
    back_pc = va;
    jal(back_pc, Head);

    while (pcs.size() < count) begin
      if (start != Head) walk(Head, start - 2);
      if (forever_loop) while (pcs.size() < count) walk(start, edge_pc);
      else begin
        for (int t = 0; t < trips; t++) walk(start, edge_pc);
        walk(edge_pc + 4, back_pc);
      end
    end
    trim(count);
    $display("directed program %s: loop at %h, back edge at %h, windows %0d, %s", name, start,
             edge_pc, windows,
             forever_loop ? "jal" : $sformatf("bne taken %0d times a pass", trips - 1));
    return write(dir, name);
  endfunction

  // Straight code of fillers 32-bit addi from the head, then a call to the last window of page
  // 0x80004. Each pass ends at the call's target, where the walker answers with a page fault in
  // the tests that run it.
  function bit gen_fault_call(string dir, string name, int fillers);
    bit [63:0] call_pc = Head + 64'(4 * fillers);
    bit [63:0] target = 64'h8000_5000 - WindowBytes;
    clear();
    for (int k = 0; k < fillers; k++) place(Head + 4 * k, AddiA3);
    place(call_pc, hf_tb_refdec::enc_j(21'(target - call_pc), 5'd1));
    for (int k = 0; k < WindowBytes / 4; k++) place(target + 4 * k, AddiA3);
    walk(Head, call_pc);
    walk(target, target);
    return write(dir, name);
  endfunction

  // Sections from the head, each an optional inner loop of fillers closed by a c.bnez and a call
  // of a function in a page of its own (page 0x80001 + k for section k). The head's page and the
  // 64 function pages exceed the 48 ITLB entries, and most functions start at offset 0x100, so
  // they share one micro-op cache set in P and few icache sets in both builds. Every fourth
  // function from the second jumps to a second block at offset 0x180. Every fourth from the
  // fourth is a loop from offset 0xff0 whose 32-bit bne back edge starts at the last parcel of
  // the page, so the empty block after it and the return lie in the next page. The trace holds
  // whole passes, so it ends at the taken jal back to the head.
  localparam int CallPages = 64;

  function bit gen_page_calls(string dir, string name, int seed, int passes);
    bit [63:0] va;
    bit [63:0] loop_start[CallPages];
    bit [63:0] loop_end[CallPages];
    int trips[CallPages];
    int edge_trips[CallPages];
    bit [63:0] call_pc[CallPages];
    bit [63:0] body[CallPages][$];
    bit [63:0] back_pc;

    clear();
    state = 32'h5a17_c0de ^ (32'(seed) * 32'h9e37_79b9);
    void'(draw(0, 1));

    va = Head;
    for (int k = 0; k < CallPages; k++) begin
      bit [63:0] page = Head + 64'h1000 * (k + 1);
      bit [63:0] entry;
      bit [63:0] second;

      // inner loop, then the call
      trips[k] = draw(0, 3) == 0 ? 0 : draw(2, 12);
      loop_start[k] = va;
      if (trips[k] > 0) begin
        for (int n = draw(1, 5); n > 0; n--) va = filler(va, va + 4);
        loop_end[k] = va;
        cbranch(va, loop_start[k], 1);
        va += 2;
      end
      call_pc[k] = va;

      // function body, as (first, last) pairs of straight runs
      edge_trips[k] = 0;
      if (k % 4 == 3) begin
        entry = page + 64'hff0;
        va = entry;
        while (va < page + 64'hffe) va = filler(va, page + 64'hffe);
        place(va, hf_tb_refdec::enc_b(13'(entry - va), 5'd11, 5'd10, 3'b001));
        place(page + 64'h1002, 32'(CRet));
        edge_trips[k] = draw(3, 20);
        body[k] = '{entry, va, page + 64'h1002, page + 64'h1002};
      end else if (k % 4 == 1) begin
        entry = page + 64'h100;
        va = entry;
        for (int n = draw(1, 4); n > 0; n--) va = filler(va, va + 4);
        second = page + 64'h180;
        jal(va, second);
        body[k] = '{entry, va};
        va = second;
        for (int n = draw(1, 4); n > 0; n--) va = filler(va, va + 4);
        place(va, 32'(CRet));
        body[k].push_back(second);
        body[k].push_back(va);
      end else begin
        entry = page + 64'h100;
        va = entry;
        for (int n = draw(1, 4); n > 0; n--) va = filler(va, va + 4);
        place(va, 32'(CRet));
        body[k] = '{entry, va};
      end
      place(call_pc[k], hf_tb_refdec::enc_j(21'(entry - call_pc[k]), 5'd1));
      va = call_pc[k] + 4;
    end
    back_pc = va;
    jal(back_pc, Head);

    for (int pass = 0; pass < passes; pass++) begin
      for (int k = 0; k < CallPages; k++) begin
        for (int t = 0; t < trips[k]; t++) walk(loop_start[k], loop_end[k]);
        walk(call_pc[k], call_pc[k]);
        if (edge_trips[k] > 0) begin
          for (int t = 0; t < edge_trips[k]; t++) walk(body[k][0], body[k][1]);
          walk(body[k][2], body[k][3]);
        end else
          for (int n = 0; n < body[k].size(); n += 2) walk(body[k][n], body[k][n+1]);
      end
      walk(back_pc, back_pc);
    end
    $display("directed program %s: %0d calls from %h to %h, %0d trace entries a pass", name,
             CallPages, Head, back_pc, pcs.size() / passes);
    return write(dir, name);
  endfunction

endclass
