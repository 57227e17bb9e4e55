package hf_progen_pkg;

  typedef enum int {
    ITEM_STRAIGHT,
    ITEM_IF,
    ITEM_IF_ELSE,
    ITEM_LOOP,
    ITEM_CALL,
    ITEM_ICALL,
    ITEM_SWITCH,
    ITEM_JUMP
  } item_kind_e;

  typedef enum int {
    COND_BIASED,
    COND_CORRELATED,
    COND_PATTERN
  } cond_kind_e;

  // register roles
  localparam string RegLcg = "s2";
  localparam string RegHistory = "s3";
  localparam string RegMultiplier = "s4";
  localparam string RegBudget = "s5";
  localparam string RegDepth = "s8";
  localparam string RegBuffer = "s9";
  localparam string RegLoop[2] = '{"s6", "s7"};
  localparam int LeafCount = 3;

  // x8 to x15 for compressed forms, then t3 to t6
  localparam string DataRegs[12] = '{
      "s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5", "t3", "t4", "t5", "t6"
  };

  // one control-flow construct of a function body
  class hf_progen_item;
    rand int unsigned kind_pick;
    rand int unsigned cond_pick;
    rand int unsigned bias_band;
    rand int unsigned length;
    rand int unsigned distance;
    rand int unsigned trips;
    rand bit data_trips;
    rand int unsigned straddle_pick;
    item_kind_e kind;
    cond_kind_e cond;
    int unsigned bias;
    bit straddle;
    int unsigned depth;
    bit may_call;

    constraint c_picks {
      kind_pick < 21;
      cond_pick < 10;
      bias_band < 7;
      straddle_pick < 4;
    }
    constraint c_length {length inside {[1 : 6]};}
    constraint c_distance {distance inside {[1 : 62]};}
    constraint c_trips {trips inside {[2 : 9]};}

    // weights 3 straight, 6 if, 4 if-else, 3 loop, 2 call, 1 indirect call, 1 switch, 1 jump
    function void post_randomize();
      if (kind_pick < 3) kind = ITEM_STRAIGHT;
      else if (kind_pick < 9) kind = ITEM_IF;
      else if (kind_pick < 13) kind = ITEM_IF_ELSE;
      else if (kind_pick < 16) kind = ITEM_LOOP;
      else if (kind_pick < 18) kind = ITEM_CALL;
      else if (kind_pick < 19) kind = ITEM_ICALL;
      else if (kind_pick < 20) kind = ITEM_SWITCH;
      else kind = ITEM_JUMP;
      if (kind == ITEM_LOOP && depth >= 2) kind = ITEM_IF;
      if ((kind == ITEM_CALL || kind == ITEM_ICALL) && !may_call) kind = ITEM_STRAIGHT;

      if (cond_pick < 5) cond = COND_BIASED;
      else if (cond_pick < 8) cond = COND_CORRELATED;
      else cond = COND_PATTERN;

      // strongly biased either way, or anywhere between
      if (bias_band < 2) bias = $urandom_range(1, 12);
      else if (bias_band < 5) bias = $urandom_range(13, 243);
      else bias = $urandom_range(244, 255);
      straddle = straddle_pick == 0;
    endfunction
  endclass

  // assembly text with the exact byte offset of every instruction
  class hf_progen_writer;
    string text[$];
    longint unsigned offset;
    bit rvc_on;
    int unsigned labels;
    int unsigned rvc_pct;
    int unsigned window_straddles;
    int unsigned line_straddles;
    int unsigned page_straddles;

    function new();
      offset = 0;
      rvc_on = 0;
      labels = 0;
      rvc_pct = 50;
      window_straddles = 0;
      line_straddles = 0;
      page_straddles = 0;
    endfunction

    function string new_label(string prefix);
      labels++;
      return $sformatf(".L%s%0d", prefix, labels);
    endfunction

    function void raw(string line);
      text.push_back(line);
    endfunction

    function void label(string name);
      text.push_back({name, ":"});
    endfunction

    function void put16(string insn);
      if (!rvc_on) text.push_back("  .option rvc");
      rvc_on = 1;
      text.push_back({"  ", insn});
      offset += 2;
    endfunction

    function void put32(string insn);
      if (rvc_on) text.push_back("  .option norvc");
      rvc_on = 0;
      if (offset % 32 == 30) window_straddles++;
      if (offset % 64 == 62) line_straddles++;
      if (offset % 4096 == 4094) page_straddles++;
      text.push_back({"  ", insn});
      offset += 4;
    endfunction

    // a page end is crossed by a 32-bit instruction wherever straight-line code reaches it
    function bit pick_wide();
      int unsigned page_offset;
      page_offset = offset % 4096;
      if (page_offset == 4094) return 1;
      if (page_offset >= 4064) return 0;
      return $urandom_range(99) >= rvc_pct;
    endfunction

    function string data_reg();
      return DataRegs[$urandom_range(11)];
    endfunction

    function string rvc_reg();
      return DataRegs[$urandom_range(7)];
    endfunction

    function string any_source();
      case ($urandom_range(13))
        12: return RegLcg;
        13: return RegHistory;
        default: return DataRegs[$urandom_range(11)];
      endcase
    endfunction

    function void op16();
      int signed imm;
      imm = $urandom_range(1, 31);
      if ($urandom_range(1)) imm = -imm;
      case ($urandom_range(11))
        0: put16($sformatf("c.addi %s, %0d", data_reg(), imm));
        1: put16($sformatf("c.li %s, %0d", data_reg(), imm));
        2: put16($sformatf("c.mv %s, %s", data_reg(), any_source()));
        3: put16($sformatf("c.add %s, %s", data_reg(), any_source()));
        4: put16($sformatf("c.slli %s, %0d", data_reg(), $urandom_range(1, 63)));
        5: put16($sformatf("c.srli %s, %0d", rvc_reg(), $urandom_range(1, 63)));
        6: put16($sformatf("c.andi %s, %0d", rvc_reg(), imm));
        7: put16($sformatf("c.xor %s, %s", rvc_reg(), rvc_reg()));
        8: put16($sformatf("c.sub %s, %s", rvc_reg(), rvc_reg()));
        9: put16($sformatf("c.addw %s, %s", rvc_reg(), rvc_reg()));
        10: put16($sformatf("c.sdsp %s, %0d(sp)", data_reg(), 8 * $urandom_range(3)));
        default: put16($sformatf("c.ldsp %s, %0d(sp)", data_reg(), 8 * $urandom_range(3)));
      endcase
    endfunction

    function void op32();
      int signed imm;
      imm = $urandom_range(2047);
      if ($urandom_range(1)) imm = -imm;
      case ($urandom_range(15))
        0: put32($sformatf("addi %s, %s, %0d", data_reg(), any_source(), imm));
        1: put32($sformatf("xori %s, %s, %0d", data_reg(), any_source(), imm));
        2: put32($sformatf("andi %s, %s, %0d", data_reg(), any_source(), imm));
        3: put32($sformatf("add %s, %s, %s", data_reg(), any_source(), any_source()));
        4: put32($sformatf("sub %s, %s, %s", data_reg(), any_source(), any_source()));
        5: put32($sformatf("or %s, %s, %s", data_reg(), any_source(), any_source()));
        6: put32($sformatf("srli %s, %s, %0d", data_reg(), any_source(), $urandom_range(63)));
        7: put32($sformatf("sllw %s, %s, %s", data_reg(), any_source(), any_source()));
        8: put32($sformatf("mul %s, %s, %s", data_reg(), any_source(), any_source()));
        9: put32($sformatf("lui %s, %0d", data_reg(), $urandom_range(1, 1048575)));
        10: put32($sformatf("addiw %s, %s, %0d", data_reg(), any_source(), imm));
        11: put32($sformatf("sltu %s, %s, %s", data_reg(), any_source(), any_source()));
        12: put32($sformatf("ld %s, %0d(%s)", data_reg(), 8 * $urandom_range(31), RegBuffer));
        13: put32($sformatf("sd %s, %0d(%s)", data_reg(), 8 * $urandom_range(31), RegBuffer));
        14: put32($sformatf("fmv.d.x ft%0d, %s", $urandom_range(3), any_source()));
        default: put32($sformatf("fadd.d ft%0d, ft%0d, ft%0d", $urandom_range(3), $urandom_range(3),
                                 $urandom_range(3)));
      endcase
    endfunction

    function void straight(int unsigned count);
      repeat (count) begin
        if (pick_wide()) op32();
        else op16();
      end
    endfunction

    // pad with compressed work so that the next 32-bit instruction crosses a window or line end
    function void pad_to_straddle();
      int unsigned period;
      period = $urandom_range(2) == 0 ? 64 : 32;
      while (offset % period != period - 2) op16();
    endfunction
  endclass

  class hf_progen;
    hf_progen_writer w;
    string rodata[$];
    int unsigned functions;
    int unsigned cost[];
    int unsigned function_bytes;
    int unsigned cost_cap;
    int unsigned current;
    longint unsigned function_start;
    int unsigned items_made;
    int unsigned loop_scale;

    function new(int unsigned function_count);
      w = new;
      functions = function_count;
      cost = new[function_count];
      function_bytes = 800;
      cost_cap = 1500;
      items_made = 0;
      loop_scale = 1;
    endfunction

    function string fname(int unsigned index);
      return $sformatf("gen_f%0d", index);
    endfunction

    function void load_address(string dest, string symbol);
      string lbl;
      lbl = w.new_label("pc");
      w.label(lbl);
      w.put32($sformatf("auipc %s, %%pcrel_hi(%s)", dest, symbol));
      w.put32($sformatf("addi %s, %s, %%pcrel_lo(%s)", dest, dest, lbl));
    endfunction

    // lui and addiw, so that the size is known
    function void load_imm(string dest, int unsigned value);
      int unsigned high;
      int signed low;
      high = (value + 32'h800) >> 12;
      low  = int'(value) - int'(high << 12);
      w.put32($sformatf("lui %s, %0d", dest, high & 32'hfffff));
      w.put32($sformatf("addiw %s, %s, %0d", dest, dest, low));
    endfunction

    // next value of the lcg, which drives every data-dependent branch
    function void step_lcg();
      w.put32($sformatf("mul %s, %s, %s", RegLcg, RegLcg, RegMultiplier));
      w.put32($sformatf("addi %s, %s, %0d", RegLcg, RegLcg, 2 * $urandom_range(1000) + 1));
    endfunction

    // condition into dest as zero or one
    function void condition(hf_progen_item item, string dest);
      case (item.cond)
        COND_BIASED: begin
          if ($urandom_range(1)) step_lcg();
          w.put32($sformatf("srli %s, %s, %0d", dest, RegLcg, $urandom_range(16, 52)));
          w.put32($sformatf("andi %s, %s, 255", dest, dest));
          w.put32($sformatf("sltiu %s, %s, %0d", dest, dest, item.bias));
          w.put32($sformatf("slli %s, %s, 1", RegHistory, RegHistory));
          w.put32($sformatf("or %s, %s, %s", RegHistory, RegHistory, dest));
        end
        COND_CORRELATED: begin
          w.put32($sformatf("srli %s, %s, %0d", dest, RegHistory, item.distance));
          if ($urandom_range(2) == 0) begin
            w.put32($sformatf("srli t2, %s, %0d", RegHistory, $urandom_range(1, 62)));
            w.put32($sformatf("xor %s, %s, t2", dest, dest));
          end
          w.put32($sformatf("andi %s, %s, 1", dest, dest));
        end
        default: begin
          // period-two or period-four pattern of the outer loop count
          w.put32($sformatf("andi %s, %s, %0d", dest, RegBudget, $urandom_range(1) ? 1 : 3));
          w.put32($sformatf("sltiu %s, %s, 1", dest, dest));
        end
      endcase
    endfunction

    function hf_progen_item new_item(int unsigned depth);
      hf_progen_item item;
      item = new;
      item.depth = depth;
      item.may_call = current + 1 < functions;
      if (!item.randomize()) $fatal(1, "progen: item randomization failed");
      items_made++;
      return item;
    endfunction

    function bit room();
      return w.offset - function_start < function_bytes;
    endfunction

    // a run of items; returns the largest number of instructions one pass can execute
    function int unsigned region(int unsigned depth, int unsigned count);
      int unsigned total;
      total = 0;
      for (int unsigned i = 0; i < count && room(); i++) total += construct(new_item(depth));
      return total;
    endfunction

    function int unsigned construct(hf_progen_item item);
      string skip;
      string merge;
      int unsigned inner;
      int unsigned other;
      case (item.kind)
        ITEM_STRAIGHT: begin
          w.straight(item.length);
          return item.length;
        end

        ITEM_IF: begin
          skip = w.new_label("skip");
          // short bodies may use a compressed branch on a5
          if (item.length <= 6 && $urandom_range(1)) begin
            condition(item, "a5");
            w.put16($sformatf("c.bnez a5, %s", skip));
            w.straight(item.length);
            w.label(skip);
            return item.length + 8;
          end
          condition(item, "t0");
          if (item.straddle) w.pad_to_straddle();
          w.put32($sformatf("bnez t0, %s", skip));
          inner = item.depth < 3 ? region(item.depth + 1, $urandom_range(1, 3)) : 0;
          w.straight(item.length);
          w.label(skip);
          return inner + item.length + 8;
        end

        ITEM_IF_ELSE: begin
          skip = w.new_label("else");
          merge = w.new_label("merge");
          condition(item, "t0");
          w.put32($sformatf("beqz t0, %s", skip));
          inner = item.depth < 3 ? region(item.depth + 1, $urandom_range(1, 2)) : 0;
          w.straight(item.length);
          if (item.straddle) w.pad_to_straddle();
          if (w.pick_wide()) w.put32($sformatf("j %s", merge));
          else w.put16($sformatf("c.j %s", merge));
          w.label(skip);
          other = item.depth < 3 ? region(item.depth + 1, $urandom_range(1, 2)) : 0;
          w.straight($urandom_range(1, 4));
          w.label(merge);
          return (inner > other ? inner : other) + item.length + 12;
        end

        ITEM_LOOP: begin
          string top;
          string counter;
          counter = RegLoop[item.depth];
          top = w.new_label("loop");
          if (item.data_trips) begin
            w.put32($sformatf("srli %s, %s, %0d", counter, RegLcg, $urandom_range(20, 50)));
            w.put32($sformatf("andi %s, %s, 7", counter, counter));
            w.put32($sformatf("addi %s, %s, 2", counter, counter));
          end else w.put32($sformatf("li %s, %0d", counter, item.trips));
          w.label(top);
          loop_scale *= item.data_trips ? 9 : item.trips;
          inner = region(item.depth + 1, $urandom_range(1, 3)) + item.length;
          loop_scale /= item.data_trips ? 9 : item.trips;
          w.straight(item.length);
          w.put32($sformatf("addi %s, %s, -1", counter, counter));
          if (item.straddle) w.pad_to_straddle();
          w.put32($sformatf("bnez %s, %s", counter, top));
          return (item.data_trips ? 9 : item.trips) * (inner + 2) + 3;
        end

        ITEM_CALL: begin
          int unsigned callee;
          // leaves linked through t0, and an indirect call with ra as both link and base
          case ($urandom_range(5))
            0: begin
              if (item.straddle) w.pad_to_straddle();
              w.put32($sformatf("jal t0, gen_leaf_t0_%0d", $urandom_range(LeafCount - 1)));
              return 12;
            end
            1: begin
              load_address("ra", $sformatf("gen_leaf_ra_%0d", $urandom_range(LeafCount - 1)));
              if (item.straddle) w.pad_to_straddle();
              w.put32("jalr ra, 0(ra)");
              return 14;
            end
            default: ;
          endcase
          callee = $urandom_range(current + 1, functions - 1);
          if (loop_scale * cost[callee] > cost_cap) return 0;
          if (item.straddle) w.pad_to_straddle();
          w.put32($sformatf("jal ra, %s", fname(callee)));
          return cost[callee] + 1;
        end

        ITEM_ICALL: begin
          string list;
          int unsigned worst;
          int unsigned callees[4];
          list = w.new_label("calls");
          worst = 0;
          foreach (callees[k]) begin
            callees[k] = $urandom_range(current + 1, functions - 1);
            if (cost[callees[k]] > worst) worst = cost[callees[k]];
          end
          if (loop_scale * worst > cost_cap) return 0;
          rodata.push_back("  .balign 8");
          rodata.push_back({list, ":"});
          foreach (callees[k]) rodata.push_back($sformatf("  .dword %s", fname(callees[k])));
          step_lcg();
          index_into(list);
          if (w.pick_wide()) w.put32("jalr ra, 0(t1)");
          else w.put16("c.jalr t1");
          return worst + 12;
        end

        ITEM_SWITCH: begin
          string list;
          string cases[4];
          list = w.new_label("cases");
          merge  = w.new_label("endsw");
          rodata.push_back("  .balign 8");
          rodata.push_back({list, ":"});
          foreach (cases[k]) begin
            cases[k] = w.new_label("case");
            rodata.push_back($sformatf("  .dword %s", cases[k]));
          end
          if ($urandom_range(1)) step_lcg();
          index_into(list);
          if (w.pick_wide()) w.put32("jalr zero, 0(t1)");
          else w.put16("c.jr t1");
          foreach (cases[k]) begin
            w.label(cases[k]);
            w.straight($urandom_range(1, 5));
            if (k != 3) begin
              if (w.pick_wide()) w.put32($sformatf("j %s", merge));
              else w.put16($sformatf("c.j %s", merge));
            end
          end
          w.label(merge);
          return 24;
        end

        default: begin
          // a forward jump over bytes that never execute
          skip = w.new_label("over");
          if (item.straddle) w.pad_to_straddle();
          if (w.pick_wide()) w.put32($sformatf("j %s", skip));
          else w.put16($sformatf("c.j %s", skip));
          w.raw($sformatf("  .fill %0d, 2, 0x%04x", item.length, 16'h0001));
          w.offset += 2 * item.length;
          w.label(skip);
          return 1;
        end
      endcase
    endfunction

    // t1 = list[(lcg >> k) & 3]
    function void index_into(string list);
      w.put32($sformatf("srli t0, %s, %0d", RegLcg, $urandom_range(20, 50)));
      w.put32("andi t0, t0, 3");
      w.put32("slli t0, t0, 3");
      load_address("t1", list);
      w.put32("add t1, t1, t0");
      w.put32("ld t1, 0(t1)");
    endfunction

    // start so that a prologue instruction crosses the next page end
    function void place_across_page();
      longint unsigned gap;
      gap = (2 * 4096 - 4 * $urandom_range(0, 3) - 2 - w.offset % 4096) % 4096;
      w.raw($sformatf("  .skip %0d", gap));
      w.offset += gap;
    endfunction

    // callees are generated first, so every call goes to a function of known cost
    function void make_function(int unsigned index);
      int unsigned body;
      current = index;
      w.raw("");
      if ($urandom_range(2) == 0) place_across_page();
      else if ($urandom_range(1)) begin
        w.raw("  .balign 4");
        w.offset = (w.offset + 3) & ~64'd3;
      end
      w.label(fname(index));
      function_start = w.offset;
      w.put32("addi sp, sp, -64");
      w.put32("sd ra, 56(sp)");
      w.put32($sformatf("sd %s, 48(sp)", RegLoop[0]));
      w.put32($sformatf("sd %s, 40(sp)", RegLoop[1]));
      body = region(0, 40);
      w.put32($sformatf("ld %s, 40(sp)", RegLoop[1]));
      w.put32($sformatf("ld %s, 48(sp)", RegLoop[0]));
      w.put32("ld ra, 56(sp)");
      w.put32("addi sp, sp, 64");
      if (w.pick_wide()) w.put32("jalr zero, 0(ra)");
      else w.put16("c.jr ra");
      cost[index] = body + 10;
    endfunction

    // recursion to the depth in s8, past the return stack
    function void make_recursion();
      string base;
      base = w.new_label("base");
      w.raw("");
      place_across_page();
      w.label("gen_recurse");
      w.put32("addi sp, sp, -64");
      w.put32("sd ra, 56(sp)");
      w.straight($urandom_range(1, 4));
      w.put32($sformatf("beqz %s, %s", RegDepth, base));
      w.put32($sformatf("addi %s, %s, -1", RegDepth, RegDepth));
      w.put32("jal ra, gen_recurse");
      w.put32($sformatf("addi %s, %s, 1", RegDepth, RegDepth));
      w.straight($urandom_range(1, 4));
      w.label(base);
      w.put32("ld ra, 56(sp)");
      w.put32("addi sp, sp, 64");
      w.put16("c.jr ra");
    endfunction

    // short leaves that return through t0 or ra
    function void make_leaves();
      for (int k = 0; k < LeafCount; k++) begin
        w.raw("");
        w.label($sformatf("gen_leaf_t0_%0d", k));
        w.straight($urandom_range(2, 8));
        if (w.pick_wide()) w.put32("jalr zero, 0(t0)");
        else w.put16("c.jr t0");
        w.raw("");
        w.label($sformatf("gen_leaf_ra_%0d", k));
        w.straight($urandom_range(2, 8));
        if (w.pick_wide()) w.put32("jalr zero, 0(ra)");
        else w.put16("c.jr ra");
      end
    endfunction

    function void make_program(longint unsigned seed_value, int unsigned budget);
      string loop;
      w.rvc_pct = $urandom_range(20, 70);
      w.raw("  .option norelax");
      w.raw("  .option norvc");
      w.raw("  .section .text.gen, \"ax\", @progbits");
      w.raw("  .balign 4096");
      w.raw("  .globl main");
      w.label("main");
      w.put32("addi sp, sp, -128");
      w.put32("sd ra, 120(sp)");
      foreach (DataRegs[i]) w.put32($sformatf("li %s, %0d", DataRegs[i], $urandom_range(2047)));
      load_imm(RegLcg, 32'(seed_value[30:0]) | 32'h1000);
      load_imm(RegMultiplier, 1103515245);
      w.put32($sformatf("li %s, 0", RegHistory));
      w.put32($sformatf("li %s, 0", RegBudget));
      load_address(RegBuffer, "gen_buffer");
      loop = w.new_label("outer");
      w.label(loop);
      w.put32($sformatf("addi %s, %s, 1", RegBudget, RegBudget));
      w.put32($sformatf("jal ra, %s", fname(0)));
      w.put32($sformatf("srli %s, %s, %0d", RegDepth, RegLcg, $urandom_range(20, 40)));
      w.put32($sformatf("andi %s, %s, 31", RegDepth, RegDepth));
      w.put32($sformatf("addi %s, %s, 20", RegDepth, RegDepth));
      w.put32("jal ra, gen_recurse");
      w.put32("csrr t0, minstret");
      load_imm("t1", budget);
      w.put32($sformatf("bltu t0, t1, %s", loop));
      w.put32("li a0, 0");
      w.put32("ld ra, 120(sp)");
      w.put32("addi sp, sp, 128");
      w.put32("ret");

      make_recursion();
      make_leaves();
      for (int i = int'(functions) - 1; i >= 0; i--) make_function(i);

      w.raw("");
      w.raw("  .section .rodata.gen, \"a\", @progbits");
      foreach (rodata[i]) w.raw(rodata[i]);
      w.raw("");
      w.raw("  .section .bss.gen, \"aw\", @nobits");
      w.raw("  .balign 8");
      w.raw("gen_buffer:");
      w.raw("  .zero 256");
    endfunction

    function bit write(string path);
      int fd;
      fd = $fopen(path, "w");
      if (fd == 0) return 0;
      foreach (w.text[i]) $fdisplay(fd, "%s", w.text[i]);
      $fclose(fd);
      return 1;
    endfunction
  endclass

endpackage
