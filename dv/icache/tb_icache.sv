`include "hf_defs.vh"

bind hf_icache hf_icache_checker u_icache_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_open),
    .rd_probe(rd_probe),
    .rd_protect(rd_protect),
    .rd_ways(rd_ways),
    .cmp_reread(reread),
    .cmp_valid(cmp_valid),
    .cmp_hit(cmp_hit),
    .cmp_way_read(cmp_way_read),
    .tag_en({g_way[3].u_tag.en, g_way[2].u_tag.en, g_way[1].u_tag.en, g_way[0].u_tag.en}),
    .data_en({
      g_way[3].u_data_hi.en,
      g_way[3].u_data_lo.en,
      g_way[2].u_data_hi.en,
      g_way[2].u_data_lo.en,
      g_way[1].u_data_hi.en,
      g_way[1].u_data_lo.en,
      g_way[0].u_data_hi.en,
      g_way[0].u_data_lo.en
    }),
    .cmp_wait(cmp_wait && cmp_valid && !cmp_hit),
    .cmp_alloc(alloc_demand),
    .cmp_id(cmp_id),
    .fl_valid(fl_valid),
    .fl_id(fl_id),
    .fl_install(done_fill),
    .fl_error(fl_error),
    .busy_reg(ms_busy),
    .busy_match(u_mshr.busy_match),
    .held_match(u_mshr.held_match),
    .compare(rd_fire || reread),
    .way_hit(way_hit),
    .ways_read(rd_ways_reg),
    .hit_way(hit_way),
    .held_hit(ms_held_hit),
    .held_way(ms_held_way),
    .hit_data(hit_data),
    .held_data(ms_held_data),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast)
);

module tb_icache;
  import hf_icache_tb_pkg::*;

  logic clk = 0;
  always #5 clk = ~clk;

  hf_icache_if ifc (clk);

  hf_icache dut (
      .clk(clk),
      .rst_n(ifc.rst_n),
      .rd_valid(ifc.rd_valid),
      .rd_ready(ifc.rd_ready),
      .rd_set(ifc.rd_set),
      .rd_half(ifc.rd_half),
      .rd_ways(ifc.rd_ways),
      .rd_probe(ifc.rd_probe),
      .rd_protect(ifc.rd_protect),
      .pf_room(ifc.pf_room),
      .cmp_valid(ifc.cmp_valid),
      .cmp_tag(ifc.cmp_tag),
      .cmp_hit(ifc.cmp_hit),
      .cmp_way(ifc.cmp_way),
      .cmp_way_read(ifc.cmp_way_read),
      .cmp_reread_ok(1'b0),
      .cmp_reread(),
      .cmp_data(ifc.cmp_data),
      .cmp_wait(ifc.cmp_wait),
      .cmp_id(ifc.cmp_id),
      .ev_miss(ifc.ev_miss),
      .fl_valid(ifc.fl_valid),
      .fl_id(ifc.fl_id),
      .fl_install(ifc.fl_install),
      .fl_way(ifc.fl_way),
      .fl_error(ifc.fl_error),
      .hold(ifc.hold),
      .ev_pf_issue(ifc.ev_pf_issue),
      .ev_pf_used(ifc.ev_pf_used),
      .ev_pf_evict(ifc.ev_pf_evict),
      .ev_pf_drop(ifc.ev_pf_drop),
      .inv_all(ifc.inv_all),
      .nofill_all(ifc.nofill_all),
      .m_axi_arvalid(ifc.m_axi_arvalid),
      .m_axi_arready(ifc.m_axi_arready),
      .m_axi_arid(ifc.m_axi_arid),
      .m_axi_araddr(ifc.m_axi_araddr),
      .m_axi_arlen(ifc.m_axi_arlen),
      .m_axi_arsize(ifc.m_axi_arsize),
      .m_axi_arburst(ifc.m_axi_arburst),
      .m_axi_arcache(ifc.m_axi_arcache),
      .m_axi_arprot(ifc.m_axi_arprot),
      .m_axi_rvalid(ifc.m_axi_rvalid),
      .m_axi_rready(ifc.m_axi_rready),
      .m_axi_rid(ifc.m_axi_rid),
      .m_axi_rdata(ifc.m_axi_rdata),
      .m_axi_rresp(ifc.m_axi_rresp),
      .m_axi_rlast(ifc.m_axi_rlast)
  );

`ifdef HF_BUILD_E
  localparam string Unit = "icache_e";
