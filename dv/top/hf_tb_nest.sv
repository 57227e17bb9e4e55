`include "hf_defs.vh"

class hf_tb_nest extends hf_tb_loops;

  typedef enum {
    Fixed,
    Varying,
    Overflow,
    Straddled,
    StraddledOver
  } kind_t;

  // Shapes are drawn for the 16-byte windows of build E in both builds, so that P runs the same
  // programs as E.
  localparam int NestWindowBytes = 16;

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

  function bit transfer(int i);
    bit [`HF_UOP_W-1:0] u = refdec.decode(pcs[i], insns[i]);
    return u[`HF_UOP_CFI_LSB+:`HF_CFI_W] != `HF_CFI_NONE;
  endfunction

  // a later transfer of entry i's window reached without a taken one, which cuts the BTB entry
  function bit transfer_follows(int i);
    for (int j = i + 1; j < pcs.size(); j++) begin
      if (pcs[j] / NestWindowBytes != pcs[i] / NestWindowBytes ||
          pcs[j] != pcs[j-1] + hf_tb_refdec::insn_bytes(insns[j-1]))
        return 0;
      if (transfer(j)) return 1;
    end
    return 0;
  endfunction

  // Blocks and micro-ops of the trace as the capture of one pass would record them: a block ends
  // at a taken transfer, at a window end and after its second transfer when a third one follows
  // in the window (a cut BTB entry), a taken transfer across a window end adds the empty record
  // of the window after it, and the last entry is the taken back edge. The trace is emptied.
  function void count_records(output int records, output int uops);
    bit ended;
    bit [63:0] window;
    int transfers;
    records = 0;
    ended = 1;
    window = 0;
    transfers = 0;
    foreach (pcs[i]) begin
      int bytes = hf_tb_refdec::insn_bytes(insns[i]);
      bit taken = i + 1 == pcs.size() || pcs[i+1] != pcs[i] + bytes;
      if (ended || pcs[i] / NestWindowBytes != window) begin
        records++;
        window = pcs[i] / NestWindowBytes;
        transfers = 0;
      end
      if (transfer(i)) transfers++;
      ended = taken || transfers == 2 && transfer_follows(i);
      if (taken && bytes == 4 && pcs[i] % NestWindowBytes == NestWindowBytes - 2) records++;
    end
    uops = pcs.size();
    pcs.delete();
    insns.delete();
    inner_body.delete();
  endfunction

  function void measure(int trips, output int records, output int uops);
    pcs.delete();
    insns.delete();
    outer_pass(trips);
    count_records(records, uops);
  endfunction

  // a 32-bit instruction from first to last that starts at the last parcel of its window
  function bit crossing(bit [63:0] first, bit [63:0] last);
    for (bit [63:0] va = first; va <= last; va = after(va))
      if (hf_tb_refdec::insn_bytes(code[va]) == 4 && va % NestWindowBytes == NestWindowBytes - 2)
        return 1;
    return 0;
  endfunction

  // Straddled nests hold a 32-bit filler across a window end inside the inner body, and one across
  // a window end in the outer loop's own code, its back edge included.
  function bit straddled();
    return crossing(inner_head, inner_edge - 2) &&
        (crossing(outer_head, inner_head - 2) || crossing(after(inner_edge), outer_edge));
  endfunction

  // Shapes are drawn until one fits the loop buffer (48 micro-ops and 16 blocks) with its
  // longest inner run, or, for Overflow and StraddledOver, until the outer pass does not fit and
  // the inner loop runs at least three times.
  function bit draw_shape(kind_t kind);
    bit over = kind == Overflow || kind == StraddledOver;
    for (int attempt = 0; attempt < 20000; attempt++) begin
      int records;
      int uops;
      bit fits;
      prologue = draw(1, 4);
      front = over ? draw(4, 24) : draw(1, 6);
      inner = draw(1, 7);
      middle = over ? draw(4, 24) : draw(0, 5);
      epilogue = draw(1, 4);
      outer_trips = draw(4, 40);
      low_trips = over ? draw(3, 12) : draw(2, kind == Varying ? 6 : 12);
      high_trips = kind == Varying ? low_trips + draw(2, 6) : low_trips;
      lay_out();
      if ((kind == Straddled || kind == StraddledOver) && !straddled()) continue;
      measure(high_trips, records, uops);
      fits = uops <= 48 && records <= 16;
      if (over ? !fits : fits) return 1;
    end
    return 0;
  endfunction

  // An outer loop around an inner loop from a seed, inside an endless loop of a few
  // instructions. A file beside an Overflow or StraddledOver program gives half the
  // share of trace entries after the first from that are inner passes other than the first and
  // the last of their outer pass, the bound of its loop-buffer share.
  function bit gen_random(string dir, string name, kind_t kind, int unsigned seed, int count,
                          int from);
    int fd;
    int able;
    state = seed * 32'd2654435761 | 32'h1;
    if (!draw_shape(kind)) begin
      $display("ERROR nested loop program %s: no shape of its kind in 20000 draws", name);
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
    if (kind != Overflow && kind != StraddledOver) return 1;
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

  typedef enum {
    Shared,
    Short,
    Sibling,
    Three,
    Full,
    Past,
    Called,
    Exit
  } shape_t;

  typedef enum {
    Run,
    Loop,
    Leaf
  } part_kind_t;

  // A part of a loop body: a run of fillers, an inner loop (size is its index) or a call to a leaf
  // of size fillers and a c.ret. first and next bound the part's code, leaf and ret the leaf's.
  typedef struct {
    int owner;
    part_kind_t kind;
    int size;
    bit [63:0] first;
    bit [63:0] next;
    bit [63:0] leaf;
    bit [63:0] ret;
  } part_t;

  // loops of a shaped nest, 0 the outermost
  part_t parts[$];
  bit [63:0] heads[$];
  bit [63:0] edges[$];
  int lows[$];
  int highs[$];
  int holds[$];
  int trips_now[$];
  int trips_left[$];
  bit at_high;
  int wrap_prologue;
  int wrap_epilogue;

  function void reset_nest();
    parts.delete();
    heads.delete();
    edges.delete();
    lows.delete();
    highs.delete();
    holds.delete();
    trips_now.delete();
    trips_left.delete();
    at_high = 0;
  endfunction

  // Trip counts from low to high: drawn at every entry with hold 0, else kept for 2 to hold
  // entries and then drawn again, different.
  function int add_loop(int low, int high, int hold = 0);
    heads.push_back(0);
    edges.push_back(0);
    lows.push_back(low);
    highs.push_back(high);
    holds.push_back(hold);
    trips_now.push_back(0);
    trips_left.push_back(0);
    return heads.size() - 1;
  endfunction

  function void add_part(int owner, part_kind_t kind, int size);
    part_t part;
    if (kind == Run && size == 0) return;
    part.owner = owner;
    part.kind = kind;
    part.size = size;
    part.first = 0;
    part.next = 0;
    part.leaf = 0;
    part.ret = 0;
    parts.push_back(part);
  endfunction

  function bit innermost(int index);
    foreach (parts[p]) if (parts[p].owner == index && parts[p].kind == Loop) return 0;
    return 1;
  endfunction

  function bit [63:0] lay_loop(int index, bit [63:0] va);
    heads[index] = va;
    foreach (parts[p]) begin
      if (parts[p].owner != index) continue;
      parts[p].first = va;
      case (parts[p].kind)
        Run: va = fill(va, parts[p].size);
        Loop: va = lay_loop(parts[p].size, va);
        Leaf: va += 4;
      endcase
      parts[p].next = va;
    end
    edges[index] = va;
    return back_edge(va, heads[index]);
  endfunction

  // leaves go after the jump, each a few parcels after the one before
  function void lay_nest();
    bit [63:0] va;
    clear();
    va = fill(Head, wrap_prologue);
    va = lay_loop(0, va);
    jump = fill(va, wrap_epilogue);
    if (draw(0, 1) == 1) cj(jump, Head);
    else jal(jump, Head);
    va = after(jump);
    foreach (parts[p]) begin
      if (parts[p].kind != Leaf) continue;
      va += 2 * draw(0, 8);
      parts[p].leaf = va;
      parts[p].ret = fill(va, parts[p].size);
      place(parts[p].ret, CRet);
      call(parts[p].first, parts[p].leaf);
      va = parts[p].ret + 2;
    end
  endfunction

  function int next_trips(int index);
    int trips;
    if (at_high || lows[index] == highs[index]) return highs[index];
    if (holds[index] == 0) return draw(lows[index], highs[index]);
    if (trips_left[index] == 0) begin
      do trips = draw(lows[index], highs[index]); while (trips == trips_now[index]);
      trips_now[index] = trips;
      trips_left[index] = draw(2, holds[index]);
    end
    trips_left[index]--;
    return trips_now[index];
  endfunction

  // passes 0 takes the loop's own trip count
  function void walk_loop(int index, int passes = 0);
    int trips = passes > 0 ? passes : next_trips(index);
    bit inner = index > 0 && innermost(index);
    for (int t = 0; t < trips; t++) begin
      foreach (parts[p]) begin
        if (parts[p].owner != index) continue;
        case (parts[p].kind)
          Run: walk(parts[p].first, parts[p].next - 2);
          Loop: walk_loop(parts[p].size);
          Leaf: begin
            walk(parts[p].first, parts[p].first);
            walk(parts[p].leaf, parts[p].ret);
          end
        endcase
        if (!inner) mark(0);
      end
      walk(edges[index], edges[index]);
      mark(inner && t > 0 && t + 1 < trips);
    end
  endfunction

  function void walk_round();
    walk(Head, heads[0] - 2);
    mark(0);
    walk_loop(0);
    walk(after(edges[0]), jump);
    mark(0);
  endfunction

  // one pass of the outer loop, or one round of the endless loop, with every loop at its highest
  // trip count
  function void measure_nest(bit round, output int records, output int uops);
    pcs.delete();
    insns.delete();
    inner_body.delete();
    at_high = 1;
    if (round) walk_round();
    else walk_loop(0, 1);
    at_high = 0;
    count_records(records, uops);
  endfunction

  function bit fits(int records, int uops);
    return records <= 16 && uops <= 48;
  endfunction

  // Loop counts and body sizes of a shape, drawn; the outer loop is loop 0. Short takes 2, 3 or
  // 4 outer passes by variant.
  function void plan_shape(shape_t shape, int variant);
    int outer;
    int inner;
    int middle;
    int low;
    reset_nest();
    wrap_prologue = draw(1, 4);
    wrap_epilogue = draw(1, 4);
    case (shape)
      Shared: begin
        outer = add_loop(12, 40);
        low = draw(2, 4);
        inner = add_loop(low, low + draw(2, 4), 4);
        add_part(outer, Run, draw(1, 6));
        add_part(outer, Loop, inner);
        add_part(outer, Run, draw(0, 2));
        add_part(inner, Run, draw(1, 3));
      end
      Short: begin
        outer = add_loop(2 + (variant - 1) % 3, 2 + (variant - 1) % 3);
        low = draw(2, 6);
        inner = add_loop(low, low);
        add_part(outer, Run, draw(1, 4));
        add_part(outer, Loop, inner);
        add_part(outer, Run, draw(0, 4));
        add_part(inner, Run, draw(1, 5));
      end
      Sibling: begin
        outer = add_loop(8, 40);
        low = draw(2, 6);
        inner = add_loop(low, low);
        low = draw(2, 6);
        middle = add_loop(low, low);
        add_part(outer, Run, draw(1, 4));
        add_part(outer, Loop, inner);
        add_part(outer, Run, draw(0, 4));
        add_part(outer, Loop, middle);
        add_part(outer, Run, draw(0, 3));
        add_part(inner, Run, draw(1, 5));
        add_part(middle, Run, draw(1, 5));
      end
      Three: begin
        outer = add_loop(8, 24);
        low = draw(2, 4);
        middle = add_loop(low, low);
        low = draw(2, 4);
        inner = add_loop(low, low);
        add_part(outer, Run, draw(1, 3));
        add_part(outer, Loop, middle);
        add_part(outer, Run, draw(0, 3));
        add_part(middle, Run, draw(1, 3));
        add_part(middle, Loop, inner);
        add_part(middle, Run, draw(0, 3));
        add_part(inner, Run, draw(1, 4));
      end
      Full, Past: begin
        outer = add_loop(12, 40);
        low = draw(2, 8);
        inner = add_loop(low, low);
        add_part(outer, Run, draw(1, 12));
        add_part(outer, Loop, inner);
        add_part(outer, Run, draw(0, 12));
        add_part(inner, Run, draw(1, 7));
      end
      Called: begin
        bit call_first = draw(0, 1) == 1;
        outer = add_loop(12, 40);
        low = draw(2, 6);
        inner = add_loop(low, low);
        add_part(outer, Run, draw(1, 4));
        if (call_first) add_part(outer, Leaf, draw(1, 3));
        add_part(outer, Loop, inner);
        add_part(outer, Run, draw(0, 3));
        if (!call_first) add_part(outer, Leaf, draw(1, 3));
        add_part(inner, Run, draw(1, 5));
      end
      Exit: begin
        outer = add_loop(12, 40);
        low = draw(2, 4);
        inner = add_loop(low, low + draw(3, 5));
        add_part(outer, Run, draw(1, 4));
        add_part(outer, Loop, inner);
        add_part(outer, Run, draw(0, 4));
        add_part(inner, Run, draw(1, 4));
      end
    endcase
    low = draw(lows[outer], highs[outer]);
    lows[outer] = low;
    highs[outer] = low;
  endfunction

  // Full and Past are at the limit by micro-ops in variants 1 and 2 and by blocks in 3 and 4.
  function bit shape_fits(shape_t shape, int variant, output bit nest_fits);
    int records;
    int uops;
    measure_nest(shape == Short, records, uops);
    nest_fits = fits(records, uops);
    case (shape)
      Shared: begin
        bit [63:0] exit_end = after(edges[0]) - 1;
        return nest_fits && heads[1] / NestWindowBytes == exit_end / NestWindowBytes;
      end
      Short: return 1;
      Full: return variant <= 2 ? uops == 48 && records <= 16 : records == 16 && uops <= 48;
      Past: return variant <= 2 ? uops == 49 && records <= 16 : records == 17 && uops <= 48;
      default: return nest_fits;
    endcase
  endfunction

  function string describe_loop(int index);
    string trips;
    if (lows[index] == highs[index]) trips = $sformatf("%0d passes", lows[index]);
    else if (holds[index] == 0)
      trips = $sformatf("%0d to %0d passes drawn at every entry", lows[index], highs[index]);
    else
      trips = $sformatf("%0d to %0d passes drawn again after 2 to %0d entries", lows[index],
                        highs[index], holds[index]);
    return $sformatf("loop %0d %h to %h, %s", index, heads[index][47:0], edges[index][47:0],
                     trips);
  endfunction

  // A nest of a shape from a seed inside an endless loop, with a .bound file beside it: 85 when
  // the nest fits the loop buffer (one pass of the outer loop at the highest trip counts, or one
  // round of the endless loop for Short), else half the share of the span's trace entries that
  // are inner passes other than the first and the last of their entry.
  function bit gen_shaped(string dir, string name, shape_t shape, int variant, int unsigned seed,
                          int count, int from);
    int fd;
    int able;
    int records;
    int uops;
    int bound;
    bit nest_fits;
    bit found = 0;
    string line;
    string unit = shape == Short ? "a round" : "an outer pass";
    state = seed * 32'd2654435761 | 32'h1;
    for (int attempt = 0; attempt < 20000 && !found; attempt++) begin
      plan_shape(shape, variant);
      lay_nest();
      found = shape_fits(shape, variant, nest_fits);
    end
    if (!found) begin
      $display("ERROR nested loop program %s: no shape of its kind in 20000 draws", name);
      return 0;
    end
    measure_nest(shape == Short, records, uops);

    // one round past the count, so a taken transfer follows it
    while (pcs.size() <= count) walk_round();
    walk_round();
    cut_after_taken(count);
    able = 0;
    for (int i = from; i < count; i++) able += inner_body[i];
    bound = nest_fits ? 85 : 50 * able / (count - from);
    line = $sformatf("nested loop program %s:", name);
    foreach (heads[l]) line = {line, " ", describe_loop(l), ";"};
    foreach (parts[p])
      if (parts[p].kind == Leaf)
        line = {line, $sformatf(" call at %h to %h;", parts[p].first[47:0], parts[p].leaf[47:0])};
    $display("%s %s %0d blocks and %0d micro-ops, share bound %0d%%", line, unit, records, uops,
             bound);
    if (!write(dir, name)) return 0;
    fd = $fopen({dir, "/", name, ".bound"}, "w");
    $fwrite(fd, "%0d\n", bound);
    $fclose(fd);
    return 1;
  endfunction

endclass
