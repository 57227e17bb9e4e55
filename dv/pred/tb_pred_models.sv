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

  // statistical corrector; P's folds of T1 to T3 are 9 bits wide, E's 8
  task automatic check_sc(hf_pred_build build);
    hf_sc_model sc = new(build);
    hf_sc_read r;
    va_t pc = 48'h0000_8000_1240;
    bit [(ScTables-1)*TageRowW-1:0] folds = '0;
    int fold_values[3] = '{'h111, 'h03c, 'h1a5};
    int row;

    foreach (fold_values[j])
      folds[TageRowW*j+:TageRowW] = TageRowW'(fold_values[j] & ((1 << build.row_width) - 1));
    r = sc.predict(pc, folds);
    expect_int("sc initial sum", r.sum[0][0], 4);
    expect_int("sc initial flip", r.flip[0][0], 0);
    expect_int("sc initial theta", sc.theta, 32);
    if (build.row_width == 9) row = (pc[11:5] ^ pc[18:12]) ^ 7'h11 ^ 7'((9'h111 >> 7) & 3);
    else row = (pc[10:4] ^ pc[17:11]) ^ 7'h11 ^ 7'((8'h11 >> 7) & 1);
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

    // two updates of one row from reads made before either: the second steps the first's write.
    // Windows further on (32 bytes each, 16 apart in E) fall into other rows.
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
  // The loop branch lies at parcel 9 (P) or 5 (E) and a second branch at parcel 3. Their tags
  // are p[16:1] ^ p[32:17] of the branch address p, 0x8000_2012 or 0x8000_200a and 0x8000_2006.
  task automatic check_loop();
    hf_loop_model lp = new();
    hf_loop_lookup l;
    va_t pc = 48'h0000_8000_2000;
    int far = Parcels == 16 ? 9 : 5;
    bit [2*OffW-1:0] offsets = {OffW'(far), OffW'(3)};
    ptr_t ptr = 0;
    int trip = 6;
    int first;
    int second;

    // a loop branch in slot 1, taken trip times and then not taken; TAGE always says taken
    l = lp.lookup(pc, offsets);
    expect_int("loop miss", l.hit, 0);
    lp.update(l, 2'b10, 2'b00, 2'b10);
    expect_int("loop allocation on a TAGE miss", lp.allocations, 1);
    expect_int("loop entry direction", lp.entries[0].dir, 1);
    expect_int("loop entry tag from the branch address", lp.entries[0].tag,
               Parcels == 16 ? 16'h5009 : 16'h5005);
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

    // the same branch as slot 0 of a block that starts at parcel 5 (P) or 1 (E) hits the same entry
    l = lp.lookup(pc + 48'(2 * (far - 4)), {OffW'(Parcels == 16 ? 12 : 7), OffW'(far)});
    expect_int("loop hit from another block", l.hit, 2'b01);
    expect_int("loop entry of another block", l.entry[0], 0);
    l = lp.lookup(pc + 48'(Parcels * 2), offsets);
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
    bit [IttSize*25-1:0] folds = '0;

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

  // sizes of the build against the requirements' table of each build
  task automatic check_sizes(hf_pred_build build);
    int lengths[$];
    int widths[$];
    if (build.name == "E") begin
      lengths = '{4, 13, 40, 128};
      widths = '{8, 9, 10, 11};
      expect_int("E tagged tables", build.tage_tables, 4);
      expect_int("E ITTAGE tables", build.ittage_tables, 0);
      expect_int("E tagged rows", build.tage_rows, 256);
      expect_int("E index fold width", build.row_width, 8);

      // bimodal 16,384, tagged 512 x (13 + 14 + 15 + 16), corrector 4 x 128 x 24,
      // loop 32 x 62, so 60,352 bits and 2^14 counters
      expect_int("E gshare storage", build.storage_bits(), 16384 + 512 * 58 + 12288 + 1984);
      expect_int("E gshare index bits", build.gshare_index_bits(), 14);
    end else begin
      lengths = '{4, 8, 17, 35, 72, 150, 310, 640};
      widths = '{8, 9, 9, 10, 11, 11, 12, 13};
      expect_int("P tagged tables", build.tage_tables, 8);
      expect_int("P ITTAGE tables", build.ittage_tables, 5);
      expect_int("P gshare storage", build.storage_bits(), 16384 + 1024 * 123);
      expect_int("P gshare index bits", build.gshare_index_bits(), 16);
    end
    foreach (lengths[i]) begin
      expect_int($sformatf("%s history length of T%0d", build.name, i + 1), build.hist_len[i],
                 lengths[i]);
      expect_int($sformatf("%s tag width of T%0d", build.name, i + 1), build.tag_width[i],
                 widths[i]);
    end
  endtask

  // Folds, rows and tags of the four E tables for one history, path and block, worked by hand
  // from the index and tag rules. The history holds h[k] for k in {0, 3, 4, 12, 13, 39, 127,
  // 128}, so h[4], h[13], h[40] and h[128] test the length of each table. The start address
  // has start[3:1] = 5, so a[15:13] = 5 and b = 0x800_0b24.
  task automatic check_build_e(hf_pred_build build);
    hf_hist hist = new();
    hf_folds folds = new(build);
    hf_tage_model tage = new(build);
    hf_sc_model sc = new(build);
    hf_tage_read r;
    va_t start = 48'h0000_8000_124a;
    va_t pc = build.address(start);
    int set_bits[8] = '{0, 3, 4, 12, 13, 39, 127, 128};
    int idx_fold[4] = '{'h09, 'h09, 'ha9, 'h29};
    int tag_fold1[4] = '{'h09, 'h011, 'h215, 'h01f};
    int tag_fold2[4] = '{'h09, 'h009, 'h009, 'h295};
    int rows[4] = '{'h25, 'he0, 'he0, 'h60};
    int tags[4] = '{'h3f, 'h127, 'h123, 'h611};
    int allocated;

    expect_int("E block address", pc, 48'h0000_8000_b24a);
    if (hf_pred_build::native().name == "E")
      expect_int("E block address is the package's", block_address(start), pc);
    hist.clear();
    foreach (set_bits[n]) hist.dirs[set_bits[n]] = 1'b1;
    hist.path = 16'ha5c3;
    folds.compute(hist);
    for (int i = 0; i < 4; i++) begin
      expect_int($sformatf("E index fold of T%0d", i + 1), folds.idx[TageRowW*i+:TageRowW],
                 idx_fold[i]);
      expect_int($sformatf("E tag fold of T%0d", i + 1), folds.tag1[TagMax*i+:TagMax], tag_fold1[i]);
      expect_int($sformatf("E second tag fold of T%0d", i + 1), folds.tag2[TagMax*i+:TagMax],
                 tag_fold2[i]);
    end
    if (TageTables > 4)
      expect_int("E folds of absent tables", folds.idx >> (4 * TageRowW), 0);

    // p8 is 0x03 for T1, 0xc6 for T2 and 0x66 above, b[7:0] ^ b[15:8] is 0x2f
    r = tage.predict(pc, folds.idx, folds.tag1, folds.tag2, folds.path);
    for (int i = 0; i < 4; i++) begin
      expect_int($sformatf("E row of T%0d", i + 1), r.rows[i], rows[i]);
      expect_int($sformatf("E tag of T%0d", i + 1), r.tags[i], tags[i]);
    end
    expect_int("E bimodal row", r.bim_row, 'hb24);
    expect_int("E no provider after reset", r.provider[0], -1);

    // the corrector tables take the index folds of T1 to T3
    begin
      hf_sc_read c = sc.predict(pc, folds.idx[(ScTables-1)*TageRowW-1:0]);
      expect_int("E row of S0", c.rows[0], 'h32);
      expect_int("E row of S1", c.rows[1], 'h3b);
      expect_int("E row of S2", c.rows[2], 'h3b);
      expect_int("E row of S3", c.rows[3], 'h1a);
    end

    // a wrong bimodal prediction allocates in T1; a wrong T4, the last table, allocates nowhere
    void'(tage.update(r, 2'b01, 2'b01));
    expect_int("E allocation in T1", tage.tag[0][rows[0]][0], tags[0]);
    allocated = tage.allocations;
    tage.reset();
    tage.tag[3][rows[3]][0] = TagMax'(tags[3]);
    tage.ctr[3][rows[3]][0] = 3'd2;
    tage.u[3][rows[3]][0] = 2'd1;
    r = tage.predict(pc, folds.idx, folds.tag1, folds.tag2, folds.path);
    expect_int("E provider T4", r.provider[0], 3);
    void'(tage.update(r, 2'b01, 2'b01));
    expect_int("E no allocation above T4", tage.allocations, allocated);
    expect_int("E no failure above T4", tage.alloc_failures, 0);
    expect_int("E T4 counter stepped", tage.ctr[3][rows[3]][0], 3);

    // start 0x7fff_e00e has start[15:13] = start[3:1] = 7, so a[15:13] = 0 and b = 0x7ff_f000;
    // with no history and no path every row is b[7:0] ^ b[15:8] = 0xf0 and every tag 0
    start = 48'h0000_7fff_e00e;
    pc = build.address(start);
    expect_int("E block address with a cleared fold", pc, 48'h0000_7fff_000e);
    hist.clear();
    folds.compute(hist);
    tage.reset();
    r = tage.predict(pc, folds.idx, folds.tag1, folds.tag2, folds.path);
    for (int i = 0; i < 4; i++) begin
      expect_int($sformatf("E row of T%0d without history", i + 1), r.rows[i], 'hf0);
      expect_int($sformatf("E tag of T%0d without history", i + 1), r.tags[i], 0);
    end
    expect_int("E bimodal row at b[11:0] = 0", r.bim_row, 0);
    expect_int("E row of S0 at b[13:7]", sc.predict(pc, '0).rows[0], 'h60);

    // a path of all ones enters T1 in its four low bits only: p8 = 0x0f
    hist.path = 16'hffff;
    folds.compute(hist);
    r = tage.predict(pc, folds.idx, folds.tag1, folds.tag2, folds.path);
    expect_int("E row of T1 with a four-bit path", r.rows[0], 'hff);
    expect_int("E row of T2 with a 13-bit path", r.rows[1], 'hf0 ^ ('hff ^ 'h1f));
    expect_int("E row of T3 with a full path", r.rows[2], 'hf0);
  endtask

  // BTB sets and tags of E from the start address, whose parcel the block address would move
  // into bits 15:13: the set is start[13:4] ^ {start[3:1], 7'b0}, the tag start[25:14] ^
  // start[37:26]
  task automatic check_btb_e();
    expect_int("E BTB set of 0x8000_124a", hf_btb_model::set_of(48'h0000_8000_124a), 'h3a4);
    expect_int("E BTB tag of 0x8000_124a", hf_btb_model::tag_of(48'h0000_8000_124a), 'h020);
    expect_int("E BTB set of 0x7fff_e00e", hf_btb_model::set_of(48'h0000_7fff_e00e), 'h180);
    expect_int("E BTB tag of 0x7fff_e00e", hf_btb_model::tag_of(48'h0000_7fff_e00e), 'hfe0);
  endtask

  // exit targets at F2 from a trained BTB entry: an indirect jump takes its slot target when the
  // build has no ITTAGE, a return the live stack top, else the slot target as well
  task automatic check_exit(hf_pred_build build);
    hf_btb_model btb = new();
    hf_ras_model ras = new();
    hf_btb_read r;
    va_t start = 48'h0000_8000_4000;
    va_t jump_target = 48'h0000_8000_6100;
    va_t slot_return = 48'h0000_8000_7200;
    va_t stack_return = 48'h0000_8000_0408;
    va_t top;
    int k;

    // a JALR at parcel 2, taken to jump_target, trained into the entry of start
    r = btb.predict(start);
    expect_int("exit: cold BTB misses", r.hit, 0);
    btb.update(r, start, 4'd3, 1'b1, jump_target, 2'b01, {OffW'(0), OffW'(2)},
               {3'd0, 3'(`HF_CFI_JALR)}, 2'b00, {48'h0, 48'h0}, 1'b0, 2'd0);
    r = btb.predict(start);
    expect_int("exit: trained BTB hits", r.hit, 1);
    k = exit_slot(r, 3, `HF_CFI_JALR);
    expect_int("exit: JALR in slot 0", k, 0);
    expect_int("exit: JALR slot target is the block's final target", r.entry.slot[0].target,
               jump_target);
    if (build.ittage_tables == 0)
      expect_int("exit: JALR takes the BTB target without ITTAGE",
                 exit_target(build, r.entry.slot[k], 1'b1, stack_return, null), jump_target);
    expect_int("exit: no slot for a RET at that end", exit_slot(r, 3, `HF_CFI_RET), -1);

    // a compressed RET at parcel 5 of the next window's block, whose slot holds the last target
    start = start + 48'(2 * Parcels);
    r = btb.predict(start);
    btb.update(r, start, 4'd5, 1'b1, slot_return, 2'b01, {OffW'(0), OffW'(5)},
               {3'd0, 3'(`HF_CFI_RET)}, 2'b01, {48'h0, 48'h0}, 1'b0, 2'd0);
    r = btb.predict(start);
    k = exit_slot(r, 5, `HF_CFI_RET);
    expect_int("exit: RET in slot 0", k, 0);
    expect_int("exit: RET slot keeps the final target", r.entry.slot[0].target, slot_return);

    // the stack holds a return address after a call, and none after its return
    ras.predict_op(ptr_t'(1), 1'b1, 1'b0, stack_return);
    expect_int("exit: stack live after a call", ras.top(top), 1);
    expect_int("exit: RET takes the live stack top",
               exit_target(build, r.entry.slot[k], ras.top(top), top, null), stack_return);
    ras.predict_op(ptr_t'(2), 1'b0, 1'b1, '0);
    expect_int("exit: stack empty after the return", ras.empty(), 1);
    expect_int("exit: RET on an empty stack takes the slot target",
               exit_target(build, r.entry.slot[k], ras.top(top), top, null), slot_return);
  endtask

  // the definitions the RTL is compiled with against the sizes of the native build
  task automatic check_definitions();
    hf_pred_build native = hf_pred_build::native();
    bit [TageTables*11-1:0] lengths = `HF_TAGE_HIST_LIST;
    bit [TageTables*4-1:0] widths = `HF_TAGE_TAG_LIST;
    expect_int("compiled tagged tables", TageTables, native.tage_tables);
    expect_int("compiled tagged rows", TageRows, native.tage_rows);
    expect_int("compiled index fold width", TageRowW, native.row_width);
    expect_int("compiled ITTAGE tables", IttTables, native.ittage_tables);
    expect_int("compiled window bytes", `HF_WIN_BYTES, native.window_bytes);
    expect_int("compiled parcels", Parcels, native.window_bytes / 2);
    for (int i = 0; i < TageTables; i++) begin
      expect_int($sformatf("compiled history of T%0d", i + 1), lengths[11*i+:11], native.hist_len[i]);
      expect_int($sformatf("compiled tag width of T%0d", i + 1), widths[4*i+:4], native.tag_width[i]);
    end
    expect_int("compiled history buffer", HistLen, native.name == "E" ? 256 : 1024);
  endtask

  // return stack: live count, overflow and the empty stack
  task automatic check_ras();
    hf_ras_model ras = new();
    va_t top;
    bit live;
    expect_int("ras empty after reset", ras.empty(), 1);
    for (int n = 1; n <= 40; n++) ras.predict_op(ptr_t'(n), 1'b1, 1'b0, va_t'(48'h1000 + 4 * n));
    live = ras.top(top);
    expect_int("ras live after 40 calls", live, 1);
    expect_int("ras top after 40 calls", top, 48'h1000 + 4 * 40);
    for (int n = 40; n >= 9; n--) begin
      live = ras.top(top);
      expect_int($sformatf("ras return to call %0d", n), top, 48'h1000 + 4 * n);
      expect_int($sformatf("ras live at call %0d", n), live, 1);
      ras.predict_op(ptr_t'(100 - n), 1'b0, 1'b1, '0);
    end
    expect_int("ras empty once the held entries are popped", ras.empty(), 1);
    ras.predict_op(ptr_t'(101), 1'b0, 1'b1, '0);
    ras.predict_op(ptr_t'(102), 1'b1, 1'b0, va_t'(48'h2000));
    live = ras.top(top);
    expect_int("ras live after a call on an empty stack", live, 1);
    expect_int("ras top after a call on an empty stack", top, 48'h2000);
    // the last return from the stack turns into a plain block, which drops the younger ops
    ras.repair(ptr_t'(100 - 9), 1'b0, 1'b0, '0);
    live = ras.top(top);
    expect_int("ras live after the repair", live, 1);
    expect_int("ras top after the repair", top, 48'h1000 + 4 * 9);
    ras.reset();
    expect_int("ras empty after a clear", ras.empty(), 1);
  endtask

  initial begin
    hf_pred_build build = hf_pred_build::from_plusargs();
    $display("pred models: build %s, compiled for %s", build.name, hf_pred_build::native().name);
    check_sizes(build);
    check_definitions();
    if (build.name == "E") check_build_e(build);
    if (hf_pred_build::native().name == "E") check_btb_e();
    check_ras();
    check_sc(build);
    check_loop();
    check_exit(build);
    if (build.ittage_tables > 0) check_ittage();
    $display("pred models: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "model self-test failed");
    $display("PASS tb_pred_models build %s", build.name);
    $finish;
  end

endmodule