`else
  localparam string Unit = "icache";
`endif

  ic_env env;
  string test_name = "random";
  int seed = 1;
  longint max_cycles = 200000;
  longint cycles;
  int unmet;
  string known_arg;
  bit known_list[string];
  int known;
  string kinds;

  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) begin
      $display("FAIL %s.%s: watchdog expired after %0d cycles", Unit, test_name, cycles);
      $fatal(1);
    end
  end

  function void need(string name, int min);
    if (env.sb.get(name) < min) begin
      unmet++;
      $display("  coverage %s is %0d, at least %0d needed", name, env.sb.get(name), min);
    end
  endfunction

  function tag_t new_tag();
    return tag_t'($urandom);
  endfunction

  function set_t new_set();
    return set_t'($urandom);
  endfunction

  task automatic wait_completion();
    int n = 0;
    while (env.model.done_q.size() == 0 && n < 2000) begin
      env.idle();
      n++;
    end
  endtask

  // tests

  task automatic test_basic();
    set_t set = new_set();
    set_t other = set + 1'b1;
    tag_t tags[4];
    foreach (tags[i]) tags[i] = new_tag();

    env.reset(3);
    env.fetch(set, tags[0]);
    env.drain();
    for (int i = 1; i < 4; i++) begin
      env.fetch(set, tags[i]);
      env.drain();
    end
    foreach (tags[i]) begin
      for (int h = 0; h < Windows; h++) begin
        env.read(set, tags[i], win_t'(h), '1);
        env.read(set, tags[i], win_t'(h), 4'(1 << $urandom_range(3)));
        env.read(set, tags[i], win_t'(h), 4'(1 << i));
      end
    end
    env.idle(2);

    env.read(other, tags[0], 0, '1, 0);
    env.idle(3);
    if (!env.model.idle()) env.sb.fail(env.cycle, "a compare without cmp_valid started a refill");
    env.fetch(other, tags[0], TopWindow);
    env.drain();
    env.read(other, tags[0], TopWindow);
    env.read(other, tags[0], 0);
    env.read(set, tags[3], TopWindow, 4'b1000);
    env.idle(2);

    need("install", 5);
    need("hit", 27);
    need("data_checked", 14);
    need("hit_unread", 1);
    need("miss_not_live", 1);
  endtask

  task automatic test_merge();
    set_t set;
    tag_t tag;

    env.reset(2);
    env.slave.lat_min = 12;
    env.slave.lat_max = 40;
    repeat (4) begin
      int n = 0;
      set = new_set();
      tag = new_tag();
      while (!env.model.line_valid(
          tag, set
      ) && n < 500) begin
        env.read(set, tag, win_t'($urandom));
        n++;
      end
      env.read(set, tag);
      env.read(set, tag);
      env.idle(2);
    end

    set = new_set();
    tag = new_tag();
    env.slave.hold = 1;
    env.fetch(set, tag);
    // four colours in P, two in E, where the second fetch below is a merge
    env.fetch(set ^ set_t'(8'h40), tag);
    env.fetch(set ^ set_t'(8'hc0), tag);
    env.fetch(set, tag);
    env.slave.hold = 0;
    env.drain();
    env.read(set, tag);
    env.read(set ^ set_t'(8'h40), tag);
    env.idle(2);

    env.slave.ar_ready_pct = 0;
    env.slave.hold = 1;
    for (int i = 0; i < Buffers + 3; i++) begin
      env.read(new_set(), new_tag());
      env.idle();
    end
    env.slave.ar_ready_pct = 60;
    env.slave.hold = 0;
    env.drain();

    need("merge", 20);
    need("retry_done", 2);
    need("retry_full", 3);
    need("alloc_other_colour", Colours > 2 ? 2 : 1);
  endtask

  task automatic test_axi();
    env.reset(2);
    env.slave.ar_ready_pct = 25;
    env.slave.beat_pct = 60;
    env.slave.lat_min = 0;
    env.slave.lat_max = 30;
    env.read_pct = 80;
    env.pool_pct = 100;
    env.make_pools(24, 40);
    env.run_random(4000);
    env.drain();

    env.slave.ar_ready_pct = 100;
    env.slave.beat_pct = 100;
    env.slave.lat_max = 3;
    env.run_random(3000);
    env.drain();

    need("ar_stall", 50);
    need("ar_out_of_order", 10);
    need("r_interleave", 50);
    need("alloc", 100);
    need("retry_full", 1);
    need("data_checked", 200);
  endtask

  task automatic test_victim();
    set_t set = new_set();
    set_t other = set ^ set_t'(8'h11);
    tag_t tags[$];

    env.reset(2);
    for (int i = 0; i < 14; i++) begin
      tags.push_back(new_tag());
      env.fetch(set, tags[i]);
      env.drain();
    end
    for (int i = 10; i < 14; i++) env.read(set, tags[i]);
    env.idle(2);

    for (int i = 0; i < 6; i++) begin
      env.fetch(other, new_tag());
      env.drain();
    end
    for (int i = 0; i < 8; i++) begin
      env.fetch(i % 2 ? set : other, new_tag());
      env.drain();
    end

    begin
      ic_op op = new();
      op.inv_all = 1;
      env.step(op);
    end
    for (int i = 0; i < 6; i++) begin
      env.fetch(set, new_tag());
      env.drain();
    end
    env.idle(2);

    need("install", 34);
    need("install_plru", 20);
  endtask

  task automatic test_error();
    set_t sets[6];
    tag_t tags[6];

    env.reset(2);
    env.slave.err_pct = 100;
    foreach (sets[i]) begin
      sets[i] = new_set();
      tags[i] = new_tag();
      env.fetch(sets[i], tags[i]);
      env.read(sets[i], tags[i]);
      env.drain();
    end
    env.slave.err_pct = 0;
    foreach (sets[i]) begin
      env.fetch(sets[i], tags[i]);
      env.drain();
      env.read(sets[i], tags[i], TopWindow);
    end
    env.idle(2);

    env.slave.err_pct = 30;
    env.make_pools(8, 12);
    env.run_random(3000);
    env.drain();

    need("fill_error", 10);
    need("slverr", 2);
    need("decerr", 2);
    need("hit", 6);
  endtask

  task automatic test_fence();
    set_t sets[6];
    tag_t tags[6];
    ic_op op;

    env.reset(2);
    foreach (sets[i]) begin
      sets[i] = new_set();
      tags[i] = new_tag();
      env.fetch(sets[i], tags[i]);
    end
    env.drain();

    // read in the cycle of inv_all
    env.read(sets[0], tags[0], 0, '1, 1, 1);
    env.idle();
    env.drain();
    env.read(sets[1], tags[1]);
    env.idle();
    env.drain();

    // install in the cycle of inv_all
    env.fetch(sets[2], tags[2]);
    wait_completion();
    op = new();
    op.inv_all = 1;
    env.step(op);
    env.read(sets[2], tags[2]);
    env.idle();
    env.drain();

    // buffers busy at nofill_all
    env.slave.hold = 1;
    for (int i = 3; i < 6; i++) env.fetch(sets[i], tags[i]);
    op = new();
    op.nofill_all = 1;
    env.step(op);
    env.slave.hold = 0;
    env.drain();
    for (int i = 3; i < 6; i++) begin
      env.read(sets[i], tags[i]);
      env.idle();
    end
    env.drain();

    // allocation in the cycle of nofill_all, then a second miss to the line
    env.slave.hold = 1;
    env.read(sets[0], tags[0] ^ 32'h1);
    op = new();
    op.nofill_all = 1;
    env.step(op);
    env.idle(3);
    env.fetch(sets[0], tags[0] ^ 32'h1);
    env.slave.hold = 0;
    env.drain();
    env.read(sets[0], tags[0] ^ 32'h1);
    env.idle(2);

    // nofill_all in the cycle of a completion
    env.fetch(sets[1], tags[1] ^ 32'h2);
    wait_completion();
    op = new();
    op.nofill_all = 1;
    env.step(op);
    env.read(sets[1], tags[1] ^ 32'h2);
    env.idle();
    env.drain();

    // no-fill buffers with an error beat
    env.slave.err_pct = 100;
    env.slave.hold = 1;
    env.fetch(sets[2], tags[2] ^ 32'h3);
    env.fetch(sets[3], tags[3] ^ 32'h3);
    op = new();
    op.nofill_all = 1;
    env.step(op);
    env.slave.hold = 0;
    env.drain();
    env.slave.err_pct = 0;

    // an error completing in the cycle of inv_all
    env.slave.err_pct = 100;
    env.fetch(sets[4], tags[4] ^ 32'h4);
    wait_completion();
    env.slave.err_pct = 0;
    op = new();
    op.inv_all = 1;
    env.step(op);
    env.drain();

    // nofill_all alone, then inv_all alone, under traffic
    env.make_pools(6, 10);
    env.nofill_pct = 8;
    env.run_random(3000);
    env.nofill_pct = 0;
    env.inv_pct = 4;
    env.run_random(3000);
    env.drain();

    need("read_in_inv", 1);
    need("fill_in_inv", 1);
    need("error_in_inv", 1);
    need("fill_in_nofill", 1);
    need("nofill_with_error", 2);
    need("fill_nofill", 6);
    need("alloc_in_nofill", 1);
    need("alloc_beside_nofill", 1);
    need("nofill_busy", 5);
    need("inv_all", 5);
  endtask

  task automatic test_reset();
    set_t set = new_set();
    tag_t tag = new_tag();

    // reset alone
    env.reset(1);
    env.fetch(set, tag);
    env.drain();
    env.read(set, tag);
    env.idle(4);
    env.reset(1);
    env.read(set, tag);
    env.idle();
    env.drain();
    env.reset(3);
    env.read(set, tag);
    env.idle();
    env.drain();

    // reset with refills in flight
    env.make_pools(6, 16);
    env.pool_pct = 100;
    for (int i = 0; i < 8; i++) begin
      env.slave.ar_ready_pct = (i % 2) ? 10 : 70;
      env.slave.lat_min = 4;
      env.slave.lat_max = 30;
      env.run_random(200 + $urandom_range(200));
      while (env.model.busy_count() == 0) env.run_random(1);
      env.reset($urandom_range(4, 1));
      env.step(env.rand_op());
      begin
        ic_op op = env.rand_op();
        op.rd_valid = 1;
        env.step(op);
      end
      env.run_random(100);
    end
    env.slave.ar_ready_pct = 70;
    env.drain();

    need("reset_busy", 8);
    need("reset_ar_pending", 2);
    need("read_after_reset", 6);
    need("hit", 20);
  endtask

  task automatic test_random();
    env.reset(3);
    for (int phase = 0; phase < 8; phase++) begin
      env.slave.ar_ready_pct = $urandom_range(100, 10);
      env.slave.beat_pct = $urandom_range(100, 30);
      env.slave.lat_min = $urandom_range(4);
      env.slave.lat_max = env.slave.lat_min + $urandom_range(40);
      env.slave.err_pct = $urandom_range(3) == 0 ? $urandom_range(25) : 0;
      env.read_pct = $urandom_range(95, 40);
      env.one_way_pct = $urandom_range(80);
      env.live_pct = $urandom_range(100, 70);
      env.inv_pct = $urandom_range(3) == 0 ? $urandom_range(6) : 0;
      env.nofill_pct = $urandom_range(3) == 0 ? $urandom_range(6) : 0;
      env.probe_pct = $urandom_range(3) == 0 ? 0 : $urandom_range(40);
      env.protect_pct = $urandom_range(3) == 0 ? 0 : $urandom_range(60);
      env.hold_max = $urandom_range(30, 1);
      env.make_pools($urandom_range(20, 3), $urandom_range(30, 5));
      env.run_random(5000);
      if (phase % 3 == 2) begin
        env.reset($urandom_range(3, 1));
        begin
          ic_op op = env.rand_op();
          op.rd_valid = 1;
          env.step(op);
        end
      end
    end
    env.drain();

    need("hit", 2000);
    need("alloc", 300);
    need("merge", 100);
    need("install_plru", 50);
    need("hit_held", 20);
    need("pf_issue", 50);
    need("pf_used_hit", 5);
    need("pf_used_merge", 5);
    need("pf_evict", 5);
    need("protect_wait", 100);
  endtask

  // Completions meet rd_protect: fast bursts of many buffers, so that last beats come in
  // consecutive cycles, under runs of rd_protect long enough to fill the completion queue and
  // force its head out, with reads, probes, fences and resets beside them.
  task automatic test_protect();
    env.reset(2);
    env.slave.ar_ready_pct = 100;
    env.slave.beat_pct = 100;
    env.slave.lat_min = 0;
    env.slave.lat_max = 6;
    env.read_pct = 90;
    env.pool_pct = 90;
    env.probe_pct = 20;
    env.hold_max = 4;
    env.make_pools(8, 30);
    for (int phase = 0; phase < 6; phase++) begin
      env.protect_pct = phase % 2 == 0 ? 95 : 50;
      env.inv_pct = phase == 3 ? 4 : 0;
      env.nofill_pct = phase == 4 ? 6 : 0;
      env.run_random(3000);
      if (phase == 2) env.reset(1);
    end
    env.protect_pct = 0;
    env.drain();

    need("protect_wait", 500);
    need("protect_forced", 100);
    need("queue_three", 20);
    need("install", 200);
    need("merge", 20);
  endtask

  // a woken block reads its line from the buffer after installs have evicted it
  task automatic test_held();
    set_t set = new_set();
    tag_t first;
    tag_t others[$];

    env.reset(2);
    env.hold_min = 100;
    env.hold_max = 100;
    repeat (3) begin
      first = new_tag();
      env.slave.hold = 1;
      env.fetch(set, first, 0);
      repeat (5) begin
        tag_t t = new_tag();
        others.push_back(t);
        env.fetch(set, t, TopWindow);
      end
      env.slave.hold = 0;
      env.drain();
      env.read(set, first, 0);
      env.read(set, first, TopWindow, 4'b0001);
      env.idle(2);
      others.delete();
    end

    // released buffers leave the line to the arrays
    env.hold_min = 1;
    env.hold_max = 3;
    env.slave.hold = 1;
    first = new_tag();
    env.fetch(set, first);
    env.slave.hold = 0;
    env.drain();
    env.idle(8);
    env.read(set, first);
    env.idle(2);

    // a held buffer survives a read in the cycle of its release and is freed by inv_all
    env.hold_min = 50;
    env.hold_max = 50;
    env.slave.hold = 1;
    first = new_tag();
    env.fetch(set, first);
    env.slave.hold = 0;
    env.drain();
    begin
      ic_op op = new();
      op.inv_all = 1;
      env.step(op);
    end
    env.read(set, first);
    env.drain();

    // held buffers are not free for allocation
    env.hold_min = 400;
    env.hold_max = 400;
    for (int i = 0; i < 8; i++) env.fetch(new_set(), new_tag());
    env.drain();
    for (int i = 0; i < 3; i++) env.fetch(new_set(), new_tag());
    env.drain();
    env.hold_min = 1;
    env.hold_max = 6;

    env.hold_noise_pct = 20;
    env.make_pools(3, 12);
    env.one_way_pct = 60;
    env.run_random(6000);
    env.drain();

    need("hit_held", 15);
    need("hit_held_evicted", 3);
    need("retry_full", 1);
    need("install_plru", 20);
  endtask

  // probes allocate buffers that install without a waiting block
  task automatic test_prefetch();
    set_t set = new_set();
    tag_t a;
    tag_t b;
    tag_t pool[$];

    env.reset(2);

    // a probe miss allocates, and a later demand access merges or hits
    a = new_tag();
    env.slave.hold = 1;
    env.probe(set, a);
    env.idle(2);
    env.probe(set, a);
    env.idle(2);
    env.fetch(set, a);
    env.slave.hold = 0;
    env.drain();
    env.read(set, a);
    env.idle(2);
    b = new_tag();
    env.probe(set, b);
    env.drain();
    env.read(set, b, TopWindow);
    env.idle(2);
    env.probe(set, b);
    env.idle(2);

    // a prefetched line evicted unused
    a = new_tag();
    env.probe(set, a);
    env.drain();
    repeat (6) begin
      env.fetch(set, new_tag());
      env.drain();
    end

    // prefetched lines invalidated unused
    repeat (5) begin
      env.probe(new_set(), new_tag());
      env.drain();
    end
    begin
      ic_op op = new();
      op.inv_all = 1;
      env.step(op);
    end
    env.drain();

    // probes need two free buffers; a killed probe does nothing
    env.slave.hold = 1;
    for (int i = 0; i < 7; i++) env.fetch(new_set(), new_tag());
    env.probe(new_set(), new_tag());
    env.idle();
    env.probe(new_set(), new_tag(), 0);
    env.idle();
    env.slave.hold = 0;
    env.drain();

    env.probe_pct = 40;
    env.make_pools(6, 20);
    env.run_random(6000);
    env.inv_pct = 2;
    env.nofill_pct = 2;
    env.run_random(4000);
    env.drain();

    need("probe_alloc", 40);
    need("probe_covered", 5);
    need("probe_drop", 5);
    need("pf_used_hit", 3);
    need("pf_used_merge", 3);
    need("pf_evict", 2);
    need("pf_drop", 5);
    need("install_prefetch", 20);
  endtask

  initial begin
    ifc.rst_n = 0;
    ifc.rd_valid = 0;
    ifc.rd_probe = 0;
    ifc.hold = 0;
    ifc.cmp_valid = 0;
    ifc.inv_all = 0;
    ifc.nofill_all = 0;
    ifc.m_axi_arready = 0;
    ifc.m_axi_rvalid = 0;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    if ($value$plusargs("KNOWN=%s", known_arg)) begin
      string item = "";
      foreach (known_arg[i]) begin
        if (known_arg[i] == ",") begin
          known_list[item] = 1;
          item = "";
        end else item = {item, known_arg.substr(i, i)};
      end
      if (item != "") known_list[item] = 1;
    end

    env = new(ifc);
    env.start();
    case (test_name)
      "basic": test_basic();
      "merge": test_merge();
      "axi": test_axi();
      "victim": test_victim();
      "held": test_held();
      "prefetch": test_prefetch();
      "error": test_error();
      "fence": test_fence();
      "reset": test_reset();
      "random": test_random();
      "protect": test_protect();
      default: begin
        $display("FAIL %s.%s: unknown test", Unit, test_name);
        $fatal(1);
      end
    endcase

    $display("%s.%s: %0d cycles, %0d mismatches, counts %p", Unit, test_name, env.cycle,
             env.sb.errors, env.sb.cnt);
    foreach (env.sb.bad[kind]) begin
      if (known_list.exists(kind)) known += env.sb.bad[kind];
      kinds = {kinds, $sformatf(" %s=%0d", kind, env.sb.bad[kind])};
    end
    if (env.sb.errors == 0 && env.slave.errors == 0 && env.model.model_errors == 0 && unmet == 0)
    begin
      $display("PASS %s.%s", Unit, test_name);
      $finish;
    end else if (known == env.sb.errors && env.slave.errors == 0 && env.model.model_errors == 0 &&
                 unmet == 0) begin
      $display("XFAIL %s.%s: only known issues failed:%s", Unit, test_name, kinds);
      $finish;
    end else begin
      $display(
          "FAIL %s.%s: %0d mismatches (%s ), %0d responder errors, %0d model errors, %0d unmet",
          Unit, test_name, env.sb.errors, kinds, env.slave.errors, env.model.model_errors, unmet);
      $fatal(1);
    end
  end
endmodule
