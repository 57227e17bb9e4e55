`include "hf_defs.vh"

interface tb_ghist_if (
    input logic clk
);
  logic rst_n;
  logic [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] fold_idx;
  logic [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag1;
  logic [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] fold_tag2;
  logic [`HF_PHIST_W-1:0] phist;
  // one table's width in a build without ITTAGE, held at zero
  logic [((`HF_ITTAGE_TABLES == 0) ? 1 : `HF_ITTAGE_TABLES)*8-1:0] it_fold_idx;
  logic [((`HF_ITTAGE_TABLES == 0) ? 1 : `HF_ITTAGE_TABLES)*`HF_ITTAGE_TAG_W-1:0] it_fold_tag1;
  logic [((`HF_ITTAGE_TABLES == 0) ? 1 : `HF_ITTAGE_TABLES)*`HF_ITTAGE_TAG_W-1:0] it_fold_tag2;
  logic spec_valid;
  logic [`HF_FTQ_PTR_W-1:0] spec_ptr;
  logic [1:0] spec_cnt;
  logic [1:0] spec_bits;
  logic spec_taken;
  logic spec_pathbit;
  logic ovr_fire;
  logic [1:0] ovr_cnt;
  logic [1:0] ovr_bits;
  logic ovr_taken;
  logic ovr_pathbit;
  logic rec_valid;
  logic [1:0] rec_src;
  logic [`HF_FTQ_PTR_W-1:0] rec_ptr;
  logic [1:0] rec_cnt;
  logic [1:0] rec_bits;
  logic rec_taken;
  logic rec_pathbit;
  logic cm_valid;
  logic [1:0] cm_cnt;
  logic [1:0] cm_bits;
  logic cm_taken;
  logic cm_pathbit;
endinterface

package tb_ghist_pkg;
  import hf_tlm_pkg::*;

  class hist_bits;
    bit [1:0] cnt;
    bit [1:0] bits;
    bit taken;
    bit pathbit;

    function void pick();
      cnt = $urandom_range(2);
      bits = $urandom_range(3);
      taken = $urandom_range(1);
      pathbit = $urandom_range(1);
    endfunction

    function void set(bit [1:0] cnt, bit [1:0] bits, bit taken = 0, bit pathbit = 0);
      this.cnt = cnt;
      this.bits = bits;
      this.taken = taken;
      this.pathbit = pathbit;
    endfunction
  endclass

  class ghist_action;
    bit spec;
    hist_bits spec_h = new();
    bit ovr;
    hist_bits ovr_h = new();
    bit rec;
    bit [1:0] rec_src;
    // position of the named block in the live list, and whether it survives
    int rec_block;
    bit rec_keep;
    hist_bits rec_h = new();
    bit cm;
    hist_bits cm_h = new();
  endclass

  class ghist_block;
    ptr_t ptr;
    longint spec_cycle;
    // bits the block ends up with, which its commit must carry
    hist_bits final_h;
  endclass

  class ghist_knobs;
    rand int unsigned spec_pct;
    rand int unsigned ovr_pct;
    rand int unsigned rec_pct;
    rand int unsigned cm_pct;
    constraint c_ranges {
      spec_pct inside {[50 : 95]};
      ovr_pct inside {[5 : 30]};
      rec_pct inside {[1 : 6]};
      cm_pct inside {[20 : 70]};
    }
  endclass

  class ghist_env;
    virtual tb_ghist_if vif;
    hf_ghist_model model;
    hf_folds expect_folds;
    longint cycle;
    int errors;
    int checks;
    longint watchdog_limit;
    ghist_block live[$];
    ptr_t next_ptr;
    longint last_rec_cycle;
    longint last_ovr_cycle;
    // An override is fired at F2 one cycle before its broadcast, so random runs draw the action
    // of the next cycle in tick, once this cycle's blocks are booked.
    bit draw_next;
    ghist_action next_act;
    bit ovr_next;
    hist_bits ovr_next_h = new();
    bit ovr_armed;
    hist_bits ovr_armed_h = new();
    longint spec_cycle_of_pipe[$];
    ghist_block spec_by_cycle[longint];
    ghist_knobs knobs;
    int counts[string];
    bit trace;

    function new(virtual tb_ghist_if vif);
      this.vif = vif;
      model = new();
      expect_folds = new();
      knobs = new();
      last_rec_cycle = -100;
      last_ovr_cycle = -100;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 20) $display("[%0d] ERROR ghist: %s", cycle, text);
    endfunction

    task idle_inputs();
      vif.spec_valid <= 0;
      vif.spec_ptr <= '0;
      vif.spec_cnt <= '0;
      vif.spec_bits <= '0;
      vif.spec_taken <= 0;
      vif.spec_pathbit <= 0;
      vif.ovr_fire <= 0;
      vif.ovr_cnt <= '0;
      vif.ovr_bits <= '0;
      vif.ovr_taken <= 0;
      vif.ovr_pathbit <= 0;
      vif.rec_valid <= 0;
      vif.rec_src <= '0;
      vif.rec_ptr <= '0;
      vif.rec_cnt <= '0;
      vif.rec_bits <= '0;
      vif.rec_taken <= 0;
      vif.rec_pathbit <= 0;
      vif.cm_valid <= 0;
      vif.cm_cnt <= '0;
      vif.cm_bits <= '0;
      vif.cm_taken <= 0;
      vif.cm_pathbit <= 0;
    endtask

    task reset(int cycles = 3);
      @(negedge vif.clk);
      vif.rst_n <= 0;
      idle_inputs();
      repeat (cycles) begin
        @(negedge vif.clk);
        cycle++;
      end
      vif.rst_n <= 1;
      model.reset();
      live.delete();
      spec_by_cycle.delete();
      next_ptr = '0;
      last_rec_cycle = -100;
      last_ovr_cycle = -100;
      ovr_next = 0;
      ovr_armed = 0;
    endtask

    function ghist_block block_at_spec(longint when);
      if (!spec_by_cycle.exists(when)) return null;
      foreach (live[i]) if (live[i] == spec_by_cycle[when]) return live[i];
      return null;
    endfunction

    // whether an override may be broadcast this cycle
    function bit can_override();
      return block_at_spec(cycle - 3) != null && cycle - last_rec_cycle > 3 &&
          cycle - last_ovr_cycle > 2;
    endfunction

    function bit can_spec(ghist_action act);
      return !act.rec && cycle - last_rec_cycle > 1 && live.size() < FtqDepth - 4;
    endfunction

    function void discard_after(int position, bit keep);
      while (live.size() > position + (keep ? 1 : 0)) void'(live.pop_back());
    endfunction

    task tick(ghist_action act);
      ptr_t rec_ptr = '0;
      ghist_block block;
      hf_hist expected;
      bit check;

      if (act.ovr != ovr_armed) $fatal(1, "ghist testbench override not fired in the cycle before");
      if (act.ovr) act.ovr_h = ovr_armed_h;

      // bookkeeping of the named blocks
      if (act.rec) begin
        if (act.rec_src == `HF_GHIST_REC_CLEAR) begin
          if (live.size() > 0) next_ptr = live[0].ptr;
          live.delete();
        end else begin
          if (act.rec_block < 0 || act.rec_block >= live.size())
            $fatal(1, "ghist testbench names no live block");
          if (cycle - live[act.rec_block].spec_cycle < 4)
            $fatal(1, "ghist testbench names a block too young");
          if (!act.rec_keep && (act.rec_h.cnt != 0 || act.rec_h.taken))
            $fatal(1, "ghist testbench shifts bits of a discarded block");
          rec_ptr = live[act.rec_block].ptr;
          next_ptr = act.rec_keep ? ptr_inc(rec_ptr) : rec_ptr;
          live[act.rec_block].final_h = act.rec_h;
          discard_after(act.rec_block, act.rec_keep);
        end
        last_rec_cycle = cycle;
        counts["rec"]++;
      end else if (act.ovr) begin
        if (!can_override()) $fatal(1, "ghist testbench override without a block at F2");
        block = block_at_spec(cycle - 3);
        foreach (live[i])
        if (live[i] == block) begin
          discard_after(i, 1);
          break;
        end
        next_ptr = ptr_inc(block.ptr);
        block.final_h = act.ovr_h;
        last_ovr_cycle = cycle;
        counts["ovr"]++;
      end
      if (act.cm) begin
        if (live.size() == 0) $fatal(1, "ghist testbench commits nothing");
        block = live.pop_front();
        act.cm_h = block.final_h;
        counts["cm"]++;
      end
      if (act.spec) begin
        if (!can_spec(act)) $fatal(1, "ghist testbench spec_valid in a blackout cycle");
        block = new();
        block.ptr = next_ptr;
        block.spec_cycle = cycle;
        block.final_h = act.spec_h;
        live.push_back(block);
        spec_by_cycle[cycle] = block;
        next_ptr = ptr_inc(next_ptr);
        counts["spec"]++;
      end
      if (spec_by_cycle.exists(cycle - 8)) spec_by_cycle.delete(cycle - 8);

      // drive
      vif.spec_valid <= act.spec;
      vif.spec_ptr <= act.spec ? live[$].ptr : '0;
      vif.spec_cnt <= act.spec_h.cnt;
      vif.spec_bits <= act.spec_h.bits;
      vif.spec_taken <= act.spec_h.taken;
      vif.spec_pathbit <= act.spec_h.pathbit;
      if (draw_next) begin
        cycle++;
        next_act = random_action();
        cycle--;
        ovr_next = next_act.ovr;
        ovr_next_h = next_act.ovr_h;
      end
      if (ovr_next && act.rec) $fatal(1, "ghist testbench fires an override in a redirect cycle");
      vif.ovr_fire <= ovr_next;
      vif.ovr_cnt <= ovr_next_h.cnt;
      vif.ovr_bits <= ovr_next_h.bits;
      vif.ovr_taken <= ovr_next_h.taken;
      vif.ovr_pathbit <= ovr_next_h.pathbit;
      ovr_armed = ovr_next;
      ovr_armed_h = ovr_next_h;
      ovr_next = 0;
      ovr_next_h = new();
      vif.rec_valid <= act.rec;
      vif.rec_src <= act.rec_src;
      vif.rec_ptr <= rec_ptr;
      vif.rec_cnt <= act.rec_h.cnt;
      vif.rec_bits <= act.rec_h.bits;
      vif.rec_taken <= act.rec_h.taken;
      vif.rec_pathbit <= act.rec_h.pathbit;
      vif.cm_valid <= act.cm;
      vif.cm_cnt <= act.cm_h.cnt;
      vif.cm_bits <= act.cm_h.bits;
      vif.cm_taken <= act.cm_h.taken;
      vif.cm_pathbit <= act.cm_h.pathbit;
      #2;

      if (trace)
        $display(
            "[%0d] spec %0d %0d/%b ovr %0d %0d/%b rec %0d src %0d ptr %s %0d/%b cm %0d %0d/%b hist %h path %h",
            cycle,
            act.spec,
            act.spec_h.cnt,
            act.spec_h.bits,
            act.ovr,
            act.ovr_h.cnt,
            act.ovr_h.bits,
            act.rec,
            act.rec_src,
            ptr_str(
                rec_ptr
            ),
            act.rec_h.cnt,
            act.rec_h.bits,
            act.cm,
            act.cm_h.cnt,
            act.cm_h.bits,
            model.spec.dirs[15:0],
            model.spec.path
        );

      // outputs are free in the redirect cycle and the one after it
      check = !act.rec && cycle - last_rec_cycle > 1;
      if (check) begin
        expected = model.visible(act.ovr, act.ovr_h.cnt, act.ovr_h.bits, act.ovr_h.taken,
                                 act.ovr_h.pathbit);
        if (expected == null) $fatal(1, "ghist model has no state for this override");
        expect_folds.compute(expected);
        checks++;
        if (vif.fold_idx !== expect_folds.idx)
          error($sformatf("fold_idx %h, model %h", vif.fold_idx, expect_folds.idx));
        if (vif.fold_tag1 !== expect_folds.tag1)
          error($sformatf("fold_tag1 %h, model %h", vif.fold_tag1, expect_folds.tag1));
        if (vif.fold_tag2 !== expect_folds.tag2)
          error($sformatf("fold_tag2 %h, model %h", vif.fold_tag2, expect_folds.tag2));
        if (vif.phist !== expect_folds.path)
          error($sformatf("phist %h, model %h", vif.phist, expect_folds.path));
        if (IttTables > 0 && vif.it_fold_idx[IttSize*8-1:0] !== expect_folds.it_idx)
          error($sformatf("it_fold_idx %h, model %h", vif.it_fold_idx, expect_folds.it_idx));
        if (IttTables > 0 && vif.it_fold_tag1[IttSize*IttTagW-1:0] !== expect_folds.it_tag1)
          error($sformatf("it_fold_tag1 %h, model %h", vif.it_fold_tag1, expect_folds.it_tag1));
        if (IttTables > 0 && vif.it_fold_tag2[IttSize*IttTagW-1:0] !== expect_folds.it_tag2)
          error($sformatf("it_fold_tag2 %h, model %h", vif.it_fold_tag2, expect_folds.it_tag2));
      end

      begin
        string problem;
        problem = model.step(
            act.spec,
            act.spec ? live[$].ptr : '0,
            act.spec_h.cnt,
            act.spec_h.bits,
            act.spec_h.taken,
            act.spec_h.pathbit,
            act.ovr,
            act.ovr_h.cnt,
            act.ovr_h.bits,
            act.ovr_h.taken,
            act.ovr_h.pathbit,
            act.rec,
            act.rec_src,
            rec_ptr,
            act.rec_h.cnt,
            act.rec_h.bits,
            act.rec_h.taken,
            act.rec_h.pathbit,
            act.cm,
            act.cm_h.cnt,
            act.cm_h.bits,
            act.cm_h.taken,
            act.cm_h.pathbit
        );
        if (problem != "") $fatal(1, "ghist testbench: %s", problem);
      end

      @(negedge vif.clk);
      cycle++;
      if (cycle > watchdog_limit) begin
        $display("FAIL ghist watchdog");
        $fatal(1, "ghist testbench watchdog");
      end
    endtask

    task idle(int cycles);
      repeat (cycles) begin
        ghist_action act = new();
        tick(act);
      end
    endtask

    task spec_block(bit [1:0] cnt, bit [1:0] bits, bit taken = 0, bit pathbit = 0);
      ghist_action act = new();
      act.spec = 1;
      act.spec_h.set(cnt, bits, taken, pathbit);
      tick(act);
    endtask

    function ghist_action random_action();
      ghist_action act = new();
      int oldest_ok = live.size() > 0 && cycle - live[0].spec_cycle >= 4;
      if ($urandom_range(99) < knobs.rec_pct && live.size() > 0 && oldest_ok) begin
        int eligible = 0;
        act.rec = 1;
        foreach (live[i]) if (cycle - live[i].spec_cycle >= 4) eligible = i + 1;
        act.rec_h.pick();
        act.rec_keep = $urandom_range(1);
        case ($urandom_range(
            9
        ))
          0: act.rec_src = `HF_GHIST_REC_CLEAR;
          1, 2: begin
            act.rec_src   = `HF_GHIST_REC_COMMIT;
            act.rec_block = 0;
            // the flushed block may commit in the same cycle when it is kept
            if (act.rec_keep && $urandom_range(1)) begin
              act.cm = 1;
              act.cm_h.pick();
            end
          end
          default: begin
            act.rec_src   = `HF_GHIST_REC_CKPT;
            act.rec_block = $urandom_range(eligible - 1);
            if ($urandom_range(99) < knobs.cm_pct && (act.rec_block > 0 || act.rec_keep)) begin
              act.cm = 1;
              act.cm_h.pick();
            end
          end
        endcase
        // A discarded block has no corrected bits. A restart keeps its random bits, which
        // the unit must ignore.
        if (act.rec_src != `HF_GHIST_REC_CLEAR && !act.rec_keep) act.rec_h.set(0, 2'b00);
        return act;
      end
      if (can_override() && $urandom_range(99) < knobs.ovr_pct) begin
        act.ovr = 1;
        act.ovr_h.pick();
      end
      if (can_spec(act) && $urandom_range(99) < knobs.spec_pct) begin
        act.spec = 1;
        act.spec_h.pick();
      end
      if (live.size() > 0 && cycle - live[0].spec_cycle >= 4 && $urandom_range(
              99
          ) < knobs.cm_pct) begin
        act.cm = 1;
        act.cm_h.pick();
      end
      return act;
    endfunction
  endclass
endpackage

module tb_ghist;
  import hf_tlm_pkg::*;
  import tb_ghist_pkg::*;

  logic clk = 0;
  always #5 clk = !clk;

  tb_ghist_if bus (.clk(clk));

  // ITTAGE folds, table t at [25 t +: 25] as {tag fold 8, tag fold 9, index fold 8}
  wire [`HF_ITTAGE_FOLDS_BUS_W-1:0] itt_folds;
  if (`HF_ITTAGE_TABLES == 0) begin : g_no_itt
    assign bus.it_fold_idx = '0;
    assign bus.it_fold_tag1 = '0;
    assign bus.it_fold_tag2 = '0;
  end
  for (genvar t = 0; t < `HF_ITTAGE_TABLES; t++) begin : g_itt
    assign bus.it_fold_idx[8*t+:8] = itt_folds[25*t+:8];
    assign bus.it_fold_tag1[9*t+:9] = itt_folds[25*t+8+:9];
    assign bus.it_fold_tag2[9*t+:9] = {1'b0, itt_folds[25*t+17+:8]};
  end

  hf_ghist dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .fold_idx(bus.fold_idx),
      .fold_tag1(bus.fold_tag1),
      .fold_tag2(bus.fold_tag2),
      .phist(bus.phist),
      .spec_itt_folds(itt_folds),
      .spec_valid(bus.spec_valid),
      .spec_ptr(bus.spec_ptr),
      .spec_cnt(bus.spec_cnt),
      .spec_bits(bus.spec_bits),
      .spec_taken(bus.spec_taken),
      .spec_pathbit(bus.spec_pathbit),
      .ovr_fire(bus.ovr_fire),
      .ovr_cnt(bus.ovr_cnt),
      .ovr_bits(bus.ovr_bits),
      .ovr_taken(bus.ovr_taken),
      .ovr_pathbit(bus.ovr_pathbit),
      .rec_valid(bus.rec_valid),
      .rec_src(bus.rec_src),
      .rec_ptr(bus.rec_ptr),
      .rec_cnt(bus.rec_cnt),
      .rec_bits(bus.rec_bits),
      .rec_taken(bus.rec_taken),
      .rec_pathbit(bus.rec_pathbit),
      .cm_valid(bus.cm_valid),
      .cm_cnt(bus.cm_cnt),
      .cm_bits(bus.cm_bits),
      .cm_taken(bus.cm_taken),
      .cm_pathbit(bus.cm_pathbit)
  );

  ghist_env env;
  int failed_tests;
  int passed_tests;

  task automatic finish_test(string name, int errors_before, int checks_before);
    int mismatches = env.errors - errors_before;
    int checks = env.checks - checks_before;
    if (mismatches == 0 && checks > 0) begin
      passed_tests++;
      $display("PASS ghist.%s (%0d checks)", name, checks);
    end else begin
      failed_tests++;
      $display("FAIL ghist.%s: %0d mismatches in %0d checks", name, mismatches, checks);
    end
  endtask

  // the older of two redirects restores from its own checkpoint
  task automatic test_older_after_younger();
    int errors_before = env.errors, checks_before = env.checks;
    ghist_action act;
    env.reset();
    for (int n = 0; n < 12; n++) env.spec_block(2, n[1:0], n[0], n[1]);
    env.idle(2);
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_CKPT;
    act.rec_block = 8;
    act.rec_keep = 1;
    act.rec_h.set(2, 2'b10, 1, 1);
    env.tick(act);
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_CKPT;
    act.rec_block = 3;
    act.rec_keep = 1;
    act.rec_h.set(1, 2'b01, 0, 0);
    env.tick(act);
    env.idle(3);
    for (int n = 0; n < 6; n++) env.spec_block(1, 2'b01, 1, n[0]);
    env.idle(4);

    // a younger block repaired, new blocks predicted, then an older block repaired
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_CKPT;
    act.rec_block = env.live.size() - 2;
    act.rec_keep = 1;
    act.rec_h.set(2, 2'b11, 1, 0);
    env.tick(act);
    env.idle(1);
    for (int n = 0; n < 5; n++) env.spec_block(2, 2'b01, 0, 0);
    env.idle(4);
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_CKPT;
    act.rec_block = 1;
    act.rec_keep = 0;
    act.rec_h.set(0, 2'b00, 0, 0);
    env.tick(act);
    env.idle(3);
    env.spec_block(2, 2'b11, 1, 1);
    env.idle(2);
    finish_test("older_after_younger", errors_before, checks_before);
  endtask

  // a flush restores the commit copy and shifts in the corrected bits
  task automatic test_flush();
    int errors_before = env.errors, checks_before = env.checks;
    ghist_action act;
    env.reset();
    for (int n = 0; n < 10; n++) env.spec_block(2, n[1:0] ^ 2'b10, 1, n[2]);
    env.idle(3);
    for (int n = 0; n < 5; n++) begin
      act = new();
      act.cm = 1;
      act.cm_h.set(n == 2 ? 2'd1 : 2'd2, n[1:0] + 2'd1, n[0], 1);
      env.tick(act);
    end
    for (int n = 0; n < 4; n++) env.spec_block(1, 2'b01, 0, 0);
    env.idle(4);
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_COMMIT;
    act.rec_block = 0;
    act.rec_keep = 1;
    act.rec_h.set(2, 2'b10, 1, 1);
    env.tick(act);
    env.idle(3);
    for (int n = 0; n < 4; n++) env.spec_block(2, 2'b11, 0, 0);
    env.idle(4);

    // the flushed block commits in the flush cycle itself
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_COMMIT;
    act.rec_block = 0;
    act.rec_keep = 1;
    act.rec_h.set(1, 2'b01, 0, 0);
    act.cm = 1;
    act.cm_h.set(1, 2'b01, 0, 0);
    env.tick(act);
    env.idle(3);
    env.spec_block(2, 2'b10, 1, 0);
    env.idle(2);

    // a restart clears both copies
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_CLEAR;
    env.tick(act);
    env.idle(3);
    for (int n = 0; n < 3; n++) env.spec_block(2, 2'b11, 1, 1);
    env.idle(4);
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_COMMIT;
    act.rec_block = 0;
    act.rec_keep = 0;
    act.rec_h.set(0, 2'b00, 0, 0);
    env.tick(act);
    env.idle(3);
    finish_test("flush_restart", errors_before, checks_before);
  endtask

  // Bits on a restart are ignored. Otherwise they reach the speculative copy alone, and a flush
  // followed by a restore of the flushed block mixes the two copies' heads.
  task automatic test_restart_bits();
    int errors_before = env.errors, checks_before = env.checks;
    ghist_action act;
    env.reset();
    for (int n = 0; n < 6; n++) env.spec_block(2, n[1:0], 1, n[0]);
    env.idle(4);
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_CLEAR;
    act.rec_h.set(2, 2'b11, 1, 1);
    env.tick(act);
    env.idle(3);
    for (int n = 0; n < 8; n++) env.spec_block(n[0] ? 2'd2 : 2'd1, n[1:0] ^ 2'b01, n[1], n[0]);
    env.idle(4);
    for (int n = 0; n < 3; n++) begin
      act = new();
      act.cm = 1;
      env.tick(act);
    end

    // flush of the oldest block, then a restore of its checkpoint
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_COMMIT;
    act.rec_block = 0;
    act.rec_keep = 1;
    act.rec_h.set(2, 2'b10, 0, 0);
    env.tick(act);
    env.idle(3);
    for (int n = 0; n < 3; n++) env.spec_block(2, 2'b11, 1, n[0]);
    env.idle(4);
    act = new();
    act.rec = 1;
    act.rec_src = `HF_GHIST_REC_CKPT;
    act.rec_block = 0;
    act.rec_keep = 1;
    act.rec_h.set(1, 2'b01, 1, 1);
    env.tick(act);
    env.idle(3);
    for (int n = 0; n < 4; n++) env.spec_block(2, n[1:0], 0, 0);
    env.idle(2);
    finish_test("restart_bits", errors_before, checks_before);
  endtask

  // the override cycle shows the checkpoint of the F2 block with its final bits
  task automatic test_override();
    int errors_before = env.errors, checks_before = env.checks;
    ghist_action act;
    env.reset();
    for (int n = 0; n < 5; n++) env.spec_block(1, 2'b01, 1, n[0]);
    env.ovr_next = 1;
    env.ovr_next_h.set(2, 2'b10, 1, 1);
    env.spec_block(1, 2'b01, 1, 1);
    act = new();
    act.ovr = 1;
    act.spec = 1;
    act.spec_h.set(1, 2'b01, 0, 0);
    env.tick(act);
    env.spec_block(2, 2'b11, 0, 0);
    env.ovr_next = 1;
    env.ovr_next_h.set(0, 2'b00, 1, 0);
    env.spec_block(0, 2'b00, 0, 0);
    act = new();
    act.ovr = 1;
    env.tick(act);
    env.idle(2);
    finish_test("override", errors_before, checks_before);
  endtask

  // more than 640 bits so that every fold evicts
  task automatic test_long_history();
    int errors_before = env.errors, checks_before = env.checks;
    env.reset();
    for (int n = 0; n < 420; n++) begin
      ghist_action act = new();
      act.spec = 1;
      act.spec_h.set(2, 2'($urandom_range(3)), 1'($urandom_range(1)), 1'($urandom_range(1)));
      act.cm = env.live.size() > 8;
      act.cm_h.set(2, 2'($urandom_range(3)), 1'($urandom_range(1)), 1'($urandom_range(1)));
      env.tick(act);
    end
    finish_test("long_history", errors_before, checks_before);
  endtask

  task automatic test_random(string name, int seed, int cycles, bit reset_midway);
    int errors_before = env.errors, checks_before = env.checks;
    void'($urandom(seed));
    if (!env.knobs.randomize()) $fatal(1, "knob randomization failed");
    env.reset();
    env.next_act = env.random_action();
    for (int n = 0; n < cycles; n++) begin
      env.draw_next = n + 1 < cycles && !(reset_midway && n == cycles / 2);
      env.tick(env.next_act);
      if (reset_midway && n == cycles / 2) begin
        env.reset(2);
        env.next_act = env.random_action();
      end
    end
    env.draw_next = 0;
    $display(
        "ghist.%s: spec %0d%% ovr %0d%% rec %0d%% cm %0d%%; %0d spec, %0d ovr, %0d rec, %0d cm",
        name, env.knobs.spec_pct, env.knobs.ovr_pct, env.knobs.rec_pct, env.knobs.cm_pct,
        env.counts["spec"], env.counts["ovr"], env.counts["rec"], env.counts["cm"]);
    finish_test(name, errors_before, checks_before);
  endtask

  initial begin
    string only;
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    env = new(bus);
    env.watchdog_limit = 200000;
    env.trace = $test$plusargs("trace");
    bus.rst_n = 0;
    env.idle_inputs();

    if (!$value$plusargs("only=%s", only)) only = "";
    if (only == "" || only == "older_after_younger") test_older_after_younger();
    if (only == "" || only == "flush_restart") test_flush();
    if (only == "" || only == "restart_bits") test_restart_bits();
    if (only == "" || only == "override") test_override();
    if (only == "" || only == "long_history") test_long_history();
    if (only == "" || only == "random_a") test_random("random_a", seed * 11 + 1, 20000, 0);
    if (only == "" || only == "random_b") test_random("random_b", seed * 11 + 2, 20000, 1);

    if (failed_tests != 0) begin
      $display("FAIL ghist: %0d of %0d tests failed", failed_tests, failed_tests + passed_tests);
      $fatal(1, "ghist tests failed");
    end
    $display("PASS ghist: %0d tests", passed_tests);
    $finish;
  end

endmodule
