`include "hf_defs.vh"

module tb_uopc_cache;

  localparam int VA_W = `HF_VA_W;
  localparam int OFF_W = `HF_OFF_W;
  localparam int UOPS = `HF_UC_BLOCK_UOPS;
  localparam int SLOT_W = `HF_UC_SLOT_W;
  localparam int WAY_W = `HF_UC_WAY_W;
  localparam int SET_W = `HF_UC_SET_W;

  typedef struct {
    logic [VA_W-1:0] va;
    logic [1:0] priv;
    logic [63:0] satp;
    int count;
    logic [OFF_W-1:0] block_end;
    logic skip;
    logic dangle;
    logic [15:0] cfi_end;
    logic jal_valid;
    logic [OFF_W-1:0] jal_end;
    logic [UOPS*SLOT_W-1:0] uops;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;
  logic [1:0] priv = 2'd3;
  logic [63:0] satp = '0;
  logic [VA_W-1:0] lk_va = '0;
  logic [OFF_W-1:0] lk_end = '0;
  wire lk_hit;
  wire [WAY_W-1:0] lk_way;
  wire lk_pair;
  wire [WAY_W-1:0] lk_pair_way;
  logic rd_valid = 1'b0;
  logic [SET_W-1:0] rd_set = '0;
  logic [WAY_W-1:0] rd_way = '0;
  logic rd_pair = 1'b0;
  logic [WAY_W-1:0] rd_pair_way = '0;
  logic [VA_W-1:0] cmp_va = '0;
  wire cmp_ok;
  wire [UOPS-1:0] cmp_mask;
  wire [UOPS*SLOT_W-1:0] cmp_uops;
  wire [OFF_W-1:0] cmp_end;
  wire cmp_skip;
  wire cmp_dangle;
  wire [15:0] cmp_cfi_end;
  wire cmp_jal_valid;
  wire [OFF_W-1:0] cmp_jal_end;
  logic redirect_valid = 1'b0;
  logic redirect_all = 1'b0;
  logic [`HF_FTQ_PTR_W-1:0] redirect_ptr = '0;
  logic fence_hold = 1'b0;
  logic fill_valid = 1'b0;
  logic [`HF_FTQ_PTR_W-1:0] fill_ptr = '0;
  logic [VA_W-1:0] fill_va = '0;
  logic [UOPS-1:0] fill_mask = '0;
  logic [UOPS*SLOT_W-1:0] fill_uops = '0;
  logic [OFF_W-1:0] fill_end = '0;
  logic fill_skip = 1'b0;
  logic fill_dangle = 1'b0;
  logic [15:0] fill_cfi_end = '0;
  logic fill_jal_valid = 1'b0;
  logic [OFF_W-1:0] fill_jal_end = '0;
  logic inv_all = 1'b0;
  wire ev_fill;

  always #5 clk = ~clk;

  hf_uopc_cache dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .priv(priv),
      .satp(satp),
      .lk_va(lk_va),
      .lk_end(lk_end),
      .lk_hit(lk_hit),
      .lk_way(lk_way),
      .lk_pair(lk_pair),
      .lk_pair_way(lk_pair_way),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_way(rd_way),
      .rd_pair(rd_pair),
      .rd_pair_way(rd_pair_way),
      .cmp_va(cmp_va),
      .cmp_ok(cmp_ok),
      .cmp_mask(cmp_mask),
      .cmp_uops(cmp_uops),
      .cmp_end(cmp_end),
      .cmp_skip(cmp_skip),
      .cmp_dangle(cmp_dangle),
      .cmp_cfi_end(cmp_cfi_end),
      .cmp_jal_valid(cmp_jal_valid),
      .cmp_jal_end(cmp_jal_end),
      .redirect_valid(redirect_valid),
      .redirect_all(redirect_all),
      .redirect_ptr(redirect_ptr),
      .redirect_mispred(1'b0),
      .fence_hold(fence_hold),
      .fill_valid(fill_valid),
      .fill_ptr(fill_ptr),
      .fill_va(fill_va),
      .fill_mask(fill_mask),
      .fill_uops(fill_uops),
      .fill_end(fill_end),
      .fill_skip(fill_skip),
      .fill_dangle(fill_dangle),
      .fill_cfi_end(fill_cfi_end),
      .fill_jal_valid(fill_jal_valid),
      .fill_jal_end(fill_jal_end),
      .inv_all(inv_all),
      .ev_fill(ev_fill)
  );

  int errors = 0;
  int hits = 0;
  int misses = 0;
  int aliases = 0;
  int pairs = 0;
  int after_hits = 0;
  int jump_hits = 0;
  int dropped_refills = 0;

  // data ways read and written in the current cycle, seen at the wrappers
  wire [5:0] data_re = {
    dut.g_way[5].u_data.re,
    dut.g_way[4].u_data.re,
    dut.g_way[3].u_data.re,
    dut.g_way[2].u_data.re,
    dut.g_way[1].u_data.re,
    dut.g_way[0].u_data.re
  };
  wire [5:0] data_we = {
    dut.g_way[5].u_data.we,
    dut.g_way[4].u_data.we,
    dut.g_way[3].u_data.we,
    dut.g_way[2].u_data.we,
    dut.g_way[1].u_data.we,
    dut.g_way[0].u_data.we
  };
  wire [5:0] data_same_row = {
    dut.g_way[5].u_data.raddr == dut.g_way[5].u_data.waddr,
    dut.g_way[4].u_data.raddr == dut.g_way[4].u_data.waddr,
    dut.g_way[3].u_data.raddr == dut.g_way[3].u_data.waddr,
    dut.g_way[2].u_data.raddr == dut.g_way[2].u_data.waddr,
    dut.g_way[1].u_data.raddr == dut.g_way[1].u_data.waddr,
    dut.g_way[0].u_data.raddr == dut.g_way[0].u_data.waddr
  };
  wire data_collide = |(data_re & data_we & data_same_row);

  // the newest fill of every block, keyed by context and start address
  block_t model[string];

  // the set of a block as the Interface document gives it
  function automatic logic [SET_W-1:0] set_of(logic [VA_W-1:0] va);
    return va[9:5] ^ {2'b00, va[4:2]};
  endfunction

  function automatic string key_of(logic [VA_W-1:0] va, logic [1:0] p, logic [63:0] s);
    return $sformatf("%0d_%h_%h", p, s[63:44], va);
  endfunction

  function automatic block_t random_block(logic [VA_W-1:0] va);
    block_t b;
    b.va = va;
    b.priv = priv;
    b.satp = satp;
    b.count = $urandom_range(1, UOPS);
    b.block_end = OFF_W'($urandom_range(va[4:1], 15));
    b.skip = va[4:1] == 4'd0 && $urandom_range(0, 1) == 0;
    b.dangle = $urandom_range(0, 3) == 0;
    b.cfi_end = 16'($urandom);
    b.jal_valid = $urandom_range(0, 1);
    b.jal_end = OFF_W'($urandom);
    for (int i = 0; i < UOPS * SLOT_W; i += 32) b.uops[i+:32] = $urandom;
    for (int i = b.count; i < UOPS; i++) b.uops[SLOT_W*i+:SLOT_W] = '0;
    return b;
  endfunction

  // fill port driven with one block
  task automatic drive_fill(block_t b);
    fill_valid = 1'b1;
    fill_va = b.va;
    fill_mask = UOPS'((32'd1 << b.count) - 1);
    fill_uops = b.uops;
    fill_end = b.block_end;
    fill_skip = b.skip;
    fill_dangle = b.dangle;
    fill_cfi_end = b.cfi_end;
    fill_jal_valid = b.jal_valid;
    fill_jal_end = b.jal_end;
  endtask

  // a line of the same block serves every lookup of a new fill when it has the same skip
  // flag and ends at or beyond the new end
  function automatic bit covers(block_t line, block_t b);
    return line.skip == b.skip && (line.block_end >= b.block_end || ends_at_jump(line));
  endfunction

  // The request is registered and written in the next cycle. A fill is dropped only when
  // the newest fill of its block covers it; that line may have been evicted since, which
  // this model does not follow.
  task automatic fill(block_t b);
    string key;
    bit written;
    key = key_of(b.va, b.priv, b.satp);
    @(negedge clk);
    drive_fill(b);
    #1;
    if (ev_fill) begin
      $display("ERROR fill of %h written in its request cycle", b.va);
      errors++;
    end
    @(posedge clk);
    #1;
    fill_valid = 1'b0;
    written = ev_fill;
    if (!written && enable && !(model.exists(key) && covers(model[key], b))) begin
      $display("ERROR fill of %h dropped, and no earlier fill of the block covers it", b.va);
      errors++;
    end
    @(posedge clk);
    if (written) model[key] = b;
  endtask

  // IF0 lookup, IF1 read, IF2 compare; returns the lookup hit and the full check
  task automatic access(input logic [VA_W-1:0] va, input logic [OFF_W-1:0] block_end,
                        output logic hit, output logic ok);
    @(negedge clk);
    lk_va = va;
    lk_end = block_end;
    #1;
    hit = lk_hit;
    rd_valid = lk_hit;
    rd_set = set_of(va);
    rd_way = lk_way;
    rd_pair = lk_pair;
    rd_pair_way = lk_pair_way;
    @(negedge clk);
    rd_valid = 1'b0;
    cmp_va = va;
    #1;
    ok = hit && cmp_ok;
  endtask

  // A block looked up in IF0, read in IF1 and compared in IF2 in every cycle, as a running
  // loop does, while the fill port takes one block of the list every gap cycles from cycle
  // first on. Every read must pass its compare with one of the lines in lines, and no fill
  // may write a row that is read in its cycle.
  task automatic run_loop(input string name, input logic [VA_W-1:0] va,
                          input logic [OFF_W-1:0] block_end, input block_t lines[$],
                          input block_t refills[$], input int first, input int gap,
                          input int cycles, output int fills);
    logic hit_q;
    logic [WAY_W-1:0] way_q;
    logic pair_q;
    logic [WAY_W-1:0] pair_way_q;
    logic read_q;
    int reads;
    int failed;
    int missed;
    int wrong;
    int collided;
    bit matched;
    hit_q = 1'b0;
    read_q = 1'b0;
    reads = 0;
    failed = 0;
    missed = 0;
    wrong = 0;
    collided = 0;
    fills = 0;
    for (int c = 0; c < cycles + 2; c++) begin
      @(negedge clk);
      cmp_va = va;
      rd_valid = hit_q;
      rd_set = set_of(va);
      rd_way = way_q;
      rd_pair = pair_q;
      rd_pair_way = pair_way_q;
      lk_va = va;
      lk_end = block_end;
      if (c >= first && c < cycles && (c - first) % gap == 0 && refills.size() > 0)
        drive_fill(refills.pop_front());
      else fill_valid = 1'b0;
      #1;
      if (read_q) begin
        reads++;
        matched = 0;
        foreach (lines[i]) if (line_matches(lines[i], va, block_end)) matched = 1;
        if (!cmp_ok) failed++;
        else if (!matched) wrong++;
      end
      if (ev_fill) fills++;
      if (data_collide) collided++;
      if (c < cycles && !lk_hit) missed++;
      read_q = rd_valid;
      hit_q = c < cycles && lk_hit;
      way_q = lk_way;
      pair_q = lk_pair;
      pair_way_q = lk_pair_way;
    end
    rd_valid = 1'b0;
    fill_valid = 1'b0;
    if (failed != 0 || wrong != 0 || missed != 0 || collided != 0 || reads != cycles) begin
      $display("ERROR %s: %0d reads in %0d cycles, %0d lookups missed, %0d compares failed, %0d lines wrong, %0d fills wrote a row being read",
               name, reads, cycles, missed, failed, wrong, collided);
      errors++;
    end
  endtask

  // a line whose last instruction is its first JAL or CALL serves any later block end
  function automatic bit ends_at_jump(block_t b);
    return b.jal_valid && b.jal_end == b.block_end && !b.dangle;
  endfunction

  // a block filled at parcel 0 that starts one parcel in also serves a block at parcel 1
  function automatic bit line_matches(block_t b, logic [VA_W-1:0] va, logic [OFF_W-1:0] block_end);
    bit after;
    after = b.va != va;
    if (b.block_end < block_end && !ends_at_jump(b)) return 0;
    if (cmp_mask != UOPS'((32'd1 << b.count) - 1) || cmp_end != b.block_end ||
        cmp_skip != (b.skip && !after) || cmp_dangle != b.dangle || cmp_cfi_end != b.cfi_end ||
        cmp_jal_valid != b.jal_valid || cmp_jal_end != b.jal_end)
      return 0;
    for (int i = 0; i < b.count; i++) if (cmp_uops[SLOT_W*i+:SLOT_W] != b.uops[SLOT_W*i+:SLOT_W]) return 0;
    return 1;
  endfunction

  task automatic check(logic [VA_W-1:0] va, logic [OFF_W-1:0] block_end);
    logic hit;
    logic ok;
    block_t candidates[$];
    string key;
    bit matched;
    bit after;
    after = 0;
    key = key_of(va, priv, satp);
    if (enable && model.exists(key)) candidates.push_back(model[key]);
    key = key_of(va - 2, priv, satp);
    if (enable && va[4:1] == 4'd1 && model.exists(key) && model[key].skip)
      candidates.push_back(model[key]);
    access(va, block_end, hit, ok);
    if (ok) begin
      hits++;
      matched = 0;
      foreach (candidates[i])
      if (line_matches(candidates[i], va, block_end)) begin
        matched = 1;
        if (candidates[i].va != va) after = 1;
      end
      if (candidates.size() == 0) begin
        $display("ERROR hit on %h, never filled in this context", va);
        errors++;
      end else if (!matched) begin
        $display("ERROR line delivered for %h (end %0d) matches no newest fill that covers it", va,
                 block_end);
        errors++;
      end else if (cmp_mask[UOPS-1:8] != 0) pairs++;
      if (matched && after) after_hits++;
      foreach (candidates[i])
      if (candidates[i].block_end < block_end && line_matches(candidates[i], va, block_end))
        jump_hits++;
    end else begin
      misses++;
      if (hit) aliases++;
    end
  endtask

  // every block that was just filled hits
  task automatic fill_and_hit(logic [VA_W-1:0] va);
    block_t b;
    logic hit;
    logic ok;
    b = random_block(va);
    fill(b);
    access(va, b.block_end, hit, ok);
    if (!ok) begin
      $display("ERROR block %h missed right after its fill", va);
      errors++;
    end
    check(va, OFF_W'($urandom_range(va[4:1], 15)));
  endtask

  logic [VA_W-1:0] pool[$];

  initial begin
    logic hit;
    logic ok;
    logic [VA_W-1:0] va;
    logic [VA_W-1:0] alias_va;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // random fills and lookups over a small pool, so sets overflow; some pairs of
    // addresses share a window at parcels 0 and 1
    for (int i = 0; i < 48; i++) begin
      va = {16'h0, 32'($urandom)};
      va[0] = 1'b0;
      va[9:5] = 5'($urandom_range(0, 3));
      if (i % 4 == 1) va[4:1] = 4'd0;
      pool.push_back(va);
      if (i % 4 == 1) pool.push_back(va + 2);
    end
    for (int n = 0; n < 3000; n++) begin
      va = pool[$urandom_range(0, pool.size() - 1)];
      case ($urandom_range(0, 9))
        0, 1, 2: fill_and_hit(va);
        default: check(va, OFF_W'($urandom_range(va[4:1], 15)));
      endcase
    end

    // a partial-tag alias with another full tag hits at lookup and fails the full check
    va = 48'h0000_1234_5640;
    alias_va = va ^ (48'h1 << 30) ^ (48'h1 << 10);
    fill_and_hit(va);
    begin
      block_t b;
      b = random_block(alias_va);
      access(alias_va, b.va[4:1], hit, ok);
      if (!hit || ok) begin
        $display("ERROR alias %h: lookup hit %b, full check %b (expected 1, 0)", alias_va, hit, ok);
        errors++;
      end

      // a fill of the alias that the held line covers is dropped as one of the same block
      b = model[key_of(va, priv, satp)];
      b.va = alias_va;
      @(negedge clk);
      drive_fill(b);
      @(negedge clk);
      fill_valid = 1'b0;
      #1;
      if (ev_fill) begin
        $display("ERROR alias %h: fill written over the line of %h that covers it", alias_va, va);
        errors++;
      end
      access(alias_va, b.block_end, hit, ok);
      if (!hit || ok) begin
        $display("ERROR alias %h after its fill: lookup hit %b, full check %b (expected 1, 0)",
                 alias_va, hit, ok);
        errors++;
      end
      check(va, va[4:1]);
    end

    // a change of privilege or address space misses
    priv = 2'd1;
    satp = {4'd8, 16'h0042, 44'h0};
    access(va, va[4:1], hit, ok);
    if (ok) begin
      $display("ERROR line of machine mode delivered under Sv39");
      errors++;
    end
    fill_and_hit(va);
    satp = {4'd8, 16'h0043, 44'h0};
    access(va, va[4:1], hit, ok);
    if (ok) begin
      $display("ERROR line of ASID 0x42 delivered under ASID 0x43");
      errors++;
    end
    priv = 2'd3;
    satp = '0;

    // a longer block replaces the short line of the same start
    va = 48'h0000_0000_8004;
    begin
      block_t b;
      b = random_block(va);
      b.block_end = 4'd5;
      fill(b);
      access(va, 4'd9, hit, ok);
      if (ok) begin
        $display("ERROR line ending at 5 delivered for a block ending at 9");
        errors++;
      end
      b = random_block(va);
      b.block_end = 4'd12;
      b.count = 12;
      for (int i = 12; i < UOPS; i++) b.uops[SLOT_W*i+:SLOT_W] = '0;
      fill(b);
      check(va, 4'd9);
      check(va, 4'd3);
    end

    // a line that ends at a jump serves a block predicted to the end of its window, and a
    // line that ends at a branch or after an earlier jump does not
    va = 48'h0000_0000_9108;
    begin
      block_t b;
      b = random_block(va);
      b.block_end = 4'd9;
      b.dangle = 1'b0;
      b.jal_valid = 1'b1;
      b.jal_end = 4'd9;
      fill(b);
      access(va, 4'd15, hit, ok);
      if (!ok) begin
        $display("ERROR line ending at a jump at 9 missed for a block ending at 15");
        errors++;
      end else if (!line_matches(b, va, 4'd15)) begin
        $display("ERROR line ending at a jump delivered with other contents");
        errors++;
      end else jump_hits++;
      va = 48'h0000_0000_9148;
      b = random_block(va);
      b.block_end = 4'd9;
      b.jal_valid = 1'b0;
      fill(b);
      access(va, 4'd15, hit, ok);
      if (hit || ok) begin
        $display("ERROR line ending at 9 without a jump hit for a block ending at 15");
        errors++;
      end
      va = 48'h0000_0000_9188;
      b = random_block(va);
      b.block_end = 4'd9;
      b.dangle = 1'b0;
      b.jal_valid = 1'b1;
      b.jal_end = 4'd6;
      fill(b);
      access(va, 4'd15, hit, ok);
      if (hit || ok) begin
        $display("ERROR line with a jump at 6 and its end at 9 hit for a block ending at 15");
        errors++;
      end
    end

    // a redirect that names or discards the block, or a fence, in the request cycle or the
    // write cycle cancels the fill; a redirect naming a younger block does not
    begin
      block_t b;
      int cancelled;
      int kind;
      bit late;
      cancelled = 0;
      for (int n = 0; n < 8; n++) begin
        kind = n % 4;
        late = n >= 4;
        va = 48'h0000_0000_a000 + 48'(n * 32);
        b = random_block(va);
        fill_ptr = 6'd20;
        @(negedge clk);
        drive_fill(b);
        if (late) begin
          @(posedge clk);
          #1;
          fill_valid = 1'b0;
        end
        redirect_valid = kind != 3;
        redirect_all = kind == 0;
        redirect_ptr = kind == 1 ? 6'd20 : kind == 2 ? 6'd22 : 6'd18;
        fence_hold = kind == 3;
        @(posedge clk);
        #1;
        fill_valid = 1'b0;
        redirect_valid = 1'b0;
        redirect_all = 1'b0;
        fence_hold = 1'b0;
        @(posedge clk);
        access(va, b.block_end, hit, ok);
        if (kind == 2 && !ok) begin
          $display("ERROR fill cancelled by a redirect naming a younger block");
          errors++;
        end else if (kind != 2 && (hit || ok)) begin
          $display("ERROR fill %0d written after a redirect or fence that drops it", n);
          errors++;
        end else if (kind != 2) cancelled++;
        if (kind == 2) model[key_of(b.va, b.priv, b.satp)] = b;
      end
      if (cancelled != 6) begin
        $display("ERROR %0d of 6 fills cancelled", cancelled);
        errors++;
      end
    end

    // fence invalidation
    @(negedge clk);
    inv_all = 1'b1;
    @(negedge clk);
    inv_all = 1'b0;
    model.delete();
    foreach (pool[i]) check(pool[i], pool[i][4:1]);

    // A running loop reads its blocks in every cycle while their copies still in the decoders
    // are filled. A copy that the line already covers is dropped, and no fill writes a row
    // that is read in its cycle, so every read passes.
    begin
      block_t a;
      block_t p;
      block_t short_line;
      block_t long_line;
      block_t n;
      block_t lines[$];
      block_t refills[$];
      logic [VA_W-1:0] ring[$];
      int fills;

      a = random_block(48'h0000_0000_c284);
      a.block_end = 4'd9;
      a.count = 6;
      for (int i = 6; i < UOPS; i++) a.uops[SLOT_W*i+:SLOT_W] = '0;
      fill(a);
      lines = {a};
      refills = {};
      for (int k = 0; k < 12; k++) begin
        n = a;
        if (k % 2 == 1) n.block_end = 4'd7;
        refills.push_back(n);
      end
      run_loop("one-block loop refilled", a.va, 4'd9, lines, refills, 0, 3, 40, fills);
      if (fills != 0) begin
        $display("ERROR one-block loop refilled: %0d fills of a block whose line covers them", fills);
        errors++;
      end
      dropped_refills += 12 - fills;

      p = random_block(48'h0000_0000_b280);
      p.skip = 1'b0;
      p.block_end = 4'd15;
      p.count = 12;
      for (int i = 12; i < UOPS; i++) p.uops[SLOT_W*i+:SLOT_W] = '0;
      fill(p);
      lines = {p};
      refills = {p, p, p, p, p, p, p, p};
      run_loop("two-way block refilled", p.va, 4'd11, lines, refills, 0, 2, 24, fills);
      if (fills != 0) begin
        $display("ERROR two-way block refilled: %0d fills of a block whose line covers them", fills);
        errors++;
      end
      dropped_refills += 8 - fills;

      // a longer copy replaces the line, in a way that is not being read
      short_line = random_block(48'h0000_0000_d288);
      short_line.block_end = 4'd5;
      short_line.count = 3;
      for (int i = 3; i < UOPS; i++) short_line.uops[SLOT_W*i+:SLOT_W] = '0;
      fill(short_line);
      long_line = random_block(short_line.va);
      long_line.block_end = 4'd12;
      long_line.count = 8;
      for (int i = 8; i < UOPS; i++) long_line.uops[SLOT_W*i+:SLOT_W] = '0;
      lines = {short_line, long_line};
      refills = {long_line};
      run_loop("longer copy beside its read", short_line.va, 4'd5, lines, refills, 6, 1, 16,
               fills);
      if (fills != 1) begin
        $display("ERROR longer copy beside its read: %0d fills, expected 1", fills);
        errors++;
      end
      model[key_of(long_line.va, long_line.priv, long_line.satp)] = long_line;
      check(long_line.va, 4'd12);

      // a new block of the set beside a read of another way
      n = random_block(48'h0000_0000_e286);
      n.count = 2;
      lines = {a};
      refills = {n};
      run_loop("new block beside the read", a.va, 4'd9, lines, refills, 4, 1, 12, fills);
      if (fills != 1) begin
        $display("ERROR new block beside the read: %0d fills, expected 1", fills);
        errors++;
      end
      model[key_of(n.va, n.priv, n.satp)] = n;
      check(n.va, n.block_end);
      check(a.va, 4'd9);
      check(p.va, 4'd11);

      // Set 21 full of one-way blocks, one of them read in every cycle while new blocks of
      // the set are filled. A fill whose round-robin victim is the way being read is dropped.
      for (int k = 0; k < 6; k++) begin
        n = random_block(48'h0000_0001_02a0 + 48'(k * 1024));
        n.count = 4;
        fill(n);
        ring.push_back(n.va);
      end
      lines = {model[key_of(ring[2], priv, satp)]};
      refills = {};
      for (int k = 0; k < 8; k++) begin
        n = random_block(48'h0000_0002_02a0 + 48'(k * 1024));
        n.count = 4;
        refills.push_back(n);
      end
      run_loop("full set, read beside evictions", ring[2], ring[2][4:1], lines, refills, 0, 3,
               26, fills);
      if (fills < 6 || fills > 7) begin
        $display("ERROR full set, read beside evictions: %0d of 8 fills written, expected 6 or 7",
                 fills);
        errors++;
      end
      dropped_refills += 8 - fills;
      check(ring[2], ring[2][4:1]);
    end

    // A two-way block filled again into one lower free way leaves no second way behind. Left
    // valid, that way would later be evicted with its old partner, by then a line of another
    // block. All blocks lie in set 13: pairs p and a, then c, c, d fill it and d's eviction
    // of p frees way 1, a is filled again into way 1, and e to h follow.
    begin
      block_t a;
      block_t n;
      block_t g;
      @(negedge clk);
      inv_all = 1'b1;
      @(negedge clk);
      inv_all = 1'b0;
      model.delete();
      for (int k = 0; k < 2; k++) begin
        n = random_block(48'h0000_0003_01a0 + 48'(k * 1024));
        n.skip = 1'b0;
        n.block_end = 4'd9;
        n.count = 12;
        fill(n);
        if (k == 1) a = n;
      end
      for (int k = 2; k < 5; k++) begin
        n = random_block(48'h0000_0003_01a0 + 48'(k * 1024));
        n.count = 4;
        fill(n);
      end
      a.block_end = 4'd13;
      a.count = 6;
      for (int i = 6; i < UOPS; i++) a.uops[SLOT_W*i+:SLOT_W] = '0;
      fill(a);
      for (int k = 5; k < 9; k++) begin
        n = random_block(48'h0000_0003_01a0 + 48'(k * 1024));
        n.count = 4;
        fill(n);
        if (k == 7) g = n;
      end
      access(g.va, g.block_end, hit, ok);
      if (!ok) begin
        $display("ERROR block %h lost its line to the eviction of a stale second way", g.va);
        errors++;
      end
    end

    // disabled: no hit, no fill
    enable = 1'b0;
    fill_and_hit_disabled : begin
      block_t b;
      b = random_block(pool[0]);
      fill(b);
      access(pool[0], pool[0][4:1], hit, ok);
      if (hit || ev_fill) begin
        $display("ERROR micro-op cache hit or filled while disabled");
        errors++;
      end
    end

    $display("tb_uopc_cache: %0d hits, %0d misses, %0d partial-tag aliases, %0d two-line hits, %0d hits at parcel 1 from a line that starts one parcel in, %0d hits past a line's end at a jump, %0d fills dropped beside running reads",
             hits, misses, aliases, pairs, after_hits, jump_hits, dropped_refills);
    if (hits < 500 || pairs < 50 || after_hits < 5 || jump_hits < 5) begin
      $display("ERROR too few hits to be a test");
      errors++;
    end
    if (errors == 0) $display("PASS tb_uopc_cache");
    else $fatal(1, "FAIL tb_uopc_cache: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "FAIL tb_uopc_cache: watchdog");
  end

endmodule
