`include "hf_defs.vh"

module tb_pred_models;
  import hf_tlm_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void expect_int(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $display("ERROR %s: %0d, expected %0d", what, got, want);
    end
  endfunction

  // statistical corrector
  task automatic check_sc();
    hf_sc_model sc = new();
    hf_sc_read r;
    va_t pc = 48'h0000_8000_1240;
    bit [26:0] folds = {9'h1a5, 9'h03c, 9'h111};
    int row;

    r = sc.predict(pc, folds);
    expect_int("sc initial sum", r.sum[0][0], 4);
    expect_int("sc initial flip", r.flip[0][0], 0);
    expect_int("sc initial theta", sc.theta, 32);
    row = (pc[11:5] ^ pc[18:12]) ^ 7'h11 ^ 7'((9'h111 >> 7) & 3);
    expect_int("sc row of S1", r.rows[1], row);

    // TAGE said not taken and was right: SC direction wrong, counters step down, TC up
    sc.update(r, 2'b01, 2'b00, 2'b00);
    expect_int("sc counter after one step", sc.ctr[0][r.rows[0]][0][0], -1);
    expect_int("sc other slot untouched", sc.ctr[0][r.rows[0]][0][1], 0);
    expect_int("sc tc after a wrong corrector", sc.tc, 1);
    r = sc.predict(pc, folds);
    expect_int("sc sum after one step", r.sum[0][0], -4);

    // a right corrector keeps training only while the sum is below theta
    repeat (20) begin
      r = sc.predict(pc, folds);
      sc.update(r, 2'b01, 2'b00, 2'b00);
    end
    expect_int("sc counter stops at theta", sc.ctr[1][r.rows[1]][0][0], -5);
    expect_int("sc tc unchanged while SC agrees with TAGE", sc.tc, 1);
    r = sc.predict(pc, folds);
    expect_int("sc sum past theta", r.sum[0][0], -36);

    // TAGE taken, sum strongly negative: SC reverses it
    expect_int("sc reverses taken", r.flip[1][0], 0);
    r = sc.predict(pc, folds);
    for (int j = 0; j < ScTables; j++) sc.ctr[j][r.rows[j]][1][0] = -20;
    r = sc.predict(pc, folds);
    expect_int("sc sum of outcome 1", r.sum[0][1], 4 * -39);
    expect_int("sc flips a taken TAGE prediction", r.flip[1][0], 1);

    // two updates of one row from reads made before either: the second steps the first's write
    sc.reset();
    begin
      hf_sc_read first;
      hf_sc_read second;
      first = sc.predict(pc, folds);
      second = sc.predict(pc, folds);
      sc.update(first, 2'b01, 2'b00, 2'b00);
      sc.update(second, 2'b01, 2'b00, 2'b00);
      expect_int("sc stale read steps the remembered row", sc.ctr[0][first.rows[0]][0][0], -2);
      expect_int("sc other slot kept from the remembered row", sc.ctr[0][first.rows[0]][0][1], 0);

      // eight writes of other rows push the row out, and the read value is stepped again
      for (int n = 1; n <= 8; n++) begin
        hf_sc_read other;
        other = sc.predict(pc + 48'(32 * n), folds);
        sc.update(other, 2'b01, 2'b00, 2'b00);
      end
      sc.update(second, 2'b01, 2'b00, 2'b00);
      expect_int("sc forgotten row stepped from the read", sc.ctr[0][first.rows[0]][0][0], -1);
      r = sc.predict(pc, folds);
      sc.reset();
      sc.update(r, 2'b01, 2'b00, 2'b00);
      expect_int("sc reset forgets the writes", sc.ctr[0][r.rows[0]][0][0], -2);
    end

    // theta steps after 32 wrong corrections from TC 0
    sc.reset();
    for (int n = 0; n < 32; n++) begin
      r = sc.predict(pc, folds);
      sc.update(r, 2'b01, 2'b00, 2'b00);
      for (int j = 0; j < ScTables; j++) sc.ctr[j][r.rows[j]][0][0] = 0;
    end
    expect_int("sc theta after TC overflow", sc.theta, 33);
    expect_int("sc tc after overflow", sc.tc, 0);
  endtask

  // loop predictor
  task automatic check_loop();
    hf_loop_model lp = new();
    hf_loop_lookup l;
    va_t pc = 48'h0000_8000_2000;
    bit [7:0] offsets = {4'd9, 4'd3};
    ptr_t ptr = 0;
    int trip = 6;
    int first;
    int second;

    // a loop branch at parcel 9 in slot 1, taken trip times and then not taken; TAGE always says taken
    l = lp.lookup(pc, offsets);
    expect_int("loop miss", l.hit, 0);
    lp.update(l, 2'b10, 2'b00, 2'b10);
    expect_int("loop allocation on a TAGE miss", lp.allocations, 1);
    expect_int("loop entry direction", lp.entries[0].dir, 1);
    expect_int("loop entry tag from the branch address", lp.entries[0].tag, 16'h5009);
    expect_int("loop pointer advanced", lp.pointer, 1);

    for (int round = 0; round < 5; round++) begin
      for (int n = 0; n <= trip; n++) begin
        bit y = n < trip;
        bit predicted;
        l = lp.lookup(pc, offsets);
        predicted = l.used[1] ? l.taken[1] : 1'b1;
        lp.spec_step(l, ptr, 2'b10, {predicted, 1'b0});
        lp.end_cycle();
        if (predicted != y) lp.repair(ptr, 0, 2'd1, {1'b0, y});
        if (round == 4) begin
          expect_int($sformatf("loop used in round 4 at %0d", n), l.used[1], 1);
          expect_int($sformatf("loop direction in round 4 at %0d", n), l.taken[1], y);
        end
        lp.update(l, 2'b10, {y, 1'b0}, 2'b10);
        lp.end_cycle();
        ptr = ptr_inc(ptr);
      end
    end
    expect_int("loop trip count", lp.entries[0].trip, trip);
    expect_int("loop confidence", lp.entries[0].conf, 3);

    // the same branch as slot 0 of a block that starts at parcel 5 hits the same entry
    l = lp.lookup(pc + 48'd10, {4'd12, 4'd9});
    expect_int("loop hit from another block", l.hit, 2'b01);
    expect_int("loop entry of another block", l.entry[0], 0);
    l = lp.lookup(pc + 48'h20, offsets);
    expect_int("loop miss in the next window", l.hit, 0);

    // a repair restores the checkpoint and steps with the corrected bit
    l = lp.lookup(pc, offsets);
    lp.spec_step(l, ptr, 2'b10, 2'b10);
    expect_int("loop spec after a step", lp.entries[0].spec, 1);
    lp.repair(ptr, 0, 2'd1, 2'b00);
    expect_int("loop spec after a not-taken repair", lp.entries[0].spec, 0);
    lp.repair(ptr, 0, 2'd1, 2'b01);
    expect_int("loop spec after a taken repair", lp.entries[0].spec, 1);
    lp.repair(ptr, 1, 2'd0, 2'b00);
    expect_int("loop spec after a restart", lp.entries[0].spec, lp.entries[0].iter);

    // a restart leaves the entry unclean and unused until a step to zero
    l = lp.lookup(pc, offsets);
    expect_int("loop unused after a restart", l.used[1], 0);
    lp.spec_step(l, ptr, 2'b10, 2'b00);
    lp.end_cycle();
    expect_int("loop clean after a step to zero", lp.entries[0].clean, 1);
    ptr = ptr_inc(ptr);

    // a branch at parcel 3 in slot 0 gets its own entry; both history slots then step
    l = lp.lookup(pc, offsets);
    lp.update(l, 2'b01, 2'b00, 2'b01);
    lp.end_cycle();
    expect_int("loop second allocation", lp.allocations, 2);
    first = 1;
    second = 0;
    expect_int("loop second entry tag", lp.entries[first].tag, 16'h5003);
    l = lp.lookup(pc, offsets);
    expect_int("loop both slots hit", l.hit, 2'b11);
    lp.spec_step(l, ptr, 2'b11, 2'b10);
    lp.end_cycle();
    expect_int("loop slot 0 entry stepped to zero", lp.entries[first].spec, 0);
    expect_int("loop slot 1 entry stepped", lp.entries[second].spec, 1);
    expect_int("loop slot 1 entry stepped by the block", lp.entries[second].last, ptr);
    l = lp.lookup(pc, offsets);
    lp.spec_step(l, ptr_inc(ptr), 2'b11, 2'b01);
    lp.end_cycle();
    expect_int("loop slot 0 entry stepped again", lp.entries[first].spec, 1);
    expect_int("loop slot 1 entry stepped to zero", lp.entries[second].spec, 0);
    expect_int("loop younger block clean", lp.entries[second].clean, 1);

    // a repair of the older block restores both records, each with its own history bit
    lp.repair(ptr, 0, 2'd2, 2'b11);
    expect_int("loop slot 0 repaired with bit 0", lp.entries[first].spec, 1);
    expect_int("loop slot 1 repaired with bit 1", lp.entries[second].spec, 1);
    expect_int("loop slot 1 last after the repair", lp.entries[second].last, ptr);
    expect_int("loop slot 0 clean after the repair", lp.entries[first].clean, 1);
    lp.repair(ptr, 0, 2'd1, 2'b00);
    expect_int("loop slot 0 repaired without bit 1", lp.entries[first].spec, 0);
    expect_int("loop slot 1 restored only", lp.entries[second].spec, 0);

    // slot 1 alone among the history bits records position 0
    l = lp.lookup(pc, offsets);
    lp.spec_step(l, ptr_inc(ptr), 2'b10, 2'b10);
    lp.end_cycle();
    lp.repair(ptr_inc(ptr), 0, 2'd1, 2'b01);
    expect_int("loop slot 1 at position 0", lp.entries[second].spec, 1);
    expect_int("loop slot 0 not recorded", lp.entries[first].spec, 0);

    // a used prediction that is wrong frees the entry
    lp.entries[second].spec = 0;
    l = lp.lookup(pc, offsets);
    expect_int("loop used again", l.used[1], 1);
    lp.update(l, 2'b10, 2'b00, 2'b10);
    expect_int("loop entry freed by a wrong used prediction", lp.entries[second].valid, 0);
  endtask

  // ITTAGE
  task automatic check_ittage();
    hf_ittage_model it = new();
    hf_ittage_read r;
    va_t pc = 48'h0000_8000_3040;
    va_t base = 48'h0000_8000_5000;
    va_t dest = 48'h0000_8000_6000;
    bit [IttTables*25-1:0] folds = '0;

    for (int i = 0; i < IttTables; i++) folds[25*i+:25] = 25'(i * 25'h0123457);
    r = it.predict(pc, folds, base);
    expect_int("ittage miss predicts the base", r.target, base);
    expect_int("ittage miss", r.hit, 0);
    void'(it.update(r, dest));
    expect_int("ittage allocates in I1", it.valid[0][r.rows[0]], 1);
    r = it.predict(pc, folds, base);
    expect_int("ittage provider", r.provider, 0);
    expect_int("ittage target from I1", r.target, dest);

    // a wrong provider with conf 0 allocates above and replaces its own target
    void'(it.update(r, base + 48'h40));
    expect_int("ittage second allocation", it.valid[1][r.rows[1]], 1);
    expect_int("ittage provider target replaced", it.target[0][r.rows[0]], base + 48'h40);
    r = it.predict(pc, folds, base);
    expect_int("ittage longer provider", r.provider, 1);
    void'(it.update(r, base + 48'h40));
    expect_int("ittage conf steps up", it.conf[1][r.rows[1]], 1);
    expect_int("ittage u unchanged when the alternate agrees", it.u[1][r.rows[1]], 0);
  endtask

  // return stack: live count, overflow and the empty stack
  task automatic check_ras();
    hf_ras_model ras = new();
    va_t top;
    bit live;
    bit sync;
    sync = ras.top(top, live);
    expect_int("ras empty after reset", live, 0);
    for (int n = 1; n <= 40; n++) ras.predict_op(ptr_t'(n), 1'b1, 1'b0, va_t'(48'h1000 + 4 * n));
    sync = ras.top(top, live);
    expect_int("ras live after 40 calls", live, 1);
    expect_int("ras top after 40 calls", top, 48'h1000 + 4 * 40);
    for (int n = 40; n >= 9; n--) begin
      sync = ras.top(top, live);
      expect_int($sformatf("ras return to call %0d", n), top, 48'h1000 + 4 * n);
      expect_int($sformatf("ras live at call %0d", n), live, 1);
      ras.predict_op(ptr_t'(100 - n), 1'b0, 1'b1, '0);
    end
    sync = ras.top(top, live);
    expect_int("ras empty once the held entries are popped", live, 0);
    ras.predict_op(ptr_t'(101), 1'b0, 1'b1, '0);
    ras.predict_op(ptr_t'(102), 1'b1, 1'b0, va_t'(48'h2000));
    sync = ras.top(top, live);
    expect_int("ras live after a call on an empty stack", live, 1);
    expect_int("ras top after a call on an empty stack", top, 48'h2000);
    // the last return from the stack turns into a plain block, which drops the younger ops
    ras.repair(ptr_t'(100 - 9), 1'b0, 1'b0, '0);
    sync = ras.top(top, live);
    expect_int("ras in sync", sync, 1);
    expect_int("ras live after the repair", live, 1);
    expect_int("ras top after the repair", top, 48'h1000 + 4 * 9);
    ras.reset();
    sync = ras.top(top, live);
    expect_int("ras empty after a clear", live, 0);
  endtask

  initial begin
    check_ras();
    check_sc();
    check_loop();
    check_ittage();
    $display("pred models: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "model self-test failed");
    $display("PASS tb_pred_models");
    $finish;
  end

endmodule
