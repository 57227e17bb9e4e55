`include "hf_defs.vh"

module tb_hf_tage_loop;

  localparam CYCLES = 60000;
  localparam META_W = `HF_LOOP_META_W;
  localparam N = 32;
  localparam WINDOWS = 6;
  localparam BRANCHES = 3;
  localparam SLOT_META_W = 24;
  localparam OFF_W = `HF_OFF_W;
  localparam PARCELS = `HF_PARCELS;
  localparam WIN_W = `HF_WIN_OFF_W;

  bit clk = 0;
  bit rst_n = 0;
  bit sweep_valid = 0;
  bit req_valid = 0;
  bit [`HF_VA_W-1:0] req_pc = 0;
  bit [2*OFF_W-1:0] req_slot_off = 0;
  bit f1_valid = 0;
  bit [`HF_VA_W-1:0] f1_pc = 0;
  wire [1:0] resp_hit;
  wire [1:0] resp_used;
  wire [1:0] resp_taken;
  wire [META_W-1:0] resp_meta;
  wire [PARCELS-1:0] resp_off_used;
  wire [PARCELS-1:0] resp_off_taken;
  bit spec_valid = 0;
  bit [`HF_FTQ_PTR_W-1:0] spec_ptr = 0;
  bit [1:0] spec_mask = 0;
  bit [1:0] spec_taken = 0;
  bit rep_valid = 0;
  bit rep_clear = 0;
  bit [`HF_FTQ_PTR_W-1:0] rep_ptr = 0;
  bit [1:0] rep_cnt = 0;
  bit [1:0] rep_bits = 0;
  bit upd_valid = 0;
  bit [1:0] upd_mask = 0;
  bit [1:0] upd_taken = 0;
  bit [1:0] upd_final = 0;
  bit [META_W-1:0] upd_meta = 0;

  hf_tage_loop dut (.*);

  // the per-offset results agree with the per-slot ones at the slot offsets
  for (genvar k = 0; k < 2; k++) begin : g_offset_check
    a_off_used :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid |-> resp_off_used[req_slot_off[OFF_W*k+:OFF_W]] == resp_used[k]);
    a_off_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid |-> resp_off_taken[req_slot_off[OFF_W*k+:OFF_W]] == resp_taken[k]);
  end

  // every lookup was announced at F1 in the cycle before
  a_f1_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> $past(f1_valid) && $past(f1_pc) == req_pc);

  always #5 clk = ~clk;

  // reference entries and checkpoints
  typedef struct {
    bit valid;
    bit [15:0] tag;
    bit dir;
    int trip;
    int spec;
    int iter;
    int conf;
    int age;
    bit clean;
    bit last_valid;
    bit [6:0] last_ptr;
  } entry_t;

  typedef struct {
    bit valid;
    int entry;
    int spec;
    int pos;
  } record_t;

  entry_t ent[N];
  int victim;
  record_t ck[48][2];
  bit rewritten[N];

  // lookup of the request in the current cycle
  bit [1:0] exp_hit;
  bit [1:0] exp_used;
  bit [1:0] exp_dir;
  int exp_entry[2];
  bit [META_W-1:0] exp_meta;

  int errors = 0;
  int checks = 0;
  int used = 0;
  int frees = 0;
  int allocs = 0;
  int two_slot_steps = 0;
  int two_record_repairs = 0;
  int victim_trained = 0;
  int restored_allocations = 0;
  int fresh_hits = 0;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, what);
  endtask

  function automatic bit [15:0] tag_of(bit [`HF_VA_W-1:0] start, bit [OFF_W-1:0] off);
    bit [`HF_VA_W-1:0] p = ((start >> WIN_W) << WIN_W) | (`HF_VA_W'(off) << 1);
    return p[16:1] ^ p[32:17];
  endfunction

  function automatic bit younger(bit [6:0] a, bit [6:0] b);
    return a[6] != b[6] ? a[5:0] < b[5:0] : a[5:0] > b[5:0];
  endfunction

  function automatic int spec_step(int value, bit same);
    if (!same) return 0;
    return value == 1023 ? value : value + 1;
  endfunction

  // lookup against the state before the cycle
  task automatic lookup(bit [`HF_VA_W-1:0] start, bit [2*OFF_W-1:0] offs, output bit [1:0] hit,
                        output bit [1:0] use_it, output bit [1:0] dir, output int e_of[2],
                        output bit [META_W-1:0] meta);
    meta = '0;
    for (int k = 0; k < 2; k++) begin
      bit [15:0] tag = tag_of(start, offs[OFF_W*k+:OFF_W]);
      hit[k] = 0;
      use_it[k] = 0;
      dir[k] = 0;
      e_of[k] = 0;
      for (int e = 0; e < N; e++) begin
        if (ent[e].valid && ent[e].tag == tag) begin
          hit[k] = 1;
          e_of[k] = e;
          use_it[k] = ent[e].conf == 3 && ent[e].clean;
          dir[k] = (ent[e].spec == ent[e].trip) ? !ent[e].dir : ent[e].dir;
        end
      end
      meta[SLOT_META_W*k+:16] = tag;
      meta[SLOT_META_W*k+16] = hit[k];
      meta[SLOT_META_W*k+17+:5] = 5'(e_of[k]);
      meta[SLOT_META_W*k+22] = dir[k];
      meta[SLOT_META_W*k+23] = use_it[k];
    end
  endtask

  task automatic train(bit [1:0] mask, bit [1:0] taken, bit [1:0] final_dir,
                       bit [META_W-1:0] meta);
    bit tried = 0;
    bit hit_before[2];
    int entry_of[2];
    for (int k = 0; k < 2; k++) begin
      entry_of[k] = meta[SLOT_META_W*k+17+:5];
      hit_before[k] = mask[k] && meta[SLOT_META_W*k+16] && ent[entry_of[k]].valid &&
          ent[entry_of[k]].tag == meta[SLOT_META_W*k+:16];
    end
    for (int k = 0; k < 2; k++) begin
      bit [15:0] tag = meta[SLOT_META_W*k+:16];
      int e = meta[SLOT_META_W*k+17+:5];
      bit hit = meta[SLOT_META_W*k+16] && ent[e].valid && ent[e].tag == tag;
      bit lp = meta[SLOT_META_W*k+22];
      bit was_used = meta[SLOT_META_W*k+23];
      bit y = taken[k];
      bit held = 0;
      if (!mask[k]) continue;
      if (hit) begin
        if (was_used && lp != y) begin
          ent[e].valid = 0;
          rewritten[e] = 1;
          frees++;
          continue;
        end
        if (was_used && final_dir[k] != y && ent[e].age != 7) ent[e].age++;
        if (y == ent[e].dir) begin
          ent[e].iter++;
          if (ent[e].iter == 1023) begin
            ent[e].valid = 0;
            rewritten[e] = 1;
          end
        end else begin
          if (ent[e].iter == ent[e].trip) begin
            if (ent[e].conf != 3) ent[e].conf++;
          end else begin
            ent[e].trip = ent[e].iter;
            ent[e].conf = 0;
          end
          ent[e].iter = 0;
        end
      end else if (final_dir[k] != y && !tried) begin
        tried = 1;
        foreach (ent[i]) if (ent[i].valid && ent[i].tag == tag) held = 1;
        if (!held) begin
          if (hit_before[1-k] && entry_of[1-k] == victim) victim_trained++;
          if (!ent[victim].valid || ent[victim].age == 0) begin
            ent[victim] = '{1, tag, !y, 0, 0, 0, 0, 7, 1, 0, 0};
            rewritten[victim] = 1;
            allocs++;
          end else ent[victim].age--;
          victim = (victim + 1) % N;
        end
      end
    end
  endtask

  task automatic repair(bit [6:0] ptr, bit clear, bit [1:0] cnt, bit [1:0] bits);
    int restored = 0;
    if (clear) begin
      foreach (ent[e]) begin
        ent[e].spec  = ent[e].iter;
        ent[e].clean = 0;
      end
      return;
    end
    foreach (ent[e]) if (ent[e].last_valid && younger(ent[e].last_ptr, ptr)) ent[e].clean = 0;
    for (int k = 0; k < 2; k++) begin
      record_t r = ck[ptr[5:0]][k];
      if (!r.valid) continue;
      restored++;
      if (rewritten[r.entry] && ent[r.entry].valid && r.pos < cnt) restored_allocations++;
      ent[r.entry].spec = r.spec;
      if (r.pos < cnt) ent[r.entry].spec = spec_step(r.spec, bits[r.pos] == ent[r.entry].dir);
      ent[r.entry].clean = 1;
      ent[r.entry].last_valid = 1;
      ent[r.entry].last_ptr = ptr;
    end
    if (restored == 2) two_record_repairs++;
  endtask

  task automatic step(bit [6:0] ptr, bit [1:0] mask, bit [1:0] taken);
    int si = ptr[5:0];
    int steps = 0;
    foreach (ent[e]) if (ent[e].last_ptr[5:0] == si) ent[e].last_valid = 0;
    for (int k = 0; k < 2; k++) begin
      ck[si][k].valid = mask[k] && exp_hit[k];
      ck[si][k].entry = exp_entry[k];
      ck[si][k].spec = ent[exp_entry[k]].spec;
      ck[si][k].pos = (k == 1 && mask[0]) ? 1 : 0;
    end
    for (int k = 0; k < 2; k++) begin
      automatic int e = exp_entry[k];
      if (!ck[si][k].valid || rewritten[e]) continue;
      steps++;
      ent[e].spec = spec_step(ent[e].spec, taken[k] == ent[e].dir);
      ent[e].last_valid = 1;
      ent[e].last_ptr = ptr;
      if (taken[k] != ent[e].dir) ent[e].clean = 1;
    end
    if (steps == 2) two_slot_steps++;
  endtask

  // model lookup of the request as driven
  task automatic expect_lookup();
    lookup(req_pc, req_slot_off, exp_hit, exp_used, exp_dir, exp_entry, exp_meta);
    if (!req_valid) begin
      exp_hit  = 0;
      exp_used = 0;
      exp_dir  = 0;
    end
  endtask

  // The entry registers are compared too, because many state differences stay hidden
  // from the outputs until a later lookup of the same entry.
  task automatic compare_state();
    for (int e = 0; e < N; e++) begin
      if (dut.valid_reg[e] !== ent[e].valid) begin
        fail($sformatf("entry %0d valid %b, expected %b", e, dut.valid_reg[e], ent[e].valid));
      end else if (ent[e].valid) begin
        if (dut.tag_reg[16*e+:16] !== ent[e].tag || dut.dir_reg[e] !== ent[e].dir ||
            dut.trip_reg[10*e+:10] !== 10'(ent[e].trip) ||
            dut.spec_reg[10*e+:10] !== 10'(ent[e].spec) ||
            dut.iter_reg[10*e+:10] !== 10'(ent[e].iter) ||
            dut.conf_reg[2*e+:2] !== 2'(ent[e].conf) || dut.age_reg[3*e+:3] !== 3'(ent[e].age) ||
            dut.clean_reg[e] !== ent[e].clean)
          fail($sformatf("entry %0d state differs", e));
      end
    end
    if (dut.victim_reg !== 5'(victim)) fail("replacement pointer");
  endtask

  // compare the outputs, apply the cycle to the model and move to the next cycle
  task automatic finish_cycle();
    checks++;
    for (int k = 0; k < 2; k++) begin
      if (req_valid && exp_hit[k] && rewritten[exp_entry[k]]) begin
        fresh_hits++;
        break;
      end
    end
    if (resp_hit !== exp_hit) fail($sformatf("hit %b, expected %b", resp_hit, exp_hit));
    if (resp_used !== (exp_used & exp_hit)) fail("used");
    if ((resp_taken & exp_hit) !== (exp_dir & exp_hit)) begin
      fail("direction");
      for (int k = 0; k < 2; k++)
      if (exp_hit[k] && errors < 6)
        $display("  slot %0d entry %0d spec %0d trip %0d dir %0d, rtl spec %0d trip %0d dir %0d",
                 k, exp_entry[k], ent[exp_entry[k]].spec, ent[exp_entry[k]].trip,
                 ent[exp_entry[k]].dir, dut.spec_reg[10*exp_entry[k]+:10],
                 dut.trip_reg[10*exp_entry[k]+:10], dut.dir_reg[exp_entry[k]]);
    end
    if (req_valid && resp_meta !== exp_meta)
      fail($sformatf("metadata differs in %h", resp_meta ^ exp_meta));
    used += $countones(resp_used);
    foreach (rewritten[e]) rewritten[e] = 0;
    if (upd_valid) train(upd_mask, upd_taken, upd_final, upd_meta);
    if (rep_valid) repair(rep_ptr, rep_clear, rep_cnt, rep_bits);
    if (spec_valid) step(spec_ptr, spec_mask, spec_taken);
    @(negedge clk);
    compare_state();
    upd_valid = 0;
    rep_valid = 0;
    spec_valid = 0;
    req_valid = 0;
  endtask

  task automatic reset_all();
    rst_n = 0;
    repeat (2) @(negedge clk);
    foreach (ent[e]) ent[e] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    foreach (ck[i, k]) ck[i][k] = '{0, 0, 0, 0};
    victim = 0;
    rst_n = 1;
    sweep_valid = 1;
    repeat (4) @(negedge clk);
    sweep_valid = 0;
  endtask

  // random blocks over a few windows of loop branches
  bit [`HF_VA_W-1:0] window[WINDOWS];
  bit [OFF_W-1:0] branch_off[WINDOWS][BRANCHES];
  int trip_of[WINDOWS][BRANCHES];
  int count_of[WINDOWS][BRANCHES];

  task automatic random_block(output int w, output int b0, output int b1, output bit single,
                              output bit [`HF_VA_W-1:0] start, output bit [2*OFF_W-1:0] offs);
    w = $urandom_range(0, WINDOWS - 1);
    b0 = $urandom_range(0, BRANCHES - 2);
    b1 = $urandom_range(b0 + 1, BRANCHES - 1);
    single = $urandom_range(0, 7) == 0;
    start = window[w] | {$urandom_range(0, branch_off[w][b0]), 1'b0};
    offs = {single ? branch_off[w][b0] : branch_off[w][b1], branch_off[w][b0]};
  endtask

  int ahead_w;
  int ahead_b0;
  int ahead_b1;
  bit ahead_single;
  bit [`HF_VA_W-1:0] ahead_start;
  bit [2*OFF_W-1:0] ahead_offs;

  task automatic random_phase();
    for (int w = 0; w < WINDOWS; w++) begin
      window[w] = ({$urandom, $urandom} & 48'h7fff_ffff_ffff) >> WIN_W << WIN_W;
      branch_off[w][0] = OFF_W'($urandom_range(0, PARCELS / 4));
      branch_off[w][1] = OFF_W'($urandom_range(PARCELS / 4 + 1, PARCELS / 2 + 1));
      branch_off[w][2] = OFF_W'($urandom_range(PARCELS / 2 + 2, PARCELS - 1));
      for (int b = 0; b < BRANCHES; b++) begin
        trip_of[w][b]  = $urandom_range(2, 12);
        count_of[w][b] = 0;
      end
    end

    // the block of each cycle is drawn in the cycle before, when F1 sees it
    random_block(ahead_w, ahead_b0, ahead_b1, ahead_single, ahead_start, ahead_offs);
    f1_valid = $urandom_range(0, 4) != 0;
    f1_pc = ahead_start;
    @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int w;
      int b[2];
      bit single;
      bit [`HF_VA_W-1:0] start;
      bit [7:0] offs;

      // lookup and step of one block
      single = ahead_single;
      req_valid = f1_valid;
      req_pc = ahead_start;
      req_slot_off = ahead_offs;
      random_block(ahead_w, ahead_b0, ahead_b1, ahead_single, ahead_start, ahead_offs);
      f1_valid = $urandom_range(0, 4) != 0;
      f1_pc = ahead_start;
      spec_valid = req_valid && $urandom_range(0, 5) != 0;
      spec_ptr = {1'($urandom), 6'($urandom_range(0, 47))};
      spec_mask = single ? 2'b01 : 2'($urandom_range(1, 3));
      spec_taken = 2'($urandom);

      // training of another block, each branch in loop order
      random_block(w, b[0], b[1], single, start, offs);
      upd_valid = $urandom_range(0, 2) == 0;
      upd_mask = single ? 2'b01 : 2'($urandom_range(1, 3));
      for (int k = 0; k < 2; k++) begin
        upd_taken[k] = 0;
        if (!upd_valid || !upd_mask[k]) continue;
        count_of[w][b[k]]++;
        upd_taken[k] = count_of[w][b[k]] <= trip_of[w][b[k]];
        if (count_of[w][b[k]] > trip_of[w][b[k]]) count_of[w][b[k]] = 0;
      end
      upd_final = $urandom_range(0, 3) != 0 ? ~upd_taken : 2'($urandom);
      begin
        bit [1:0] h2, u2, d2;
        int e2[2];
        lookup(start, offs, h2, u2, d2, e2, upd_meta);
      end

      rep_valid = $urandom_range(0, 15) == 0;
      rep_clear = $urandom_range(0, 7) == 0;
      rep_ptr = {1'($urandom), 6'($urandom_range(0, 47))};
      rep_cnt = 2'($urandom_range(0, 2));
      rep_bits = 2'($urandom);

      if ($urandom_range(0, 3) == 0 && ent[victim].valid) victim_update();

      expect_lookup();
      #1;
      finish_cycle();
    end
  endtask

  // One slot trains the entry at the replacement pointer while the other slot tries an
  // allocation, in either order, and a repair may restore that entry in the same cycle.
  task automatic victim_update();
    int first = $urandom_range(0, 1);
    int found[$];
    int w;
    int b0;
    int b1;
    bit single;
    bit [`HF_VA_W-1:0] start;
    bit [7:0] offs;
    bit [15:0] other_tag;
    random_block(w, b0, b1, single, start, offs);
    other_tag = $urandom_range(0, 1) ? tag_of(start, offs[OFF_W-1:0]) : 16'($urandom);
    upd_valid = 1;
    upd_mask = 2'b11;
    upd_taken = 2'($urandom);
    upd_meta = '0;
    upd_meta[SLOT_META_W*first+:16] = ent[victim].tag;
    upd_meta[SLOT_META_W*first+16] = 1;
    upd_meta[SLOT_META_W*first+17+:5] = 5'(victim);
    upd_meta[SLOT_META_W*first+22] = 1'($urandom);
    upd_meta[SLOT_META_W*first+23] = $urandom_range(0, 3) == 0;
    if (other_tag == ent[victim].tag) other_tag = ~other_tag;
    upd_meta[SLOT_META_W*(1-first)+:16] = other_tag;
    upd_final[first] = 1'($urandom);
    upd_final[1-first] = !upd_taken[1-first];
    foreach (ck[i, k]) if (ck[i][k].valid && ck[i][k].entry == victim) found.push_back(i);
    if (found.size() != 0 && $urandom_range(0, 1) == 0) begin
      rep_valid = 1;
      rep_clear = 0;
      rep_ptr = {1'($urandom), 6'(found[$urandom_range(0, found.size() - 1)])};
      rep_cnt = 2'($urandom_range(1, 2));
    end
  endtask

  // A loop branch L whose window also holds a forward branch F before it, taken at random
  // over one parcel, and a branch G after it that is never taken. L is slot 1 of the block
  // from parcel 0 and slot 0 of the blocks that start after F. In P, F, L and G are at
  // parcels 3, 9 and 12, in E at parcels 1, 4 and 6.
  localparam LOOP_TRIP = 6;
  localparam OUTER = 40;
`ifdef HF_BUILD_E
  localparam bit [OFF_W-1:0] OFF_F = 1;
  localparam bit [OFF_W-1:0] OFF_L = 4;
  localparam bit [OFF_W-1:0] OFF_G = 6;
`else
  localparam bit [OFF_W-1:0] OFF_F = 3;
  localparam bit [OFF_W-1:0] OFF_L = 9;
  localparam bit [OFF_W-1:0] OFF_G = 12;
`endif
  localparam int AFTER_F = OFF_F + 1;
  localparam int AFTER_L = OFF_L + 1;

  typedef struct {
    bit [6:0] ptr;
    bit [1:0] mask;
    bit [1:0] taken;
    bit [1:0] final_dir;
    bit [META_W-1:0] meta;
  } commit_t;

  commit_t commits[$];
  int loop_mispredicts_late = 0;
  int loop_slot_hits[2] = '{0, 0};
  int loop_entries_max = 0;

  task automatic directed_phase();
    bit [`HF_VA_W-1:0] win = 48'h0000_8123_4560 >> WIN_W << WIN_W;
    bit [15:0] tag_l = tag_of(win, OFF_L);
    bit [6:0] ptr = 0;
    int parcel = 0;
    int outer = 0;
    int iteration = 0;
    bit pending_repair = 0;
    bit [6:0] repair_ptr;
    bit [1:0] repair_cnt;
    bit [1:0] repair_bits;
    int confident_at = -1;

    reset_all();
    f1_valid = 1;
    f1_pc = win;
    @(negedge clk);
    while (outer < OUTER || commits.size() != 0) begin
      bit [OFF_W-1:0] offs[2];
      bit [1:0] is_br;
      bit [1:0] actual;
      bit [1:0] tage_sc;
      bit [1:0] predicted;
      bit [1:0] mask;
      int exit_slot;
      int loop_slot;
      int wrong = -1;
      bit [1:0] fmask;
      int holders = 0;

      // training of the oldest block a few blocks behind prediction
      if (commits.size() > 3 || (outer >= OUTER && commits.size() != 0)) begin
        commit_t c = commits.pop_front();
        upd_valid = 1;
        upd_mask = c.mask;
        upd_taken = c.taken;
        upd_final = c.final_dir;
        upd_meta = c.meta;
      end
      // the repair takes a cycle without a lookup, as the redirected pipeline refills
      if (pending_repair) begin
        rep_valid = 1;
        rep_clear = 0;
        rep_ptr = repair_ptr;
        rep_cnt = repair_cnt;
        rep_bits = repair_bits;
        pending_repair = 0;
        expect_lookup();
        #1;
      end else if (outer < OUTER) begin
        // block at the current parcel and its outcomes
        case (parcel)
          0: begin
            offs = '{OFF_F, OFF_L};
            is_br = 2'b11;
            actual[0] = $urandom_range(0, 1);
            actual[1] = iteration < LOOP_TRIP;
            tage_sc = {1'b1, 1'($urandom)};
          end
          AFTER_F, AFTER_F + 1: begin
            offs = '{OFF_L, OFF_G};
            is_br = 2'b11;
            actual = {1'b0, iteration < LOOP_TRIP};
            tage_sc = 2'b01;
          end
          default: begin
            offs = '{OFF_G, OFF_G};
            is_br = 2'b01;
            actual = 2'b00;
            tage_sc = 2'b00;
          end
        endcase
        req_valid = 1;
        req_pc = win | (`HF_VA_W'(parcel) << 1);
        req_slot_off = {offs[1], offs[0]};
        expect_lookup();
        #1;
        predicted = (resp_used & resp_taken) | (~resp_used & tage_sc);
        if (resp_hit[0] && tag_of(req_pc, offs[0]) == tag_l) loop_slot_hits[0]++;
        if (resp_hit[1] && tag_of(req_pc, offs[1]) == tag_l) loop_slot_hits[1]++;

        // history slots up to the predicted exit, and the first slot predicted wrong
        mask = is_br[0] ? (predicted[0] ? 2'b01 : {is_br[1], 1'b1}) : 2'b00;
        for (int k = 0; k < 2; k++) if (mask[k] && wrong < 0 && predicted[k] != actual[k]) wrong = k;
        spec_valid = 1;
        spec_ptr = ptr;
        spec_mask = mask;
        spec_taken = predicted;

        // a mispredict ends the block at the wrong slot and repairs it in the next cycle
        if (wrong >= 0) begin
          pending_repair = 1;
          repair_ptr = ptr;
          repair_cnt = 2'(wrong + 1);
          repair_bits = (predicted & ((2'b01 << wrong) - 2'b01)) | (actual & (2'b01 << wrong));
          exit_slot = wrong;
          fmask = (wrong == 0 ? 2'b01 : 2'b11) & is_br;
          if (offs[wrong] == OFF_L && outer >= OUTER / 2) loop_mispredicts_late++;
        end else begin
          exit_slot = actual[0] ? 0 : (is_br[1] && actual[1] ? 1 : 2);
          fmask = mask;
        end
        commits.push_back('{ptr, fmask, actual & fmask, tage_sc, resp_meta});
        ptr = ptr[5:0] == 47 ? {!ptr[6], 6'd0} : ptr + 1'b1;

        // next block on the actual path; a block that ends at L not taken is followed by
        // the block of G, and one that runs past G by the next outer iteration
        loop_slot = parcel == 0 ? 1 : (parcel == AFTER_L ? -1 : 0);
        if (parcel == 0 && exit_slot == 0) begin
          parcel = actual[0] ? AFTER_F + 1 : AFTER_F;
        end else if (loop_slot >= 0 && actual[loop_slot]) begin
          parcel = 0;
          iteration++;
        end else if (loop_slot >= 0 && (parcel == 0 || exit_slot == loop_slot)) begin
          parcel = AFTER_L;
        end else begin
          parcel = 0;
          iteration = 0;
          outer++;
        end
      end else begin
        expect_lookup();
        #1;
      end

      // the next lookup, seen at F1 now
      f1_valid = !pending_repair && outer < OUTER;
      f1_pc = win | (`HF_VA_W'(parcel) << 1);

      foreach (ent[e]) if (ent[e].valid && ent[e].tag == tag_l) holders++;
      if (holders > loop_entries_max) loop_entries_max = holders;
      foreach (ent[e])
      if (confident_at < 0 && ent[e].valid && ent[e].tag == tag_l && ent[e].conf == 3)
        confident_at = outer;
      finish_cycle();
    end

    $display("tb_hf_tage_loop: directed loop branch hit as slot 0 %0d and slot 1 %0d times, %0d entries at most, confident in outer iteration %0d, %0d late mispredicts",
             loop_slot_hits[0], loop_slot_hits[1], loop_entries_max, confident_at,
             loop_mispredicts_late);
    if (loop_slot_hits[0] == 0 || loop_slot_hits[1] == 0)
      fail("the loop branch was not hit in both slots");
    if (loop_entries_max != 1) fail("the loop branch did not hold exactly one entry");
    if (confident_at < 0 || confident_at >= OUTER / 2) fail("the loop branch did not reach confidence");
    if (loop_mispredicts_late != 0) fail("the loop branch mispredicted after warm-up");
  endtask

  initial begin
    reset_all();
    random_phase();
    $display("tb_hf_tage_loop: %0d checks, %0d used, %0d allocations, %0d frees, %0d two-slot steps, %0d two-record repairs, %0d victims trained in the update, %0d allocated entries repaired, %0d hits of an entry allocated in the cycle before",
             checks, used, allocs, frees, two_slot_steps, two_record_repairs, victim_trained,
             restored_allocations, fresh_hits);
    if (used == 0 || allocs == 0) fail("stimulus reached no confident entry");
    if (fresh_hits == 0) fail("no lookup hit an entry allocated in the cycle before");
    if (two_slot_steps == 0 || two_record_repairs == 0) fail("stimulus reached no two-slot step or repair");
    directed_phase();
    if (errors == 0) $display("PASS tb_hf_tage_loop");
    else $fatal(1, "FAIL tb_hf_tage_loop");
    $finish;
  end

endmodule
