`include "hf_defs.vh"

interface tb_tage_if (
    input logic clk
);
  logic rst_n;
  logic sweep_valid;
  logic [9:0] sweep_idx;
  logic req_valid;
  logic [`HF_VA_W-1:0] req_pc;
  logic [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] req_fold_idx;
  logic [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] req_fold_tag1;
  logic [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] req_fold_tag2;
  logic [`HF_PHIST_W-1:0] req_phist;
  logic [`HF_BTB_SLOTS-1:0] resp_taken;
  logic [`HF_BTB_SLOTS-1:0] resp_provided;
  logic [`HF_TAGE_META_W-1:0] resp_meta;
  logic upd_valid;
  logic [`HF_BTB_SLOTS-1:0] upd_mask;
  logic [`HF_BTB_SLOTS-1:0] upd_taken;
  logic [`HF_TAGE_META_W-1:0] upd_meta;
endinterface

package tb_tage_pkg;
  import hf_tlm_pkg::*;

  typedef bit [TageTables*TageRowW-1:0] fold_idx_t;
  typedef bit [TageTables*TagMax-1:0] fold_tag_t;

  class tage_ctx;
    va_t pc;
    fold_idx_t fold_idx;
    fold_tag_t fold_tag1;
    fold_tag_t fold_tag2;
    bit [PathW-1:0] phist;
    int bias[Slots];

    // place every table's row and tag directly, with an empty path history
    static function tage_ctx place(va_t pc, int unsigned rows[TageTables],
                                   bit [TagMax-1:0] tags[TageTables]);
      tage_ctx ctx = new();
      hf_pred_build build = hf_pred_build::native();
      bit [VaW-5:0] b = build.block(pc);
      ctx.pc = pc;
      ctx.phist = '0;
      for (int i = 0; i < TageTables; i++) begin
        bit [TageRowW-1:0] row = rows[i];
        bit [  TagMax-1:0] mask = (TagMax'(1) << build.tag_width[i]) - 1'b1;
        ctx.fold_idx[TageRowW*i+:TageRowW] = row ^ TageRowW'(b) ^ TageRowW'(b >> TageRowW);
        ctx.fold_tag1[TagMax*i+:TagMax] = (tags[i] ^ TagMax'(b)) & mask;
        ctx.fold_tag2[TagMax*i+:TagMax] = '0;
      end
      return ctx;
    endfunction
  endclass

  class tage_upd_item;
    hf_tage_read read;
    bit [Slots-1:0] mask;
    bit [Slots-1:0] taken;
    bit zero_meta;
    longint accepted_cycle = -1;
  endclass

  class tage_req_item;
    tage_ctx ctx;
    // issue only in the cycle this update is accepted
    tage_upd_item with_update;
    hf_tage_read read;
    longint issued_cycle = -1;
    bit done;
  endclass

  class tage_knobs;
    rand int unsigned req_pct;
    rand int unsigned drop_pct;
    rand int unsigned zero_meta_pct;
    rand int unsigned max_delay;
    constraint c_ranges {
      req_pct inside {[40 : 90]};
      drop_pct inside {[0 : 20]};
      zero_meta_pct inside {[1 : 5]};
      max_delay inside {[0 : 24]};
    }
  endclass

  class tage_env;
    virtual tb_tage_if vif;
    hf_tage_model model;
    longint cycle;
    int errors;
    int checks;
    longint watchdog_limit;
    tage_req_item req_q[$];
    tage_upd_item upd_q[$];
    tage_req_item in_flight[2];
    // random traffic
    bit random_on;
    tage_knobs knobs;
    tage_ctx pool[$];
    hf_tage_read trainable[$];
    longint train_at[$];
    int reads;
    int updates;

    function new(virtual tb_tage_if vif);
      this.vif = vif;
      model = new();
      knobs = new();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 20) $display("[%0d] ERROR tage: %s", cycle, text);
    endfunction

    task idle_inputs();
      vif.sweep_valid <= 0;
      vif.sweep_idx <= '0;
      vif.req_valid <= 0;
      vif.req_pc <= '0;
      vif.req_fold_idx <= '0;
      vif.req_fold_tag1 <= '0;
      vif.req_fold_tag2 <= '0;
      vif.req_phist <= '0;
      vif.upd_valid <= 0;
      vif.upd_mask <= '0;
      vif.upd_taken <= '0;
      vif.upd_meta <= '0;
    endtask

    // The inputs of the last tick are withdrawn first, because they would otherwise be taken at
    // one more edge before the reset and repeat an update the monitor has already matched.
    task reset_and_sweep(int reset_cycles = 4);
      idle_inputs();
      @(negedge vif.clk);
      vif.rst_n <= 0;
      idle_inputs();
      repeat (reset_cycles) @(negedge vif.clk);
      vif.rst_n <= 1;
      req_q.delete();
      upd_q.delete();
      trainable.delete();
      train_at.delete();
      foreach (in_flight[i]) in_flight[i] = null;
      model.reset();
      model.reset_plane();
      for (int i = 0; i < 1024; i++) begin
        vif.sweep_valid <= 1;
        vif.sweep_idx   <= i[9:0];
        @(negedge vif.clk);
        cycle++;
      end
      vif.sweep_valid <= 0;
      vif.sweep_idx   <= '0;
    endtask

    // one clock: drive at the falling edge, settle, sample what the next rising edge takes
    task tick();
      tage_req_item req = null;
      tage_upd_item upd = null;
      bit accepted;

      if (random_on) generate_traffic();

      if (upd_q.size() > 0) upd = upd_q[0];
      if (req_q.size() > 0) req = req_q[0];
      if (req != null && req.with_update != null && req.with_update != upd) req = null;

      vif.upd_valid <= upd != null;
      if (upd != null) begin
        vif.upd_mask  <= upd.mask;
        vif.upd_taken <= upd.taken;
        vif.upd_meta  <= upd.zero_meta ? '0 : upd.read.meta;
      end
      vif.req_valid <= req != null;
      if (req != null) begin
        vif.req_pc <= req.ctx.pc;
        vif.req_fold_idx <= req.ctx.fold_idx;
        vif.req_fold_tag1 <= req.ctx.fold_tag1;
        vif.req_fold_tag2 <= req.ctx.fold_tag2;
        vif.req_phist <= req.ctx.phist;
      end
      #2;
      accepted = upd != null;

      // responses of reads issued two cycles ago
      if (in_flight[1] != null) check_response(in_flight[1]);
      in_flight[1] = in_flight[0];
      in_flight[0] = null;

      // the read of this cycle goes first
      if (req != null) begin
        void'(req_q.pop_front());
        req.issued_cycle = cycle;
        req.read = model.predict(req.ctx.pc, req.ctx.fold_idx, req.ctx.fold_tag1, req.ctx.fold_tag2,
                                 req.ctx.phist);
        in_flight[0] = req;
        reads++;
      end
      if (accepted) begin
        void'(upd_q.pop_front());
        upd.accepted_cycle = cycle;
        if (!upd.zero_meta) void'(model.update(upd.read, upd.mask, upd.taken));
        updates++;
      end

      @(negedge vif.clk);
      cycle++;
      if (cycle > watchdog_limit) begin
        error($sformatf(
              "watchdog: %0d cycles, %0d reads and %0d updates pending",
              cycle,
              req_q.size(),
              upd_q.size()
              ));
        $display("FAIL tage watchdog");
        $fatal(1, "tage testbench watchdog");
      end
    endtask

    function void check_response(tage_req_item req);
      checks++;
      if (vif.resp_taken !== req.read.taken || vif.resp_provided !== req.read.provided)
        error($sformatf(
              "read of cycle %0d pc %h: taken %b provided %b, model taken %b provided %b",
              req.issued_cycle,
              req.ctx.pc,
              vif.resp_taken,
              vif.resp_provided,
              req.read.taken,
              req.read.provided
              ));
      if (vif.resp_meta[0] !== 1'b1) error("response metadata bit 0 is not set");
      req.read.meta = vif.resp_meta;
      req.done = 1;
      if (random_on) begin
        trainable.push_back(req.read);
        train_at.push_back(cycle + 1 + $urandom_range(knobs.max_delay));
      end
    endfunction

    task predict(tage_ctx ctx, output hf_tage_read read);
      tage_req_item req = new();
      req.ctx = ctx;
      req_q.push_back(req);
      while (!req.done) tick();
      read = req.read;
    endtask

    task train(hf_tage_read read, bit [Slots-1:0] mask, bit [Slots-1:0] taken, bit zero_meta = 0);
      tage_upd_item upd = new();
      upd.read = read;
      upd.mask = mask;
      upd.taken = taken;
      upd.zero_meta = zero_meta;
      upd_q.push_back(upd);
      while (upd.accepted_cycle < 0) tick();
    endtask

    task drain();
      while (req_q.size() > 0 || upd_q.size() > 0 || in_flight[0] != null || in_flight[1] != null)
        tick();
    endtask

    // random traffic: a pool of contexts with few distinct rows and tags
    function void build_pool(int size);
      pool.delete();
      for (int n = 0; n < size; n++) begin
        tage_ctx ctx = new();
        ctx.pc = '0;
        ctx.pc[7:5] = $urandom_range(7);
        ctx.pc[15:14] = $urandom_range(3);
        ctx.pc[31] = $urandom_range(1);
        for (int i = 0; i < TageTables; i++) begin
          ctx.fold_idx[TageRowW*i+:TageRowW] = $urandom_range(3);
          ctx.fold_tag1[TagMax*i+:TagMax] = $urandom_range(3);
          ctx.fold_tag2[TagMax*i+:TagMax] = $urandom_range(1);
        end
        ctx.phist = $urandom_range(3) << 7;
        foreach (ctx.bias[k]) ctx.bias[k] = $urandom_range(2) * 45 + 5;
        pool.push_back(ctx);
      end
    endfunction

    function void generate_traffic();
      tage_upd_item upd;
      tage_ctx ctx;
      if (req_q.size() == 0 && trainable.size() < FtqDepth && $urandom_range(
              99
          ) < knobs.req_pct) begin
        tage_req_item req = new();
        req.ctx = pool[$urandom_range(pool.size()-1)];
        req_q.push_back(req);
      end
      if (upd_q.size() == 0 && trainable.size() > 0 && train_at[0] <= cycle) begin
        hf_tage_read read = trainable.pop_front();
        void'(train_at.pop_front());
        if ($urandom_range(99) < knobs.drop_pct) return;
        upd = new();
        upd.read = read;
        upd.zero_meta = $urandom_range(99) < knobs.zero_meta_pct;
        ctx = null;
        foreach (pool[i]) if (pool[i].pc == read.pc) ctx = pool[i];
        // legal mask and outcome pairs: only the exit is taken, and nothing after it trains
        case ($urandom_range(
            2
        ))
          0: begin
            upd.mask  = 2'b01;
            upd.taken = {1'b0, $urandom_range(99) < (ctx != null ? ctx.bias[0] : 50)};
          end
          1: begin
            upd.mask  = 2'b10;
            upd.taken = {$urandom_range(99) < (ctx != null ? ctx.bias[1] : 50), 1'b0};
          end
          default: begin
            upd.mask  = 2'b11;
            upd.taken = {$urandom_range(99) < (ctx != null ? ctx.bias[1] : 50), 1'b0};
          end
        endcase
        upd_q.push_back(upd);
      end
    endfunction
  endclass
endpackage

module tb_tage;
  import hf_tlm_pkg::*;
  import tb_tage_pkg::*;

  logic clk = 0;
  always #5 clk = !clk;

  tb_tage_if bus (.clk(clk));

  hf_tage dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .sweep_valid(bus.sweep_valid),
      .sweep_idx(bus.sweep_idx),
      .req_valid(bus.req_valid),
      .req_pc(bus.req_pc),
      .req_fold_idx(bus.req_fold_idx),
      .req_fold_tag1(bus.req_fold_tag1),
      .req_fold_tag2(bus.req_fold_tag2),
      .req_phist(bus.req_phist),
      .resp_taken(bus.resp_taken),
      .resp_provided(bus.resp_provided),
      .resp_meta(bus.resp_meta),
      .upd_valid(bus.upd_valid),
      .upd_mask(bus.upd_mask),
      .upd_taken(bus.upd_taken),
      .upd_meta(bus.upd_meta)
  );

  bind hf_tage hf_tage_mon monitor (.*);

  tage_env env;
  int failed_tests;
  int passed_tests;

  int reads_before;
  int checks_before;

  task automatic start_test();
    reads_before = env.reads;
    checks_before = env.checks;
    env.model.decays = 0;
    env.model.allocations = 0;
    env.model.alloc_failures = 0;
  endtask

  task automatic finish_test(string name, int errors_before, string problem = "");
    int mismatches = env.errors - errors_before;
    if (env.checks == checks_before) problem = {problem, " nothing checked"};
    if (mismatches == 0 && problem == "") begin
      passed_tests++;
      $display("PASS tage.%s (%0d reads, %0d checks)", name, env.reads - reads_before,
               env.checks - checks_before);
    end else begin
      failed_tests++;
      $display("FAIL tage.%s: %0d mismatches %s", name, mismatches, problem);
    end
  endtask

  function automatic void rows_all(output int unsigned rows[TageTables], input int unsigned row);
    foreach (rows[i]) rows[i] = row;
  endfunction

  // the two longest tables, T7 and T8 in P, T3 and T4 in E
  localparam int Next = TageTables - 2;
  localparam int Last = TageTables - 1;

  // a context whose tables all miss except where tags are given as zero
  function automatic tage_ctx ctx_at(va_t pc, int unsigned row, bit [TagMax-1:0] other_tag,
                                     int t7_row = -1, bit [TagMax-1:0] t7_tag = '1, int t8_row = -1,
                                     bit [TagMax-1:0] t8_tag = '1);
    int unsigned rows[TageTables];
    bit [TagMax-1:0] tags[TageTables];
    foreach (rows[i]) begin
      rows[i] = row;
      tags[i] = other_tag;
    end
    if (t7_row >= 0) begin
      rows[Next] = t7_row;
      tags[Next] = t7_tag;
    end
    if (t8_row >= 0) begin
      rows[Last] = t8_row;
      tags[Last] = t8_tag;
    end
    return tage_ctx::place(pc, rows, tags);
  endfunction

  // reads before the update in the same cycle miss it, reads one cycle later see it
  task automatic test_visibility();
    int errors_before = env.errors;
    string problem = "";
    tage_ctx ctx = ctx_at(48'h0000_1234_5660, 17, 13'h5a);
    hf_tage_read first, same, next;
    tage_req_item same_req = new(), next_req = new();
    tage_upd_item upd = new();

    start_test();
    env.reset_and_sweep();
    env.predict(ctx, first);
    upd.read = first;
    upd.mask = 2'b01;
    upd.taken = 2'b01;
    same_req.ctx = ctx;
    same_req.with_update = upd;
    next_req.ctx = ctx;
    env.upd_q.push_back(upd);
    env.req_q.push_back(same_req);
    env.req_q.push_back(next_req);
    env.drain();
    if (same_req.issued_cycle != upd.accepted_cycle || next_req.issued_cycle != upd.accepted_cycle + 1)
      problem = $sformatf(
          "reads issued in cycles %0d and %0d, update accepted in %0d",
          same_req.issued_cycle,
          next_req.issued_cycle,
          upd.accepted_cycle
      );
    else if (same_req.read.taken[0] != 0 || next_req.read.taken[0] != 1 || !next_req.read.provided[0])
      problem = "model did not separate the two reads";
    finish_test("visibility", errors_before, problem);
  endtask

  // two reads of one row before either update: the second update takes the first one's write as
  // the row's old value, so both allocations survive
  task automatic test_whole_row();
    int errors_before = env.errors;
    string problem = "";
    tage_ctx ctx = ctx_at(48'h0000_0abc_d000, 99, 13'h66);
    hf_tage_read first, second, after;

    start_test();
    env.reset_and_sweep();
    env.predict(ctx, first);
    env.predict(ctx, second);
    env.train(first, 2'b01, 2'b01);
    env.train(second, 2'b10, 2'b10);
    env.predict(ctx, after);
    if (after.taken != 2'b11 || after.provided != 2'b11) problem = "model scenario broken";

    // an update with metadata bit 0 clear is ignored
    env.predict(ctx, first);
    env.train(first, 2'b01, 2'b01, 1);
    env.predict(ctx, after);
    if (after.taken != 2'b11) problem = "model trained on an unread block";
    env.drain();
    finish_test("whole_row", errors_before, problem);
  endtask

  // failure counter at 254, then an increment, the decaying failure and an allocation back to back
  task automatic test_decay();
    int errors_before = env.errors;
    string problem = "";
    va_t pc = 48'h0000_0040_8000;
    tage_ctx ctx_d = ctx_at(pc, 10, 13'h11);
    tage_ctx ctx_b = ctx_at(pc, 20, 13'h21, -1, '1, 20, 13'h0);
    tage_ctx ctx_a = ctx_at(pc, 30, 13'h31, 30, 13'h0, 20, 13'h55);
    tage_ctx ctx_e = ctx_at(pc, 40, 13'h41, -1, '1, 40, 13'h0);
    tage_ctx ctx_h = ctx_at(pc, 50, 13'h51, -1, '1, 50, 13'h0);
    tage_ctx ctx_a3 = ctx_at(pc, 60, 13'h61, 60, 13'h0, 50, 13'h33);
    tage_ctx probe_e = ctx_at(pc, 70, 13'h71, 70, 13'h0, 40, 13'h77);
    tage_ctx probe_h = ctx_at(pc, 80, 13'h81, 80, 13'h0, 50, 13'h88);
    hf_tage_read read, read_e, read_a, read_a3;
    tage_upd_item upd_e = new(), upd_a = new(), upd_a3 = new();

    start_test();
    env.reset_and_sweep();

    // bimodal of both slots taken
    env.predict(ctx_d, read);
    env.train(read, 2'b11, 2'b11);
    // entry under test E gets u 1, entry H (slot 1) gets u 2
    env.predict(ctx_e, read);
    env.train(read, 2'b01, 2'b00);
    repeat (2) begin
      env.predict(ctx_h, read);
      env.train(read, 2'b10, 2'b00);
    end
    // probe providers saturated not taken
    repeat (3) begin
      env.predict(probe_e, read);
      env.train(read, 2'b01, 2'b00);
      env.predict(probe_h, read);
      env.train(read, 2'b10, 2'b00);
    end
    if (env.model.u[Last][40][0] != 1 || env.model.u[Last][50][1] != 2 || env.model.fail_count != 0)
      problem = "model setup broken";

    // 254 failed allocations
    for (int n = 0; n < 254 && problem == ""; n++) begin
      env.predict(ctx_b, read);
      env.train(read, 2'b01, 2'b00);
      env.predict(ctx_a, read);
      env.train(read, 2'b01, {1'b0, !read.taken[0]});
      if (env.model.fail_count != n + 1)
        problem = $sformatf("model failure count %0d at step %0d", env.model.fail_count, n);
    end
    env.predict(ctx_b, read);
    env.train(read, 2'b01, 2'b00);

    // all reads first, then three updates in consecutive cycles
    env.predict(ctx_e, read_e);
    env.predict(ctx_a, read_a);
    env.predict(ctx_a3, read_a3);
    upd_e.read   = read_e;
    upd_e.mask   = 2'b01;
    upd_e.taken  = 2'b00;
    upd_a.read   = read_a;
    upd_a.mask   = 2'b01;
    upd_a.taken  = {1'b0, !read_a.taken[0]};
    upd_a3.read  = read_a3;
    upd_a3.mask  = 2'b01;
    upd_a3.taken = 2'b01;
    env.upd_q.push_back(upd_e);
    env.upd_q.push_back(upd_a);
    env.upd_q.push_back(upd_a3);
    env.drain();
    if (upd_a.accepted_cycle != upd_e.accepted_cycle + 1 ||
        upd_a3.accepted_cycle != upd_a.accepted_cycle + 1)
      problem = $sformatf(
          "updates accepted in cycles %0d %0d %0d, not consecutive",
          upd_e.accepted_cycle,
          upd_a.accepted_cycle,
          upd_a3.accepted_cycle
      );
    // the decay reaches E's queued increment, and H's row is rewritten from its remembered write,
    // which the decay cleared as well
    if (env.model.decays != 1 || env.model.u[Last][40][0] != 0 || env.model.u[Last][50][1] != 0)
      problem = {problem, " model decay scenario broken"};

    // E is allocated over; H is probed for the monitor's comparison only
    env.predict(probe_e, read);
    env.train(read, 2'b01, 2'b01);
    env.predict(probe_e, read);
    if (read.provider[0] != Last) problem = {problem, " model probe E"};
    env.predict(probe_h, read);
    env.train(read, 2'b10, 2'b10);
    env.predict(probe_h, read);
    env.predict(ctx_a3, read);
    env.drain();
    finish_test("decay", errors_before, problem);
  endtask

  task automatic test_random(string name, int seed, int cycles, bit reset_midway);
    int errors_before = env.errors;
    longint stop;
    void'($urandom(seed));
    if (!env.knobs.randomize()) $fatal(1, "knob randomization failed");
    start_test();
    env.reset_and_sweep();
    env.build_pool(24);
    env.random_on = 1;
    stop = env.cycle + cycles;
    while (env.cycle < stop) begin
      env.tick();
      if (reset_midway && env.cycle == stop - cycles / 2) begin
        // reset under traffic
        env.random_on = 0;
        env.reset_and_sweep(3);
        env.random_on = 1;
      end
    end
    env.random_on = 0;
    env.trainable.delete();
    env.train_at.delete();
    env.drain();
    $display("tage.%s: req %0d%% drop %0d%% delay %0d, %0d allocations, %0d failures, %0d decays",
             name, env.knobs.req_pct, env.knobs.drop_pct, env.knobs.max_delay,
             env.model.allocations, env.model.alloc_failures, env.model.decays);
    finish_test(name, errors_before);
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    env = new(bus);
    env.watchdog_limit = 400000;
    bus.rst_n = 0;
    env.idle_inputs();

    test_visibility();
    test_whole_row();
    test_decay();
    test_random("random_a", seed * 7 + 1, 30000, 0);
    test_random("random_b", seed * 7 + 2, 30000, 1);

    if (mon_errors != 0) begin
      failed_tests++;
      $display("FAIL tage.monitor: %0d mismatches in %0d checks", mon_errors, mon_checks);
    end else $display("PASS tage.monitor (%0d checks)", mon_checks);
    if (failed_tests != 0) begin
      $display("FAIL tage: %0d of %0d tests failed", failed_tests, failed_tests + passed_tests);
      $fatal(1, "tage tests failed");
    end
    $display("PASS tage: %0d tests", passed_tests);
    $finish;
  end

endmodule
