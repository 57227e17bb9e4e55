`include "hf_defs.vh"

class hf_tb_nest extends hf_tb_loops;

  typedef enum {
    Fixed,
    Varying,
    Overflow
  } kind_t;

  // one micro-op each: integer, load, store, move and floating-point, 16-bit and 32-bit
  localparam bit [31:0] Fillers[9] = '{
      32'h0505, 32'h0585, 32'h6b14, 32'hbc74, 32'h525a, 32'h249a, 32'h85de, 32'h0016_8693,
      32'he975_f2c3};

  bit [31:0] state;

  // layout
  int prologue;
  int front;
  int inner;
  int middle;
  int epilogue;
  int outer_trips;
  int low_trips;
  int high_trips;
  bit [63:0] outer_head;
  bit [63:0] inner_head;
  bit [63:0] inner_edge;
  bit [63:0] outer_edge;
  bit [63:0] jump;

  // trace entries of the inner passes between the first and the last of each outer pass
  bit inner_body[$];

  function int draw(int low, int high);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return low + int'(state % (high - low + 1));
  endfunction

  function bit [63:0] fill(bit [63:0] va, int count);
    for (int k = 0; k < count; k++) begin
      bit [31:0] insn = Fillers[draw(0, $size(Fillers) - 1)];
      place(va, insn);
      va += hf_tb_refdec::insn_bytes(insn);
    end
    return va;
  endfunction

  // c.bnez s0 or bne a0, a1 back to target
  function bit [63:0] back_edge(bit [63:0] va, bit [63:0] target);
    if (draw(0, 1) == 1 && va - target <= 256) begin
      cbranch(va, target, 1);
      return va + 2;
    end
    place(va, hf_tb_refdec::enc_b(13'(target - va), 5'd11, 5'd10, 3'b001));
    return va + 4;
  endfunction

  function bit [63:0] after(bit [63:0] va);
    return va + hf_tb_refdec::insn_bytes(code[va]);
  endfunction

  function void lay_out();
    bit [63:0] va;
    clear();
    va = fill(Head, prologue);
    outer_head = va;
    va = fill(va, front);
    inner_head = va;
    va = fill(va, inner);
    inner_edge = va;
    va = back_edge(va, inner_head);
    va = fill(va, middle);
    outer_edge = va;
    va = back_edge(va, outer_head);
    jump = fill(va, epilogue);
    if (draw(0, 1) == 1) cj(jump, Head);
    else jal(jump, Head);
  endfunction

  function void mark(bit value);
    while (inner_body.size() < pcs.size()) inner_body.push_back(value);
  endfunction

  // The trace is cut after the first taken transfer at or past count, because a block cut short
  // would be committed without the branches that the front end trains it with.
  function void cut_after_taken(int count);
    for (int i = count - 1; i + 1 < pcs.size(); i++)
      if (pcs[i+1] != pcs[i] + hf_tb_refdec::insn_bytes(insns[i])) begin
        cut(i + 1);
        return;
      end
    ok = 0;
  endfunction

  function void outer_pass(int trips);
    walk(outer_head, inner_head - 2);
    mark(0);
    for (int t = 0; t < trips; t++) begin
      walk(inner_head, inner_edge);
      mark(t > 0 && t + 1 < trips);
    end
    walk(after(inner_edge), outer_edge);
    mark(0);
  endfunction

  // Blocks and micro-ops of one outer pass as a capture of the outer loop would record them: a
  // block ends at a taken transfer and at a window end, and a taken transfer across a window
  // end adds the empty record of the window after it.
  function void measure(int trips, output int records, output int uops);
    bit ended;
    bit [63:0] window;
    pcs.delete();
    insns.delete();
    outer_pass(trips);
    records = 0;
    ended = 1;
    window = 0;
    foreach (pcs[i]) begin
      int bytes = hf_tb_refdec::insn_bytes(insns[i]);
      bit taken = i + 1 == pcs.size() || pcs[i+1] != pcs[i] + bytes;
      if (ended || pcs[i] / WindowBytes != window) begin
        records++;
        window = pcs[i] / WindowBytes;
      end
      ended = taken;
      if (taken && bytes == 4 && pcs[i] % WindowBytes == WindowBytes - 2) records++;
    end
    uops = pcs.size();
    pcs.delete();
    insns.delete();
    inner_body.delete();
  endfunction

  // Shapes are drawn until one fits the loop buffer (48 micro-ops and 16 blocks) with its
  // longest inner run, or, for Overflow, until the outer pass does not fit and the inner loop
  // runs at least three times.
  function bit draw_shape(kind_t kind);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      int records;
      int uops;
      bit fits;
      prologue = draw(1, 4);
      front = kind == Overflow ? draw(4, 24) : draw(1, 6);
      inner = draw(1, 7);
      middle = kind == Overflow ? draw(4, 24) : draw(0, 5);
      epilogue = draw(1, 4);
      outer_trips = draw(4, 40);
      low_trips = kind == Overflow ? draw(3, 12) : draw(2, kind == Varying ? 6 : 12);
      high_trips = kind == Varying ? low_trips + draw(2, 6) : low_trips;
      lay_out();
      measure(high_trips, records, uops);
      fits = uops <= 48 && records <= 16;
      if (kind == Overflow ? !fits : fits) return 1;
    end
    return 0;
  endfunction

  // An outer loop around an inner loop from a seed, inside an endless loop of a few
  // instructions. A file beside an Overflow program gives half the
  // share of trace entries after the first from that are inner passes other than the first and
  // the last of their outer pass, the bound of its loop-buffer share.
  function bit gen_random(string dir, string name, kind_t kind, int unsigned seed, int count,
                          int from);
    int fd;
    int able;
    state = seed * 32'd2654435761 | 32'h1;
    if (!draw_shape(kind)) begin
      $display("ERROR nested loop program %s: no shape of its kind in 1000 draws", name);
      return 0;
    end
    while (pcs.size() <= count) begin
      walk(Head, outer_head - 2);
      mark(0);
      for (int o = 0; o < outer_trips; o++) outer_pass(draw(low_trips, high_trips));
      walk(after(outer_edge), jump);
      mark(0);
    end
    cut_after_taken(count);
    $display("nested loop program %s: outer loop %h to %h, %0d passes, inner loop %h to %h, %s passes",
             name, outer_head[47:0], outer_edge[47:0], outer_trips, inner_head[47:0],
             inner_edge[47:0], low_trips == high_trips ? $sformatf("%0d", low_trips) :
             $sformatf("%0d to %0d", low_trips, high_trips));
    if (!write(dir, name)) return 0;
    if (kind != Overflow) return 1;
    able = 0;
    for (int i = from; i < count; i++) able += inner_body[i];
    fd = $fopen({dir, "/", name, ".bound"}, "w");
    $fwrite(fd, "%0d\n", 50 * able / (count - from));
    $fclose(fd);
    return 1;
  endfunction

  // An inner loop of c.fldsp, c.fsd and a bne at 0x16, seven passes, in an outer loop of 36
  // passes from a c.ld and an fmadd.s at 0x0a, closed by a bne at 0x1c, inside an endless
  // loop closed by a j at 0x26.
  function bit gen_nest(string dir, int count);
    clear();
    place_parcels(Head, '{
        16'hdd62, 16'hff8a, 16'h3c40, 16'h0125, 16'ha692, 16'h6b14, 16'hf2c3, 16'he975,
        16'hb4e2, 16'h249a, 16'hbc74, 16'h9ee3, 16'hfe83, 16'h525a, 16'h97e3, 16'hfe62,
        16'hb3c0, 16'h85de, 16'h61e4, 16'hf06f, 16'hfdbf});
    while (pcs.size() <= count) begin
      walk(Head, Head + 'h08);
      for (int o = 0; o < 36; o++) begin
        walk(Head + 'h0a, Head + 'h10);
        for (int i = 0; i < 7; i++) walk(Head + 'h12, Head + 'h16);
        walk(Head + 'h1a, Head + 'h1c);
      end
      walk(Head + 'h20, Head + 'h26);
    end
    cut_after_taken(count);
    return write(dir, "lb_nest");
  endfunction

endclass
