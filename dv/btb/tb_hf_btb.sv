`timescale 1ns / 1ps
`include "hf_defs.vh"

module tb_hf_btb;
  import hf_btb_tb_pkg::*;

  localparam int OffW = `HF_OFF_W;
  localparam int CfiW = `HF_CFI_W;
  localparam int WatchdogCycles = 60000;
  localparam int SweepCycles = 1024;
  localparam int Parcels = `HF_PARCELS;

  // parcels of the directed blocks; E halves the window
`ifdef HF_BUILD_E
  localparam bit [3:0] BranchA = 1, JumpA = 3, BranchB = 4, CutExit = 6, AfterCut = 5;
  localparam bit [3:0] JumpAfterCut = 5, ShortEnd = 2, RetAt = 2, AliasJump = 4;
`else
  localparam bit [3:0] BranchA = 2, JumpA = 6, BranchB = 8, CutExit = 13, AfterCut = 9;
  localparam bit [3:0] JumpAfterCut = 12, ShortEnd = 3, RetAt = 3, AliasJump = 8;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic sweep_valid;
  logic [9:0] sweep_idx;
  logic req_valid;
  addr_t req_pc;
  wire resp_hit;
  wire [1:0] resp_way;
  wire [Slots-1:0] resp_slot_valid;
  wire [Slots*OffW-1:0] resp_slot_off;
  wire [Slots*CfiW-1:0] resp_slot_cfi;
  wire [Slots-1:0] resp_slot_rvc;
  wire [Slots*VaW-1:0] resp_slot_target;
  wire [Slots-1:0] resp_slot_tway_valid;
  wire [Slots*2-1:0] resp_slot_tway;
  wire resp_ft_way_valid;
  wire [1:0] resp_ft_way;
  wire resp_cut;
  wire [MetaW-1:0] resp_meta;
  logic upd_valid;
  addr_t upd_pc;
  logic [OffW-1:0] upd_end;
  logic upd_taken;
  addr_t upd_target;
  logic [Slots-1:0] upd_pd_valid;
  logic [Slots*OffW-1:0] upd_pd_off;
  logic [Slots*CfiW-1:0] upd_pd_cfi;
  logic [Slots-1:0] upd_pd_rvc;
  logic [Slots*VaW-1:0] upd_pd_target;
  logic upd_next_way_valid;
  logic [1:0] upd_next_way;
  logic [MetaW-1:0] upd_meta;

  hf_btb u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweep_valid),
      .sweep_idx(sweep_idx),
      .req_valid(req_valid),
      .req_pc(req_pc),
      .resp_hit(resp_hit),
      .resp_way(resp_way),
      .resp_slot_valid(resp_slot_valid),
      .resp_slot_off(resp_slot_off),
      .resp_slot_cfi(resp_slot_cfi),
      .resp_slot_rvc(resp_slot_rvc),
      .resp_slot_target(resp_slot_target),
      .resp_slot_tway_valid(resp_slot_tway_valid),
      .resp_slot_tway(resp_slot_tway),
      .resp_ft_way_valid(resp_ft_way_valid),
      .resp_ft_way(resp_ft_way),
      .resp_cut(resp_cut),
      .resp_meta(resp_meta),
      .upd_valid(upd_valid),
      .upd_pc(upd_pc),
      .upd_end(upd_end),
      .upd_taken(upd_taken),
      .upd_target(upd_target),
      .upd_pd_valid(upd_pd_valid),
      .upd_pd_off(upd_pd_off),
      .upd_pd_cfi(upd_pd_cfi),
      .upd_pd_rvc(upd_pd_rvc),
      .upd_pd_target(upd_pd_target),
      .upd_next_way_valid(upd_next_way_valid),
      .upd_next_way(upd_next_way),
      .upd_meta(upd_meta)
  );

  btb_model model = new();
  btb_scoreboard board = new();

  int cycle = 0;
  int errors = 0;
  int bypass_reads = 0;

  // last prediction read of every window, for the training that follows it
  btb_read seen[addr_t];
  btb_read in_flight[2];
  btb_update pending;

  initial begin
    wait (cycle == WatchdogCycles);
    $fatal(1, "FAIL watchdog: %0d cycles", WatchdogCycles);
  end

  // reads of the set written in their cycle, which take the written entry
  always @(posedge clk) begin
    if (rst_n && req_valid && u_dut.write_valid_reg && u_dut.write_set_reg == set_of(req_pc))
      bypass_reads++;
  end

  // responses come two cycles after the read, which never sees an update of its own cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || sweep_valid) begin
      in_flight[0] = null;
      in_flight[1] = null;
    end else begin
      if (in_flight[1] != null) begin
        in_flight[1].meta = resp_meta;
        board.compare(in_flight[1], resp_hit, resp_way, resp_slot_valid, resp_slot_off,
                      resp_slot_cfi, resp_slot_rvc, resp_slot_target, resp_slot_tway_valid,
                      resp_slot_tway, resp_ft_way_valid, resp_ft_way, resp_cut);
        seen[{in_flight[1].pc[VaW-1:1], 1'b0}] = in_flight[1];
      end
      in_flight[1] = in_flight[0];
      in_flight[0] = null;
      if (req_valid) in_flight[0] = model.predict(req_pc, cycle);
      if (upd_valid) begin
        if (pending == null) board.fail("update accepted with nothing pending");
        else model.update(pending);
        pending = null;
      end
    end
  end

  task automatic idle_inputs();
    sweep_valid = 1'b0;
    sweep_idx = '0;
    req_valid = 1'b0;
    req_pc = '0;
    upd_valid = 1'b0;
    upd_pc = '0;
    upd_end = '0;
    upd_taken = 1'b0;
    upd_target = '0;
    upd_pd_valid = '0;
    upd_pd_off = '0;
    upd_pd_cfi = '0;
    upd_pd_rvc = '0;
    upd_pd_target = '0;
    upd_next_way_valid = 1'b0;
    upd_next_way = '0;
    upd_meta = '0;
  endtask

  task automatic reset_and_sweep();
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sweep_valid = 1'b1;
    for (int i = 0; i < SweepCycles; i++) begin
      sweep_idx = i[9:0];
      @(negedge clk);
    end
    sweep_valid = 1'b0;
    model.clear();
    model.writes = 0;
    model.allocations = 0;
    seen.delete();
  endtask

  // one prediction read
  task automatic read(addr_t pc);
    @(negedge clk);
    req_valid = 1'b1;
    req_pc = pc;
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic settle();
    repeat (3) @(negedge clk);
  endtask

  // a transfer reported by predecode
  typedef struct {
    bit [3:0] off;
    bit [2:0] cfi;
    bit rvc;
    addr_t target;
  } xfer_t;

  function automatic btb_update make_update(addr_t pc, bit [3:0] end_off, bit taken, addr_t target,
                                            xfer_t xfers[$], bit [1:0] next_way);
    btb_update u = new();
    addr_t key = {pc[VaW-1:1], 1'b0};
    u.pc = pc;
    u.end_off = end_off;
    u.taken = taken;
    u.target = target;
    for (int k = 0; k < Slots; k++) begin
      u.pd_valid[k] = k < xfers.size();
      u.pd_off[k] = k < xfers.size() ? xfers[k].off : 4'd0;
      u.pd_cfi[k] = k < xfers.size() ? xfers[k].cfi : `HF_CFI_NONE;
      u.pd_rvc[k] = k < xfers.size() ? xfers[k].rvc : 1'b0;
      u.pd_target[k] = k < xfers.size() ? xfers[k].target : '0;
    end
    u.next_way_valid = 1'b1;
    u.next_way = next_way;
    u.seen = seen.exists(key) ? seen[key] : null;
    return u;
  endfunction

  // an update is accepted at the next edge, and the task returns at the negedge after it
  task automatic wait_accept();
    @(negedge clk);
  endtask

  task automatic drive_update(btb_update u);
    upd_valid = 1'b1;
    upd_pc = u.pc;
    upd_end = u.end_off;
    upd_taken = u.taken;
    upd_target = u.target;
    for (int k = 0; k < Slots; k++) begin
      upd_pd_valid[k] = u.pd_valid[k];
      upd_pd_off[OffW*k+:OffW] = OffW'(u.pd_off[k]);
      upd_pd_cfi[3*k+:3] = u.pd_cfi[k];
      upd_pd_rvc[k] = u.pd_rvc[k];
      upd_pd_target[VaW*k+:VaW] = u.pd_target[k];
    end
    upd_next_way_valid = u.next_way_valid;
    upd_next_way = u.next_way;
    upd_meta = u.seen.meta;
    pending = u;
  endtask

  // predict the block's window, then train it with what that read returned
  task automatic train(addr_t pc, bit [3:0] end_off, bit taken, addr_t target, xfer_t xfers[$],
                       bit [1:0] next_way = 2'd1);
    btb_update u;
    read(pc);
    settle();
    u = make_update(pc, end_off, taken, target, xfers, next_way);
    @(negedge clk);
    drive_update(u);
    wait_accept();
    upd_valid = 1'b0;
  endtask

  function automatic xfer_t jal(bit [3:0] off, addr_t target);
    return '{off, `HF_CFI_JAL, 1'b0, target};
  endfunction

  function automatic xfer_t branch(bit [3:0] off, addr_t target);
    return '{off, `HF_CFI_BR, 1'b1, target};
  endfunction

  // read back every window and compare with the model
  task automatic read_all(addr_t pcs[$]);
    foreach (pcs[i]) read(pcs[i]);
    settle();
  endtask

  function automatic addr_t window_in_set(int set, int n);
    // distinct tags in one set: the low half of the tag fold steps, the high half stays zero
    return addr_t'(48'h0000_0000_0000 | (64'(set) << WinW) | (64'(n + 1) << TagLsb));
  endfunction

  task automatic finish_test(string name, int start);
    int now = board.errors;
    if (now == start) $display("PASS %s", name);
    else $display("FAIL %s: %0d mismatches", name, now - start);
  endtask

  // an update is seen by a read in the cycle after its acceptance and not by one in that cycle
  task automatic test_update_visibility();
    int start = board.errors;
    addr_t w = 48'h0000_8000_2000;
    addr_t t = 48'h0000_8000_3040;
    btb_update u;
    reset_and_sweep();
    read(w);
    settle();
    u = make_update(w, 4'd5, 1'b1, t, '{jal(4'd4, t)}, 2'd2);
    @(negedge clk);
    drive_update(u);
    req_valid = 1'b1;
    req_pc = w;
    @(negedge clk);
    upd_valid = 1'b0;
    @(negedge clk);
    req_valid = 1'b0;
    settle();
    finish_test("btb_update_visibility", start);
  endtask

  // five and more windows on one set: lowest invalid way first, then the round-robin pointer
  task automatic test_set_conflict();
    int start = board.errors;
    addr_t pcs[$];
    reset_and_sweep();
    for (int n = 0; n < 7; n++) begin
      pcs.push_back(window_in_set(37, n));
      train(pcs[n], 4'd5, 1'b1, 48'h0000_0010_0000 + 48'h40 * n, '{jal(4'd4, 48'h0000_0010_0000 + 48'h40 * n)});
      read_all(pcs);
    end
    if (model.allocations != 7) board.fail($sformatf("%0d allocations", model.allocations));
    finish_test("btb_set_conflict", start);
  endtask

  // a window re-trained after eviction comes back in the way the pointer names
  task automatic test_refill_after_eviction();
    int start = board.errors;
    addr_t pcs[$];
    reset_and_sweep();
    for (int n = 0; n < 5; n++) pcs.push_back(window_in_set(511, n));
    foreach (pcs[n]) train(pcs[n], 4'd1, 1'b1, 48'h0000_0020_0000, '{jal(4'd0, 48'h0000_0020_0000)});
    read_all(pcs);
    train(pcs[0], 4'd3, 1'b1, 48'h0000_0030_0000, '{jal(4'd2, 48'h0000_0030_0000)});
    read_all(pcs);
    finish_test("btb_refill_after_eviction", start);
  endtask

  // two transfers in one block, the cut, slots after the end, and an entry cleared
  task automatic test_block_rules();
    int start = board.errors;
    addr_t w = 48'h0000_8000_2000;
    addr_t t1 = 48'h0000_8000_3000;
    addr_t t2 = 48'h0000_8000_3100;
    addr_t t3 = 48'h0000_8000_3200;
    reset_and_sweep();
    // not-taken branch and taken jump
    train(w, JumpA + 4'd1, 1'b1, t2, '{branch(BranchA, t1), jal(JumpA, t2)});
    read_all('{w});
    // an exit after slot 1 cuts the entry
    train(w, CutExit, 1'b1, t3, '{branch(BranchA, t1), branch(BranchB, t2)});
    read_all('{w});
    // a not-taken block that ends at slot 1 keeps the cut
    train(w, BranchB, 1'b0, '0, '{branch(BranchA, t1), branch(BranchB, t2)}, 2'd2);
    read_all('{w});
    // the block after the cut learns the exit
    train(w + 2 * AfterCut, CutExit, 1'b1, t3, '{jal(JumpAfterCut, t3)});
    read_all('{w, w + 2 * AfterCut});
    // running to the last parcel not taken clears the cut
    train(w, LastParcel, 1'b0, '0, '{branch(BranchA, t1), branch(BranchB, t2)}, 2'd3);
    read_all('{w});
    // the slots after the end of a shorter block stay
    train(w, ShortEnd, 1'b1, t1, '{branch(BranchA, t1)});
    read_all('{w});
    // an indirect exit stores the final target
    train(w + 48'd2, RetAt + 4'd1, 1'b1, t1, '{'{RetAt, `HF_CFI_RET, 1'b0, 48'h0}});
    read_all('{w + 48'd2});
    // a not-taken block without a reported transfer clears the entry that named one
    train(w + 48'd2, LastParcel, 1'b0, '0, '{});
    read_all('{w, w + 48'd2});
    finish_test("btb_block_rules", start);
  endtask

  // windows that differ only above the tag fold alias to one entry
  task automatic test_partial_tag_alias();
    int start = board.errors;
    addr_t a = 48'h0000_1234_5660;
    addr_t b = a ^ (48'h1 << TagLsb) ^ (48'h1 << (TagLsb + 12));
    addr_t c = a ^ (48'h1 << 40);
    addr_t d = a ^ (48'h1 << TagLsb);
    reset_and_sweep();
    if (tag_of(a) != tag_of(b) || set_of(a) != set_of(b)) board.fail("alias addresses");
    train(a, AliasJump + 4'd1, 1'b1, 48'h0000_4000_0000, '{jal(AliasJump, 48'h0000_4000_0000)});
    // b and c hit the entry of a, and d has another tag
    read_all('{a, b, c, d});
    train(b, 4'd3, 1'b1, 48'h0000_4100_0000, '{jal(4'd2, 48'h0000_4100_0000)});
    read_all('{a, b, c, d});
    train(d, 4'd1, 1'b1, 48'h0000_4200_0000, '{jal(4'd0, 48'h0000_4200_0000)});
    read_all('{a, b, c, d});
    finish_test("btb_partial_tag_alias", start);
  endtask

  // Returns from two call sites in turn: a read in every cycle on two windows of one bank while
  // every training rewrites the return's target, each update seen by the reads that follow it.
  task automatic test_reads_beside_training();
    int start = board.errors;
    int bypass_before;
    int reads = 0;
    int updates = 0;
    addr_t ret_window = 48'h0000_8000_0400;
    addr_t call_window = 48'h0000_8000_0000;
    addr_t site[2] = '{48'h0000_8000_000a, 48'h0000_8000_0014};
    xfer_t ret = '{RetAt, `HF_CFI_RET, 1'b1, 48'h0};
    reset_and_sweep();
    train(ret_window, RetAt, 1'b1, site[0], '{ret});
    train(call_window, 4'd5, 1'b1, ret_window, '{'{4'd4, `HF_CFI_CALL, 1'b0, ret_window}});
    read_all('{ret_window, call_window});
    bypass_before = bypass_reads;
    fork
      begin
        repeat (400) begin
          @(negedge clk);
          req_valid = 1'b1;
          req_pc = reads % 2 ? call_window : ret_window;
          reads++;
        end
        @(negedge clk);
        req_valid = 1'b0;
      end
      begin
        repeat (4) @(negedge clk);
        // each update takes the site its prediction read did not hold, so it always writes
        repeat (300) begin
          btb_update u = make_update(ret_window, RetAt, 1'b1, site[0], '{ret}, 2'd1);
          if (u.seen.entry.slot[0].target == site[0]) begin
            u.target = site[1];
          end
          drive_update(u);
          wait_accept();
          updates++;
        end
        upd_valid = 1'b0;
      end
    join
    settle();
    read_all('{ret_window, call_window});
    if (bypass_reads == bypass_before) board.fail("no read met the write of its set");
    $display("  reads beside training: %0d reads, %0d updates, %0d reads of the set being written",
             reads, updates, bypass_reads - bypass_before);
    finish_test("btb_reads_beside_training", start);
  endtask

  // random reads and trainings over a few sets, every response checked; a block has up to four
  // transfers, predecode reports the first two, and the exit may lie after them
  task automatic test_random(int count);
    int start = board.errors;
    int cuts = 0;
    int clears = 0;
    addr_t pcs[$];
    reset_and_sweep();
    for (int n = 0; n < 24; n++)
      pcs.push_back(window_in_set(n % 3 * 200, n / 3) |
                    addr_t'($urandom % 3 == 0 ? 48'h1 << (TagLsb + 12) : 0));
    repeat (count) begin
      addr_t pc = pcs[$urandom % pcs.size()] | addr_t'(($urandom % (Parcels / 2)) * 2);
      bit [3:0] s = 4'(pc[OffW:1]);
      xfer_t all[$];
      xfer_t xfers[$];
      bit [3:0] end_off;
      bit taken;
      addr_t target = addr_t'({$urandom, $urandom}) & 48'h7fff_ffff_fffe;
      int n = $urandom % 5;
      int exit_at;
      int at = s;
      for (int k = 0; k < n && at <= LastParcel - 1; k++) begin
        xfer_t x;
        x.off = 4'(at + $urandom % (LastParcel - at));
        x.rvc = x.off == LastParcel ? 1'b1 : 1'($urandom % 2);
        x.cfi = $urandom % 2 ? `HF_CFI_BR : 3'(1 + $urandom % 6);
        x.target = x.cfi == `HF_CFI_BR || x.cfi == `HF_CFI_JAL || x.cfi == `HF_CFI_CALL ?
            addr_t'({$urandom, $urandom}) & 48'h7fff_ffff_fffe : '0;
        all.push_back(x);
        at = x.off + (x.rvc ? 1 : 2);
      end
      // the exit is a transfer, or none, or the end of slot 1 of a cut block not taken
      exit_at = all.size() == 0 ? -1 : int'($urandom % (all.size() + 1)) - 1;
      if (exit_at >= 0 && all[exit_at].cfi == `HF_CFI_BR && $urandom % 3 == 0) exit_at = -1;
      taken = exit_at >= 0;
      if (taken) begin
        end_off = all[exit_at].off + (all[exit_at].rvc ? 4'd0 : 4'd1);
        if (!(all[exit_at].cfi inside {`HF_CFI_BR, `HF_CFI_JAL, `HF_CFI_CALL}))
          all[exit_at].target = '0;
        else target = all[exit_at].target;
      end else if (all.size() >= 2 && $urandom % 3 == 0) begin
        end_off = all[1].off + (all[1].rvc ? 4'd0 : 4'd1);
      end else begin
        end_off = LastParcel;
      end
      for (int k = 0; k < all.size() && k < 2; k++) xfers.push_back(all[k]);
      if (taken && exit_at >= 2) cuts++;
      if (xfers.size() == 0 && !taken) clears++;
      train(pc, end_off, taken, target, xfers, 2'($urandom));
      if ($urandom % 4 == 0)
        read_all('{pcs[$urandom % pcs.size()] | addr_t'(($urandom % (Parcels / 2)) * 2)});
    end
    read_all(pcs);
    $display("  random: %0d writes, %0d allocations, %0d exits after slot 1, %0d blocks without transfers",
             model.writes, model.allocations, cuts, clears);
    finish_test("btb_random", start);
  endtask

  initial begin
    idle_inputs();
    test_update_visibility();
    test_set_conflict();
    test_refill_after_eviction();
    test_block_rules();
    test_partial_tag_alias();
    test_reads_beside_training();
    test_random(1500);
    $display("  %0d responses checked (%0d hits of cut entries, %0d slots with a target way)",
             board.checks, board.cut_hits, board.way_slots);
    if (board.errors != 0 || board.checks < 500) begin
      $display("FAIL tb_hf_btb: %0d mismatches, %0d checks", board.errors, board.checks);
      $fatal(1);
    end
    $display("PASS tb_hf_btb");
    $finish;
  end

endmodule
