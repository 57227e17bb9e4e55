`include "hf_defs.vh"

module tb_hf_ras;

  localparam int PTR_W = `HF_FTQ_PTR_W;
  localparam int IDX_W = `HF_FTQ_IDX_W;
  localparam int FTQ_DEPTH = `HF_FTQ_DEPTH;
  localparam int VA_W = `HF_VA_W;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_CYCLES = 50000;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [VA_W-1:0] addr_t;

  // expected top of a stack with no live entry
  localparam addr_t EMPTY = '1;

  typedef struct {
    ptr_t  ptr;
    logic  push;
    logic  pop;
    addr_t addr;
  } block_t;

  logic clk;
  logic rst_n = 1'b0;
  wire [VA_W-1:0] top_addr;
  wire top_live;
  logic op_valid;
  ptr_t op_ptr;
  logic op_push;
  logic op_pop;
  addr_t op_push_addr;
  logic rep_valid;
  logic rep_clear;
  ptr_t rep_ptr;
  logic rep_push;
  logic rep_pop;
  addr_t rep_push_addr;
  logic cm_valid;
  logic cm_clear;
  logic cm_push;
  logic cm_pop;
  addr_t cm_push_addr;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hf_ras dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_addr(top_addr),
      .top_live(top_live),
      .op_valid(op_valid),
      .op_ptr(op_ptr),
      .op_push(op_push),
      .op_pop(op_pop),
      .op_push_addr(op_push_addr),
      .rep_valid(rep_valid),
      .rep_clear(rep_clear),
      .rep_ptr(rep_ptr),
      .rep_push(rep_push),
      .rep_pop(rep_pop),
      .rep_push_addr(rep_push_addr),
      .cm_valid(cm_valid),
      .cm_clear(cm_clear),
      .cm_push(cm_push),
      .cm_pop(cm_pop),
      .cm_push_addr(cm_push_addr)
  );

  // blocks that have passed f2 and are not committed, oldest first
  block_t inflight[$];
  ptr_t next_ptr;
  int errors = 0;
  int test_errors;
  int cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("FAIL watchdog: %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  function automatic ptr_t ptr_inc(ptr_t p);
    if (p[IDX_W-1:0] == IDX_W'(FTQ_DEPTH - 1)) return {~p[PTR_W-1], {IDX_W{1'b0}}};
    return {p[PTR_W-1], p[IDX_W-1:0] + 1'b1};
  endfunction

  function automatic addr_t call_addr(int n);
    return addr_t'(64'h0000_4000_0000 + n * 64'h104);
  endfunction

  task automatic idle_inputs();
    op_valid = 1'b0;
    op_push = 1'b0;
    op_pop = 1'b0;
    rep_valid = 1'b0;
    rep_clear = 1'b0;
    rep_push = 1'b0;
    rep_pop = 1'b0;
    cm_valid = 1'b0;
    cm_clear = 1'b0;
    cm_push = 1'b0;
    cm_pop = 1'b0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    inflight.delete();
    next_ptr = '0;
  endtask

  task automatic expect_top(string what, addr_t expected);
    if (expected == EMPTY && top_live !== 1'b0) begin
      $display("  mismatch %s: top %h live, expected an empty stack", what, top_addr);
      test_errors++;
    end else if (expected != EMPTY && (top_live !== 1'b1 || top_addr !== expected)) begin
      $display("  mismatch %s: top %h live %b, expected %h", what, top_addr, top_live, expected);
      test_errors++;
    end
  endtask

  // one block at f2: the top seen by it is checked before its op is applied
  task automatic f2_block(logic push, logic pop, addr_t addr, addr_t expected, string what);
    block_t b;
    @(negedge clk);
    idle_inputs();
    expect_top(what, expected);
    op_valid = 1'b1;
    op_ptr = next_ptr;
    op_push = push;
    op_pop = pop;
    op_push_addr = addr;
    b.ptr = next_ptr;
    b.push = push;
    b.pop = pop;
    b.addr = addr;
    inflight.push_back(b);
    next_ptr = ptr_inc(next_ptr);
    @(posedge clk);
    #1 idle_inputs();
  endtask

  task automatic commit_oldest();
    block_t b;
    b = inflight.pop_front();
    @(negedge clk);
    idle_inputs();
    cm_valid = 1'b1;
    cm_push = b.push;
    cm_pop = b.pop;
    cm_push_addr = b.addr;
    @(posedge clk);
    #1 idle_inputs();
  endtask

  // repair block at position k of the in-flight list, keeping it with a corrected op
  task automatic repair(int k, logic push, logic pop, addr_t addr);
    @(negedge clk);
    idle_inputs();
    rep_valid = 1'b1;
    rep_ptr = inflight[k].ptr;
    rep_push = push;
    rep_pop = pop;
    rep_push_addr = addr;
    inflight[k].push = push;
    inflight[k].pop = pop;
    inflight[k].addr = addr;
    while (inflight.size() > k + 1) void'(inflight.pop_back());
    next_ptr = ptr_inc(inflight[k].ptr);
    @(posedge clk);
    #1 idle_inputs();
    // no op while the top is searched
    @(posedge clk);
    #1;
  endtask

  task automatic finish_test(string name);
    if (test_errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d mismatches", name, test_errors);
    errors += test_errors;
  endtask

  // nested calls and returns, committing as they go
  task automatic test_nested();
    test_errors = 0;
    do_reset();
    f2_block(1, 0, call_addr(1), EMPTY, "first call");
    f2_block(1, 0, call_addr(2), call_addr(1), "second call");
    f2_block(1, 0, call_addr(3), call_addr(2), "third call");
    commit_oldest();
    f2_block(0, 1, '0, call_addr(3), "return to third");
    f2_block(0, 0, '0, call_addr(2), "plain block");
    f2_block(1, 0, call_addr(4), call_addr(2), "call after return");
    commit_oldest();
    commit_oldest();
    f2_block(0, 1, '0, call_addr(4), "return to fourth");
    f2_block(0, 1, '0, call_addr(2), "return to second");
    f2_block(0, 1, '0, call_addr(1), "return to first");
    while (inflight.size() > 0) commit_oldest();
    @(negedge clk);
    expect_top("empty stack", EMPTY);
    finish_test("ras_nested");
  endtask

  // 33 nested calls overwrite the oldest entry, and the return reaching it finds no live entry
  task automatic test_overflow(bit commit_calls);
    test_errors = 0;
    do_reset();
    for (int n = 1; n <= 33; n++) begin
      f2_block(1, 0, call_addr(n), n == 1 ? EMPTY : call_addr(n - 1), "call");
      if (commit_calls) commit_oldest();
    end
    for (int n = 33; n >= 2; n--) begin
      f2_block(0, 1, '0, call_addr(n), "return");
      if (commit_calls || inflight.size() > 40) commit_oldest();
    end
    f2_block(0, 1, '0, EMPTY, "return reaching the overwritten entry");
    f2_block(0, 1, '0, EMPTY, "return past the overwritten entry");
    f2_block(1, 0, call_addr(40), EMPTY, "call after the stack emptied");
    f2_block(0, 1, '0, call_addr(40), "return to it");
    while (inflight.size() > 0) commit_oldest();
    finish_test(commit_calls ? "ras_overflow_committed" : "ras_overflow_speculative");
  endtask

  // a younger redirect, then an older one
  task automatic test_nested_repair();
    test_errors = 0;
    do_reset();
    f2_block(1, 0, call_addr(10), EMPTY, "call x");
    f2_block(1, 0, call_addr(11), call_addr(10), "call y");
    f2_block(0, 1, '0, call_addr(11), "return y");
    f2_block(1, 0, call_addr(12), call_addr(10), "call z");
    f2_block(0, 1, '0, call_addr(12), "return z");
    f2_block(1, 0, call_addr(13), call_addr(10), "call w");
    // the block of call z was a return
    repair(3, 0, 1, '0);
    @(negedge clk);
    expect_top("after younger repair", EMPTY);
    // the block of call y was a plain block
    repair(1, 0, 0, '0);
    @(negedge clk);
    expect_top("after older repair", call_addr(10));
    f2_block(0, 1, '0, call_addr(10), "return x on the repaired path");
    f2_block(0, 0, '0, EMPTY, "below the stack");
    // the return of x turns into a call, in the cycle its older neighbour commits
    @(negedge clk);
    idle_inputs();
    rep_valid = 1'b1;
    rep_ptr = inflight[2].ptr;
    rep_push = 1'b1;
    rep_push_addr = call_addr(14);
    cm_valid = 1'b1;
    cm_push = inflight[0].push;
    cm_pop = inflight[0].pop;
    cm_push_addr = inflight[0].addr;
    inflight[2].push = 1'b1;
    inflight[2].pop = 1'b0;
    inflight[2].addr = call_addr(14);
    void'(inflight.pop_back());
    void'(inflight.pop_front());
    next_ptr = ptr_inc(inflight[1].ptr);
    @(posedge clk);
    #1 idle_inputs();
    @(posedge clk);
    #1;
    @(negedge clk);
    expect_top("repair with a commit", call_addr(14));
    while (inflight.size() > 0) commit_oldest();
    @(negedge clk);
    expect_top("all committed", call_addr(14));
    finish_test("ras_nested_repair");
  endtask

  // a redirect of a block reached through 40 uncommitted pushes
  task automatic test_deep_repair();
    test_errors = 0;
    do_reset();
    for (int n = 1; n <= 40; n++)
      f2_block(1, 0, call_addr(n), n == 1 ? EMPTY : call_addr(n - 1), "call");
    // block 36 was a return: 35 pushes and a pop leave the 34th call on top
    repair(35, 0, 1, '0);
    @(negedge clk);
    expect_top("deep repair", call_addr(34));
    f2_block(0, 1, '0, call_addr(34), "return after deep repair");
    // pushes 33 to 35 overwrote the entries of the first three calls, which are no longer live
    for (int n = 33; n >= 2; n--) begin
      f2_block(0, 1, '0, n > 3 ? call_addr(n) : EMPTY, "return");
      if (inflight.size() > 40) commit_oldest();
    end
    f2_block(0, 1, '0, EMPTY, "return reaching the overwritten entry");
    while (inflight.size() > 0) commit_oldest();
    finish_test("ras_deep_repair");
  endtask

  // speculative calls past a full committed stack, repaired younger first and then older
  task automatic test_overflow_repair();
    test_errors = 0;
    do_reset();
    for (int n = 1; n <= 30; n++) begin
      f2_block(1, 0, call_addr(n), n == 1 ? EMPTY : call_addr(n - 1), "committed call");
      commit_oldest();
    end
    // calls 32 to 40 wrap and overwrite the entries of calls 1 to 8
    for (int n = 31; n <= 40; n++) f2_block(1, 0, call_addr(n), call_addr(n - 1), "speculative call");
    // call 38 was a return, then call 33 was a plain block
    repair(7, 0, 1, '0);
    @(negedge clk);
    expect_top("after the younger repair", call_addr(36));
    repair(2, 0, 0, '0);
    @(negedge clk);
    expect_top("after the older repair", call_addr(32));
    // the repaired path returns through every entry, the restored ones included
    for (int n = 32; n >= 1; n--) begin
      f2_block(0, 1, '0, call_addr(n), "return after the repair");
      if (inflight.size() > 40) commit_oldest();
    end
    f2_block(0, 1, '0, EMPTY, "return below the stack");
    while (inflight.size() > 0) commit_oldest();
    @(negedge clk);
    expect_top("all committed", EMPTY);
    finish_test("ras_overflow_repair");
  endtask

  // a redirect that discards the block it names, in the cycle of a commit, over a wrapped stack
  task automatic test_discard_with_commit();
    test_errors = 0;
    do_reset();
    for (int n = 1; n <= 36; n++) f2_block(1, 0, call_addr(n), n == 1 ? EMPTY : call_addr(n - 1), "call");
    for (int n = 0; n < 20; n++) commit_oldest();
    f2_block(0, 1, '0, call_addr(36), "return");
    f2_block(0, 1, '0, call_addr(35), "return");
    // the block of call 24 is discarded with everything younger while call 21 commits
    @(negedge clk);
    idle_inputs();
    rep_valid = 1'b1;
    rep_ptr = inflight[3].ptr;
    cm_valid = 1'b1;
    cm_push = inflight[0].push;
    cm_pop = inflight[0].pop;
    cm_push_addr = inflight[0].addr;
    next_ptr = inflight[3].ptr;
    while (inflight.size() > 4) void'(inflight.pop_back());
    void'(inflight.pop_back());
    void'(inflight.pop_front());
    @(posedge clk);
    #1 idle_inputs();
    @(posedge clk);
    #1;
    @(negedge clk);
    expect_top("after the discard", call_addr(23));
    // calls 33 to 36 were discarded, so the entries of calls 1 to 4 are intact
    for (int n = 23; n >= 1; n--) begin
      f2_block(0, 1, '0, call_addr(n), "return after the discard");
      if (inflight.size() > 40) commit_oldest();
    end
    while (inflight.size() > 0) commit_oldest();
    finish_test("ras_discard_with_commit");
  endtask

  // pops on an empty stack are not remembered, and a clear empties a live stack
  task automatic test_empty();
    test_errors = 0;
    do_reset();
    f2_block(0, 1, '0, EMPTY, "return after reset");
    f2_block(0, 1, '0, EMPTY, "second return after reset");
    f2_block(1, 0, call_addr(1), EMPTY, "first call after underflow");
    f2_block(1, 0, call_addr(2), call_addr(1), "second call");
    commit_oldest();
    f2_block(0, 1, '0, call_addr(2), "return to second");
    f2_block(0, 1, '0, call_addr(1), "return to first");
    f2_block(0, 1, '0, EMPTY, "return on the emptied stack");
    // a repair of the last return restores the stack it saw
    repair(inflight.size() - 1, 0, 0, '0);
    @(negedge clk);
    expect_top("repaired return below the stack", EMPTY);
    repair(inflight.size() - 2, 0, 0, '0);
    @(negedge clk);
    expect_top("repaired return to first", call_addr(1));
    f2_block(1, 0, call_addr(3), call_addr(1), "call before the clear");
    @(negedge clk);
    idle_inputs();
    rep_valid = 1'b1;
    rep_clear = 1'b1;
    inflight.delete();
    next_ptr = '0;
    @(posedge clk);
    #1 idle_inputs();
    f2_block(0, 1, '0, EMPTY, "return after a clear");
    while (inflight.size() > 0) commit_oldest();
    @(negedge clk);
    expect_top("all committed", EMPTY);
    finish_test("ras_empty");
  endtask

  // random traffic, checked against the reference in the bound checker
  task automatic test_random();
    bit repaired = 0;
    int reps = 0;
    int ops = 0;
    int commits = 0;
    test_errors = 0;
    do_reset();
    repeat (RANDOM_CYCLES) begin
      int dice;
      @(negedge clk);
      idle_inputs();
      dice = int'($urandom % 100);
      if (dice < 4 && inflight.size() > 0) begin
        int k = int'($urandom % inflight.size());
        int kind = int'($urandom % 4);
        rep_valid = 1'b1;
        rep_ptr = inflight[k].ptr;
        rep_push = kind == 1;
        rep_pop = kind == 2;
        rep_push_addr = addr_t'({$urandom, $urandom});
        inflight[k].push = rep_push;
        inflight[k].pop = rep_pop;
        inflight[k].addr = rep_push_addr;
        while (inflight.size() > k + 1) void'(inflight.pop_back());
        next_ptr = ptr_inc(inflight[k].ptr);
        // the block itself is discarded and its pointer reused
        if (kind == 3) begin
          next_ptr = inflight[k].ptr;
          void'(inflight.pop_back());
        end
        reps++;
      end else if (dice == 5) begin
        rep_clear = 1'b1;
        inflight.delete();
      end else if (dice < 60 && inflight.size() < FTQ_DEPTH && !repaired) begin
        block_t b;
        int kind = int'($urandom % 8);
        b.ptr = next_ptr;
        b.push = kind < 3;
        b.pop = kind >= 3 && kind < 6;
        b.addr = addr_t'({$urandom, $urandom});
        op_valid = 1'b1;
        op_ptr = b.ptr;
        op_push = b.push;
        op_pop = b.pop;
        op_push_addr = b.addr;
        inflight.push_back(b);
        next_ptr = ptr_inc(next_ptr);
        ops++;
      end
      if (!rep_clear && inflight.size() > 0 && (!op_valid || inflight.size() > 1) &&
          $urandom % 100 < 45) begin
        block_t b = inflight.pop_front();
        cm_valid = 1'b1;
        cm_push = b.push;
        cm_pop = b.pop;
        cm_push_addr = b.addr;
        commits++;
      end
      repaired = rep_valid && !rep_clear;
      @(posedge clk);
      #1 idle_inputs();
    end
    $display("  random: %0d ops, %0d repairs, %0d commits", ops, reps, commits);
    if (ops < RANDOM_CYCLES / 4 || reps < RANDOM_CYCLES / 50) test_errors++;
    finish_test("ras_random");
  endtask

  initial begin
    idle_inputs();
    op_ptr = '0;
    rep_ptr = '0;
    op_push_addr = '0;
    rep_push_addr = '0;
    cm_push_addr = '0;
    test_nested();
    test_empty();
    test_overflow(1'b1);
    test_overflow(1'b0);
    test_nested_repair();
    test_deep_repair();
    test_overflow_repair();
    test_discard_with_commit();
    test_random();
    if (errors != 0) begin
      $display("FAIL tb_hf_ras: %0d mismatches", errors);
      $fatal(1);
    end
    $display("PASS tb_hf_ras");
    $finish;
  end

endmodule
