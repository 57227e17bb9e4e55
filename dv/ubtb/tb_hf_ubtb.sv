`timescale 1ns / 1ps
`include "hf_defs.vh"

module tb_hf_ubtb;

  localparam int VaW = `HF_VA_W;
  localparam int Entries = `HF_UBTB_ENTRIES;
  localparam int WatchdogCycles = 100000;
  localparam int OffW = `HF_OFF_W;

  typedef logic [VaW-1:0] addr_t;

  typedef struct packed {
    bit [OffW-1:0] end_off;
    bit taken;
    addr_t target;
    bit [2:0] cfi;
    bit [1:0] hcnt;
    bit [1:0] hbits;
    bit way_valid;
    bit [1:0] way;
    bit has_br;
    bit has_ind;
    bit has_ret;
  } pred_t;

  // reference micro-BTB: tag of start address bits 24:1, lowest invalid victim, then round robin
  class ubtb_model;
    bit valid[Entries];
    bit [23:0] tag[Entries];
    pred_t pred[Entries];
    int rr;
    int allocations;

    function void reset();
      foreach (valid[i]) valid[i] = 0;
      rr = 0;
    endfunction

    function int find(addr_t pc);
      foreach (valid[i]) if (valid[i] && tag[i] == pc[24:1]) return i;
      return -1;
    endfunction

    function void write(addr_t pc, pred_t p);
      int at = find(pc);
      if (at < 0) begin
        for (int i = Entries - 1; i >= 0; i--) if (!valid[i]) at = i;
        if (at < 0) at = rr;
        rr = (rr + 1) % Entries;
        allocations++;
      end
      valid[at] = 1;
      tag[at] = pc[24:1];
      pred[at] = p;
    endfunction

    function void train_way(addr_t pc, bit [1:0] way);
      int at = find(pc);
      if (at < 0) return;
      pred[at].way_valid = 1;
      pred[at].way = way;
    endfunction
  endclass

  typedef struct {
    int cycle;
    addr_t pc;
    bit hit;
    pred_t pred;
  } lookup_t;

  // compares what the unit returned with what the model held in the same cycle
  class ubtb_scoreboard;
    mailbox #(lookup_t) expected;
    mailbox #(lookup_t) seen;
    int checks;
    int errors;

    function new();
      expected = new();
      seen = new();
    endfunction

    function void fail(string text);
      errors++;
      $display("  error: %s", text);
    endfunction

    task drain();
      lookup_t e;
      lookup_t s;
      while (seen.try_get(s)) begin
        if (!expected.try_get(e)) begin
          fail("lookup with no expectation");
          continue;
        end
        checks++;
        if (s.hit != e.hit) fail($sformatf("lookup %h in cycle %0d: hit %b, model %b", e.pc, e.cycle,
                                           s.hit, e.hit));
        else if (e.hit && s.pred != e.pred)
          fail($sformatf("lookup %h in cycle %0d: entry %p, model %p", e.pc, e.cycle, s.pred,
                         e.pred));
      end
    endtask
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic clear;
  logic lk_valid;
  addr_t lk_pc;
  wire lk_hit;
  wire [OffW-1:0] lk_end;
  wire lk_taken;
  wire [VaW-1:0] lk_target;
  wire [2:0] lk_cfi;
  wire [1:0] lk_hcnt;
  wire [1:0] lk_hbits;
  wire lk_way_valid;
  wire [1:0] lk_way;
  wire lk_has_br;
  wire lk_has_ind;
  wire lk_has_ret;
  logic wr_valid;
  addr_t wr_pc;
  pred_t wr;
  logic wt_valid;
  addr_t wt_pc;
  logic [1:0] wt_way;

  hf_ubtb u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .lk_valid(lk_valid),
      .lk_pc(lk_pc),
      .lk_hit(lk_hit),
      .lk_end(lk_end),
      .lk_taken(lk_taken),
      .lk_target(lk_target),
      .lk_cfi(lk_cfi),
      .lk_hcnt(lk_hcnt),
      .lk_hbits(lk_hbits),
      .lk_way_valid(lk_way_valid),
      .lk_way(lk_way),
      .lk_has_br(lk_has_br),
      .lk_has_ind(lk_has_ind),
      .lk_has_ret(lk_has_ret),
      .wr_valid(wr_valid),
      .wr_pc(wr_pc),
      .wr_end(wr.end_off),
      .wr_taken(wr.taken),
      .wr_target(wr.target),
      .wr_cfi(wr.cfi),
      .wr_hcnt(wr.hcnt),
      .wr_hbits(wr.hbits),
      .wr_way_valid(wr.way_valid),
      .wr_way(wr.way),
      .wr_has_br(wr.has_br),
      .wr_has_ind(wr.has_ind),
      .wr_has_ret(wr.has_ret),
      .wt_valid(wt_valid),
      .wt_pc(wt_pc),
      .wt_way(wt_way)
  );

  ubtb_model model = new();
  ubtb_scoreboard board = new();
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == WatchdogCycles);
    $fatal(1, "FAIL watchdog: %0d cycles", WatchdogCycles);
  end

  // Lookups answer from the entries at the start of the cycle. Writes, way training and clear
  // take effect at its end, and a write wins over way training of the same entry.
  int same_cycle_lookups = 0;
  int idle_checks = 0;
  always @(posedge clk) begin
    lookup_t s;
    lookup_t e;
    int at;
    if (rst_n && lk_valid) begin
      at = model.find(lk_pc);
      s.cycle = cycle;
      s.pc = lk_pc;
      s.hit = lk_hit;
      s.pred = '{lk_end, lk_taken, lk_target, lk_cfi, lk_hcnt, lk_hbits, lk_way_valid, lk_way,
                 lk_has_br, lk_has_ind, lk_has_ret};
      e = s;
      e.hit = at >= 0;
      e.pred = at >= 0 ? model.pred[at] : '0;
      board.seen.put(s);
      board.expected.put(e);
      if (clear || wr_valid || wt_valid) same_cycle_lookups++;
    end
    if (rst_n && !lk_valid) begin
      idle_checks++;
      if ({lk_hit, lk_end, lk_taken, lk_target, lk_cfi, lk_hcnt, lk_hbits, lk_way_valid, lk_way,
           lk_has_br, lk_has_ind, lk_has_ret} != 0)
        board.fail($sformatf("outputs not zero without a lookup in cycle %0d", cycle));
    end
    if (rst_n && clear) begin
      model.reset();
    end else if (rst_n) begin
      if (wt_valid) model.train_way(wt_pc, wt_way);
      if (wr_valid) model.write(wr_pc, wr);
    end
  end

  task automatic idle_inputs();
    clear = 1'b0;
    lk_valid = 1'b0;
    lk_pc = '0;
    wr_valid = 1'b0;
    wr_pc = '0;
    wr = '{default: '0};
    wt_valid = 1'b0;
    wt_pc = '0;
    wt_way = '0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    model.allocations = 0;
  endtask

  function automatic pred_t random_pred(bit has_br);
    pred_t p;
    p.taken = $urandom % 4 != 0 || !has_br;
    p.end_off = p.taken ? OffW'($urandom) : {OffW{1'b1}};
    p.target = p.taken ? addr_t'({$urandom, $urandom}) & 48'h0000_ffff_fffe : '0;
    p.cfi = p.taken ? 3'(1 + $urandom % 6) : `HF_CFI_NONE;
    p.hcnt = has_br ? 2'(1 + $urandom % 2) : 2'd0;
    p.hbits = p.hcnt == 2'd2 ? 2'($urandom) : p.hcnt == 2'd1 ? {1'b0, p.taken} : 2'd0;
    p.way_valid = $urandom % 2;
    p.way = 2'($urandom);
    p.has_br = has_br;
    p.has_ind = $urandom % 4 == 0;
    p.has_ret = $urandom % 4 == 0;
    return p;
  endfunction

  task automatic write(addr_t pc, pred_t p);
    @(negedge clk);
    idle_inputs();
    wr_valid = 1'b1;
    wr_pc = pc;
    wr = p;
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  task automatic lookup(addr_t pc);
    @(negedge clk);
    idle_inputs();
    lk_valid = 1'b1;
    lk_pc = pc;
    @(negedge clk);
    lk_valid = 1'b0;
  endtask

  task automatic lookup_all(addr_t pcs[$]);
    foreach (pcs[i]) lookup(pcs[i]);
    board.drain();
  endtask

  function automatic addr_t block(int n);
    return addr_t'(48'h0000_0080_0000 + n * 48'h62);
  endfunction

  task automatic finish_test(string name, int start);
    board.drain();
    if (board.errors == start) $display("PASS %s", name);
    else $display("FAIL %s: %0d mismatches", name, board.errors - start);
  endtask

  // 64 blocks fill the entries in order, then the round-robin pointer names the victims
  task automatic test_replacement();
    int start = board.errors;
    addr_t pcs[$];
    do_reset();
    for (int n = 0; n < Entries + 20; n++) pcs.push_back(block(n));
    for (int n = 0; n < Entries; n++) write(pcs[n], random_pred(1'b1));
    lookup_all(pcs);
    for (int n = Entries; n < Entries + 20; n++) begin
      write(pcs[n], random_pred(n % 2));
      lookup_all('{pcs[n-Entries], pcs[n-Entries+1], pcs[n]});
    end
    lookup_all(pcs);
    if (model.allocations != Entries + 20)
      board.fail($sformatf("%0d allocations", model.allocations));
    finish_test("ubtb_replacement", start);
  endtask

  // a block whose kinds change is rewritten in its own entry and takes no victim
  task automatic test_refresh();
    int start = board.errors;
    addr_t pcs[$];
    pred_t p;
    do_reset();
    for (int n = 0; n < Entries; n++) pcs.push_back(block(100 + n));
    for (int n = 0; n < Entries; n++) write(pcs[n], random_pred(1'b1));
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < Entries; n += 7) begin
        p = random_pred(round != 1);
        p.has_ind = round == 2;
        p.has_ret = round == 0;
        write(pcs[n], p);
      end
      lookup_all(pcs);
    end
    // the next allocation still evicts the first block written
    write(block(300), random_pred(1'b1));
    lookup_all('{pcs[0], pcs[1], block(300)});
    if (model.allocations != Entries + 1)
      board.fail($sformatf("%0d allocations after refresh", model.allocations));
    finish_test("ubtb_refresh_changed_kinds", start);
  endtask

  // bits above 24 and bit 0 are not in the tag, so such blocks share an entry
  task automatic test_alias_and_clear();
    int start = board.errors;
    addr_t a = 48'h0000_0123_4560;
    addr_t b = a | 48'h0000_7e00_0000;
    addr_t c = a ^ 48'h0000_0000_0002;
    do_reset();
    write(a, random_pred(1'b1));
    lookup_all('{a, b, c});
    write(b, random_pred(1'b0));
    lookup_all('{a, b, c});
    write(c, random_pred(1'b1));
    lookup_all('{a, b, c});
    // clear empties every entry
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    lookup_all('{a, b, c});
    write(a, random_pred(1'b1));
    lookup_all('{a, b, c});
    finish_test("ubtb_alias_and_clear", start);
  endtask

  // lookups in the cycle of a rewrite, an allocation, a way training and a clear
  task automatic test_same_cycle();
    int start = board.errors;
    addr_t a = block(500);
    addr_t b = block(501);
    do_reset();
    write(a, random_pred(1'b1));
    @(negedge clk);
    lk_valid = 1'b1;
    lk_pc = a;
    wr_valid = 1'b1;
    wr_pc = a;
    wr = random_pred(1'b0);
    @(negedge clk);
    lk_pc = b;
    wr_pc = b;
    wr = random_pred(1'b1);
    @(negedge clk);
    lk_pc = a;
    wr_valid = 1'b0;
    wt_valid = 1'b1;
    wt_pc = a;
    wt_way = 2'd3;
    @(negedge clk);
    lk_pc = b;
    wt_pc = b;
    wr_valid = 1'b1;
    wr_pc = b;
    wr = random_pred(1'b1);
    @(negedge clk);
    lk_pc = a;
    wt_valid = 1'b0;
    wr_valid = 1'b0;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
    idle_inputs();
    lookup_all('{a, b});
    finish_test("ubtb_same_cycle", start);
  endtask

  // random writes and lookups over more blocks than entries, a write and a lookup per cycle
  task automatic test_random(int count);
    int start = board.errors;
    addr_t pcs[$];
    do_reset();
    for (int n = 0; n < 90; n++) pcs.push_back(block(1000 + 3 * n) ^ addr_t'(n % 5 == 0 ? 48'h0100_0000 : 0));
    repeat (count) begin
      @(negedge clk);
      idle_inputs();
      lk_valid = $urandom % 4 != 0;
      lk_pc = pcs[$urandom % pcs.size()] | addr_t'(($urandom % 2) << 30);
      wr_valid = $urandom % 3 == 0;
      wr_pc = pcs[$urandom % pcs.size()];
      wr = random_pred($urandom % 2);
      wt_valid = $urandom % 3 == 0;
      wt_pc = $urandom % 4 == 0 ? wr_pc : $urandom % 2 ? lk_pc : pcs[$urandom % pcs.size()];
      wt_way = 2'($urandom);
    end
    @(negedge clk);
    idle_inputs();
    $display("  random: %0d allocations, %0d lookups with a write, way training or clear",
             model.allocations, same_cycle_lookups);
    finish_test("ubtb_random", start);
  endtask

  initial begin
    idle_inputs();
    test_replacement();
    test_refresh();
    test_alias_and_clear();
    test_same_cycle();
    test_random(20000);
    $display("  %0d lookups checked", board.checks);
    if (board.errors != 0 || board.checks < 10000) begin
      $display("FAIL tb_hf_ubtb: %0d mismatches, %0d checks", board.errors, board.checks);
      $fatal(1);
    end
    $display("PASS tb_hf_ubtb");
    $finish;
  end

endmodule
