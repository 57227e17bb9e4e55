`include "hf_defs.vh"

bind hf_itlb hf_itlb_checker u_itlb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lk_match(lk_match),
    .lk_load(lk_load),
    .lk_hit(lk_hit),
    .lk_fault(lk_fault),
    .lk_cause(lk_cause),
    .lk_ppn(lk_ppn),
    .lk_wait(lk_wait),
    .lk_walk_id(lk_walk_id),
    .walk_busy_reg(walk_busy_reg),
    .m_ptw_req_valid(m_ptw_req_valid),
    .m_ptw_req_ready(m_ptw_req_ready),
    .m_ptw_req_id(m_ptw_req_id),
    .m_ptw_req_vpn(m_ptw_req_vpn),
    .s_ptw_rsp_valid(s_ptw_rsp_valid),
    .s_ptw_rsp_id(s_ptw_rsp_id)
);

module tb_itlb;
  import hf_itlb_tb_pkg::*;

  logic clk = 0;
  always #5 clk = ~clk;

  hf_itlb_if ifc (clk);

  hf_itlb dut (
      .clk(clk),
      .rst_n(ifc.rst_n),
      .priv(ifc.priv),
      .satp(ifc.satp),
      .lk_valid(ifc.lk_valid),
      .lk_load(ifc.lk_load),
      .lk_va(ifc.lk_va),
      .lk_hit(ifc.lk_hit),
      .lk_fault(ifc.lk_fault),
      .lk_cause(ifc.lk_cause),
      .lk_ppn(ifc.lk_ppn),
      .lk_wait(ifc.lk_wait),
      .lk_walk_id(ifc.lk_walk_id),
      .wk_done(ifc.wk_done),
      .wk_done_id(ifc.wk_done_id),
      .wk_done_fault(ifc.wk_done_fault),
      .wk_done_cause(ifc.wk_done_cause),
      .flush_valid(ifc.flush_valid),
      .flush_addr_valid(ifc.flush_addr_valid),
      .flush_addr(ifc.flush_addr),
      .flush_asid_valid(ifc.flush_asid_valid),
      .flush_asid(ifc.flush_asid),
      .m_ptw_req_valid(ifc.m_ptw_req_valid),
      .m_ptw_req_ready(ifc.m_ptw_req_ready),
      .m_ptw_req_id(ifc.m_ptw_req_id),
      .m_ptw_req_vpn(ifc.m_ptw_req_vpn),
      .s_ptw_rsp_valid(ifc.s_ptw_rsp_valid),
      .s_ptw_rsp_id(ifc.s_ptw_rsp_id),
      .s_ptw_rsp_status(ifc.s_ptw_rsp_status),
      .s_ptw_rsp_level(ifc.s_ptw_rsp_level),
      .s_ptw_rsp_pte(ifc.s_ptw_rsp_pte),
      .ev_miss(ifc.ev_miss)
  );

  tl_env env;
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
      $display("FAIL itlb.%s: watchdog expired after %0d cycles", test_name, cycles);
      $fatal(1);
    end
  end

  function automatic void need(string name, int min);
    if (env.sb.get(name) < min) begin
      unmet++;
      $display("  coverage %s is %0d, at least %0d needed", name, env.sb.get(name), min);
    end
  endfunction

  function automatic va_t page_va(vpn_t vpn);
    return env.canonical({vpn, 12'($urandom)});
  endfunction

  task automatic translate_pool(int repeats = 1);
    repeat (repeats) foreach (env.page_pool[i]) env.translate(page_va(env.page_pool[i]));
  endtask

  // tests

  task automatic test_bare();
    bit [3:0] modes[6] = '{`HF_SATP_BARE, `HF_SATP_SV39, `HF_SATP_SV48, 4'd1, 4'd10, 4'd15};
    bit [1:0] privs[3] = '{`HF_PRIV_U, `HF_PRIV_S, `HF_PRIV_M};

    env.reset(2);
    foreach (privs[p]) begin
      foreach (modes[m]) begin
        env.set_context(privs[p], modes[m], 16'($urandom));
        repeat (12) begin
          va_t va = va_t'({$urandom, $urandom});
          if ($urandom_range(3) != 0) va[47:44] = 0;
          env.lookup(va);
        end
      end
    end
    env.idle(4);

    need("LK_BARE", 80);
    need("LK_BARE_FAULT", 20);
    need("machine_with_satp", 20);
    need("other_mode_bare", 30);
  endtask

  task automatic test_levels(bit [3:0] mode);
    int top = mode == `HF_SATP_SV48 ? 3 : 2;
    string name = mode == `HF_SATP_SV48 ? "sv48" : "sv39";

    env.reset(2);
    env.set_context(`HF_PRIV_S, mode, 16'h0007);
    env.walker.pf_pct = 0;
    env.walker.af_pct = 0;
    for (int level = 0; level <= top; level++) begin
      env.walker.force_level = level;
      env.retable();
      env.make_pool(2, 5);
      translate_pool(2);
    end

    // permission checks from U and S
    env.walker.force_level = -1;
    env.walker.nox_pct = 30;
    env.retable();
    env.set_context(`HF_PRIV_U, mode, 16'h0007);
    env.make_pool(3, 6);
    translate_pool(2);
    env.set_context(`HF_PRIV_S, mode, 16'h0007);
    translate_pool();
    env.make_pool(3, 6);
    translate_pool(2);

    // canonical checks
    repeat (30) begin
      va_t va = va_t'({$urandom, $urandom});
      if ($urandom_range(1)) va[47:38] = {va[38], 9'h1ff ^ {9{va[38]}}};
      env.lookup(va);
    end
    env.drain();

    for (int level = 0; level <= top; level++) need($sformatf("hit_level%0d_%s", level, name), 8);
    need("perm_x", 2);
    need("perm_u_in_u", 2);
    need("perm_u_in_s", 2);
    if (mode == `HF_SATP_SV39) need("LK_CANON_FAULT", 10);
  endtask

  task automatic test_sv48();
    va_t va;

    test_levels(`HF_SATP_SV48);

    // an Sv39 entry does not answer under Sv48
    env.walker.force_level = 0;
    env.retable();
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h0009);
    va = {12'h000, 24'($urandom), 12'h0};
    env.translate(va);
    env.translate(va);
    env.set_context(`HF_PRIV_S, `HF_SATP_SV48, 16'h0009);
    env.translate(va);
    env.translate(va);
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h0009);
    env.translate(va);
    env.drain();

    need("miss_other_mode", 1);
  endtask

  task automatic test_asid();
    env.reset(2);
    env.walker.pf_pct = 0;
    env.walker.af_pct = 0;
    env.walker.nox_pct = 0;
    env.walker.global_pct = 0;
    env.make_pool(2, 5);
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h00a1);
    translate_pool(2);
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h00b2);
    translate_pool(2);
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h00a1);
    translate_pool();

    env.walker.global_pct = 100;
    env.retable();
    env.make_pool(2, 4);
    translate_pool();
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h00b2);
    translate_pool();
    env.set_context(`HF_PRIV_U, `HF_SATP_SV39, 16'h00c3);
    translate_pool();
    env.drain();

    need("miss_other_asid", 8);
    need("global_other_asid", 8);
  endtask

  task automatic test_walks();
    va_t a;
    va_t b;
    va_t c;

    env.reset(2);
    env.walker.pf_pct = 0;
    env.walker.af_pct = 0;
    env.set_context(`HF_PRIV_S, `HF_SATP_SV48, 16'h0004);
    for (int order = 0; order < 4; order++) begin
      bit first = order[0];
      a = va_t'({$urandom, $urandom});
      b = va_t'({$urandom, $urandom});
      c = va_t'({$urandom, $urandom});
      env.walker.hold = 1;
      env.walker.ready_pct = order < 2 ? 100 : 0;
      env.lookup(a);
      env.lookup(b);
      env.lookup(c);
      env.lookup(a);
      env.walker.ready_pct = 100;
      env.idle(3);
      env.lookup(b);
      env.walker.release_tag(first);
      env.lookup(first ? b : a);
      env.lookup(first ? b : a);
      env.lookup(c);
      env.walker.release_tag(!first);
      env.lookup(first ? a : b);
      env.walker.hold = 0;
      env.translate(a);
      env.translate(b);
      env.translate(c);
      env.drain();
    end

    // walker faults
    env.walker.pf_pct = 100;
    repeat (3) env.translate(va_t'({$urandom, $urandom}));
    env.walker.pf_pct = 0;
    env.walker.af_pct = 100;
    repeat (3) env.translate(va_t'({$urandom, $urandom}));
    env.walker.af_pct = 0;
    env.drain();

    // two walks answered with one superpage
    env.walker.force_level = 1;
    env.retable();
    env.walker.hold = 1;
    a = va_t'({$urandom, $urandom});
    b = a ^ 48'h0000_0000_5000;
    env.lookup(a);
    env.lookup(b);
    env.idle(4);
    env.walker.hold = 0;
    env.drain();
    env.translate(a);
    env.translate(b);
    env.walker.force_level = -1;
    env.retable();

    // crowded traffic
    env.walker.pf_pct = 5;
    env.walker.af_pct = 5;
    env.walker.ready_pct = 50;
    env.walker.lat_max = 20;
    env.make_pool(2, 6);
    env.run_random(4000);
    env.drain();

    need("rsp_out_of_order", 3);
    need("rsp_in_order", 3);
    need("LK_RETRY_FULL", 4);
    need("LK_WAIT_INFLIGHT", 4);
    need("LK_WAIT_ARRIVING", 2);
    need("start_without_valid", 20);
    need("rsp_pf", 3);
    need("rsp_af", 3);
    need("req_stall", 10);
    need("req_queued", 2);
    need("fill_rewrite", 1);
  endtask

  task automatic test_replace();
    env.reset(2);
    env.walker.pf_pct = 0;
    env.walker.af_pct = 0;
    env.walker.force_level = 0;
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h0003);
    env.make_pool(1, 0);
    repeat (120) env.page_pool.push_back(vpn_t'({$urandom, $urandom}));
    translate_pool();
    translate_pool();
    while (env.page_pool.size() > 60) void'(env.page_pool.pop_back());
    translate_pool();
    env.drain();

    // holes left by flushes by address make the pointer value visible
    repeat (6) begin
      env.flush(1, page_va(env.page_pool[$urandom_range(env.page_pool.size()-1)]), 0, 0);
      repeat (4) env.translate(page_va(vpn_t'({$urandom, $urandom})));
    end
    repeat (200) env.translate(page_va(env.page_pool[$urandom_range(env.page_pool.size()-1)]));
    env.drain();
    $display("  %0d replacement pointer values fit the design", env.sb.models.size());

    need("fill_rr", 100);
    need("LK_HIT", 30);
  endtask

  task automatic test_sfence();
    va_t  a;
    va_t  b;
    tl_op op;

    env.reset(2);
    env.walker.pf_pct = 0;
    env.walker.af_pct = 0;
    env.walker.global_pct = 30;
    env.make_pool(3, 6);
    for (int kind = 0; kind < 4; kind++) begin
      repeat (3) begin
        vpn_t v = env.page_pool[$urandom_range(env.page_pool.size()-1)];
        env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h0001);
        translate_pool();
        env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h0002);
        translate_pool();
        env.flush(kind[1], {v, 12'($urandom)}, kind[0], $urandom_range(1) ? 16'h0001 : 16'h0002);
        translate_pool();
        env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h0001);
        translate_pool();
      end
    end

    // flush by an address inside a superpage
    env.walker.force_level = 2;
    env.retable();
    a = page_va(vpn_t'({$urandom, $urandom}));
    env.translate(a);
    env.flush(1, a ^ 48'h0000_0123_4000, 0, 0);
    env.translate(a);
    env.walker.force_level = -1;
    env.retable();

    // walks in flight at the flush
    env.walker.hold = 1;
    a = page_va(vpn_t'({$urandom, $urandom}));
    b = page_va(vpn_t'({$urandom, $urandom}));
    env.lookup(a);
    env.lookup(b);
    env.flush(0, 0, 0, 0);
    env.lookup(a);
    env.walker.hold = 0;
    env.drain();
    env.translate(a);
    env.translate(b);

    // a new walk for a page whose stale walk is still in flight
    env.drain();
    env.walker.hold = 1;
    a = page_va(vpn_t'({$urandom, $urandom}));
    env.lookup(a);
    env.idle(3);
    env.flush(0, 0, 0, 0);
    env.lookup(a);
    env.lookup(a);
    env.idle(2);
    env.walker.release_tag(0);
    env.lookup(a);
    env.walker.hold = 0;
    env.drain();
    env.translate(a);

    // the stale walk of the page answers while a tag is free
    env.walker.hold = 1;
    a = page_va(vpn_t'({$urandom, $urandom}));
    env.lookup(a);
    env.idle(3);
    env.flush(0, 0, 0, 0);
    env.idle();
    env.walker.release_tag(0);
    env.lookup(a);
    env.walker.hold = 0;
    env.drain();
    env.translate(a);

    // a response in the cycle of the flush
    env.walker.hold = 1;
    a = page_va(vpn_t'({$urandom, $urandom}));
    env.lookup(a);
    env.idle(3);
    env.walker.release_tag(env.sb.models[0].busy[1]);
    env.flush(1, a, 0, 0);
    env.walker.hold = 0;
    env.translate(a);

    // a walk started in the cycle of the flush
    a = page_va(vpn_t'({$urandom, $urandom}));
    op = new();
    op.lk_valid = 1;
    op.lk_load = 1;
    op.va = a;
    op.flush = 1;
    op.flush_asid_valid = 1;
    op.flush_asid = 16'h0001;
    env.step(op);
    env.drain();
    env.translate(a);

    // flushes under traffic
    env.walker.pf_pct = 3;
    env.flush_pct = 10;
    env.satp_pct = 2;
    env.asid_pool = '{16'h0001, 16'h0002};
    env.run_random(5000);
    env.drain();

    for (int kind = 0; kind < 4; kind++) need($sformatf("flush_kind%0d", kind), 4);
    need("flush_kept_global", 2);
    need("flush_global_by_addr", 1);
    need("flush_superpage", 1);
    need("flush_walks", 3);
    need("rsp_stale", 4);
    need("rsp_in_flush", 1);
    need("start_in_flush", 1);
    need("start_over_stale", 1);
    need("wait_beside_stale", 1);
    need("start_at_stale_response", 1);
  endtask

  // satp changes while walks are in flight
  task automatic test_switch();
    va_t a;
    va_t b;
    bit [63:0] first;
    bit [63:0] second;

    env.reset(2);
    env.check_table = 1;
    env.walker.pf_pct = 0;
    env.walker.af_pct = 0;
    env.walker.nox_pct = 0;
    env.walker.global_pct = 0;
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h0011);
    first = env.satp;
    second = {`HF_SATP_SV39, 16'h0022, 44'($urandom)};

    // the old walk answers after the switch; the same page walks again
    repeat (3) begin
      a = page_va(vpn_t'({$urandom, $urandom}));
      env.walker.hold = 1;
      env.lookup(a);
      env.idle(3);
      env.satp = second;
      env.lookup(a);
      env.idle(2);
      env.walker.release_tag(0);
      env.idle(2);
      env.walker.release_tag(1);
      env.walker.hold = 0;
      env.translate(a);
      env.translate(a);
      env.satp = first;
      env.translate(a);
      env.drain();
    end

    // the response arrives in the cycle of the switch
    repeat (3) begin
      a = page_va(vpn_t'({$urandom, $urandom}));
      env.walker.hold = 1;
      env.lookup(a);
      env.idle(3);
      env.walker.release_tag(env.model().busy[1]);
      env.satp = second;
      env.lookup(a);
      env.walker.hold = 0;
      env.translate(a);
      env.satp = first;
      env.translate(a);
      env.drain();
    end

    // a mode change alone, and a switch there and back before the response
    a = page_va(vpn_t'({$urandom, $urandom}));
    b = page_va(vpn_t'({$urandom, $urandom}));
    env.walker.hold = 1;
    env.lookup(a);
    env.lookup(b);
    env.idle(3);
    env.satp = {`HF_SATP_SV48, first[59:0]};
    env.idle();
    env.satp = first;
    env.idle(2);
    env.walker.hold = 0;
    env.drain();
    env.translate(a);
    env.translate(b);

    // switches under traffic
    env.walker.ready_pct = 60;
    env.walker.lat_max = 25;
    env.walker.global_pct = 20;
    env.retable();
    env.asid_pool = '{16'h0011, 16'h0022, 16'h0033};
    env.mode_pool = '{`HF_SATP_SV39, `HF_SATP_SV48};
    env.satp_pct = 0;
    env.switch_pct = 15;
    env.make_pool(2, 6);
    env.run_random(6000);
    env.switch_pct = 0;
    env.drain();

    need("switch_walks", 20);
    need("rsp_at_switch", 3);
    need("rsp_stale", 20);
    need("start_over_stale", 3);
    need("LK_HIT", 1000);
  endtask

  task automatic test_reset();
    va_t a = va_t'({$urandom, $urandom});

    // reset alone
    env.set_context(`HF_PRIV_S, `HF_SATP_SV39, 16'h0005);
    env.reset(1);
    env.translate(env.canonical(a));
    env.drain();
    env.translate(env.canonical(a));
    env.idle(3);
    env.reset(1);
    env.lookup(env.canonical(a));
    env.drain();
    env.reset(3);
    env.lookup(env.canonical(a));
    env.drain();

    // reset with walks and requests outstanding
    env.make_pool(2, 8);
    for (int i = 0; i < 8; i++) begin
      env.walker.ready_pct = i % 2 ? 15 : 80;
      env.walker.lat_min   = 3;
      env.walker.lat_max   = 25;
      env.run_random(100 + $urandom_range(100));
      while (env.model().walks_idle()) env.run_random(1);
      env.reset($urandom_range(3, 1));
      begin
        tl_op op = env.rand_op();
        op.lk_valid = 1;
        env.step(op);
      end
      env.run_random(60);
    end
    env.walker.ready_pct = 70;
    env.drain();

    need("reset_walks", 8);
    need("reset_request", 2);
    need("lookup_after_reset", 9);
    need("LK_HIT", 20);
  endtask

  task automatic test_random();
    env.reset(3);
    env.mode_pool = '{`HF_SATP_SV39, `HF_SATP_SV48, `HF_SATP_SV39, `HF_SATP_SV48, `HF_SATP_BARE};
    env.asid_pool = '{16'h0001, 16'h0002, 16'h0003};
    for (int phase = 0; phase < 8; phase++) begin
      env.walker.ready_pct = $urandom_range(100, 10);
      env.walker.rsp_pct = $urandom_range(100, 30);
      env.walker.lat_min = $urandom_range(3);
      env.walker.lat_max = env.walker.lat_min + $urandom_range(30);
      env.walker.pf_pct = $urandom_range(10);
      env.walker.af_pct = $urandom_range(5);
      env.walker.nox_pct = $urandom_range(20);
      env.walker.global_pct = $urandom_range(40);
      env.lookup_pct = $urandom_range(100, 40);
      env.flush_pct = $urandom_range(3) == 0 ? 0 : $urandom_range(8);
      env.noncanon_pct = $urandom_range(8);
      env.satp_pct = $urandom_range(4);
      env.make_pool($urandom_range(6, 1), $urandom_range(40, 4));
      env.retable();
      env.run_random(5000);
      if (phase % 3 == 2) begin
        env.reset($urandom_range(3, 1));
        begin
          tl_op op = env.rand_op();
          op.lk_valid = 1;
          env.step(op);
        end
      end
    end
    env.drain();

    need("LK_HIT", 3000);
    need("LK_START", 300);
    need("fill_rr", 50);
    need("rsp_stale", 5);
  endtask

  initial begin
    ifc.rst_n = 0;
    ifc.lk_valid = 0;
    ifc.flush_valid = 0;
    ifc.s_ptw_rsp_valid = 0;
    ifc.m_ptw_req_ready = 0;
    ifc.priv = `HF_PRIV_S;
    ifc.satp = 0;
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
      "bare": test_bare();
      "sv39": test_levels(`HF_SATP_SV39);
      "sv48": test_sv48();
      "asid": test_asid();
      "walks": test_walks();
      "replace": test_replace();
      "sfence": test_sfence();
      "switch": test_switch();
      "reset": test_reset();
      "random": test_random();
      default: begin
        $display("FAIL itlb.%s: unknown test", test_name);
        $fatal(1);
      end
    endcase

    $display("itlb.%s: %0d cycles, %0d mismatches, %0d pointer splits, counts %p", test_name,
             env.cycle, env.sb.errors, env.sb.branches, env.sb.cnt);
    foreach (env.sb.bad[kind]) begin
      if (known_list.exists(kind)) known += env.sb.bad[kind];
      kinds = {kinds, $sformatf(" %s=%0d", kind, env.sb.bad[kind])};
    end
    if (env.sb.errors == 0 && env.walker.errors == 0 && env.model().model_errors == 0 && unmet == 0)
    begin
      $display("PASS itlb.%s", test_name);
      $finish;
    end else if (known == env.sb.errors && env.walker.errors == 0 &&
                 env.model().model_errors == 0 && unmet == 0) begin
      $display("XFAIL itlb.%s: only known issues failed:%s", test_name, kinds);
      $finish;
    end else begin
      $display("FAIL itlb.%s: %0d mismatches (%s ), %0d walker errors, %0d model errors, %0d unmet",
               test_name, env.sb.errors, kinds, env.walker.errors, env.model().model_errors, unmet);
      $fatal(1);
    end
  end
endmodule
