`include "hf_defs.vh"

module tb_env;
  import hf_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int IDS = 1 << `HF_AXI_ID_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] satp = '0;

  logic arvalid = 1'b0;
  logic arready;
  logic [`HF_AXI_ID_W-1:0] arid = '0;
  logic [`HF_PA_W-1:0] araddr = '0;
  logic [7:0] arlen = 8'd3;
  logic [2:0] arsize = 3'd4;
  logic [1:0] arburst = 2'b01;
  logic [3:0] arcache = 4'b0010;
  logic [2:0] arprot = 3'b100;
  logic rvalid;
  logic rready;
  logic [`HF_AXI_ID_W-1:0] rid;
  logic [`HF_AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  logic req_valid = 1'b0;
  logic req_ready;
  logic req_id = 1'b0;
  logic [`HF_VPN_W-1:0] req_vpn = '0;
  logic rsp_valid;
  logic rsp_id;
  logic [1:0] rsp_status;
  logic [1:0] rsp_level;
  logic [63:0] rsp_pte;

  typedef struct {
    logic [`HF_AXI_ID_W-1:0] id;
    logic [`HF_AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
    bit interleaved;
  } beat_t;

  typedef struct {
    logic id;
    logic [1:0] status;
    logic [1:0] level;
    logic [63:0] pte;
  } walk_rsp_t;

  beat_t beats[$];
  walk_rsp_t walk_rsps[$];
  logic [`HF_AXI_DATA_W-1:0] ref_mem[MEM_WORDS];
  hf_tb_trace_t trace[$];
  int beats_seen[IDS];
  longint cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;

  hf_tb_axi_l2 u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arcache(arcache),
      .s_axi_arprot(arprot),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast)
  );

  hf_tb_ptw u_ptw (
      .clk(clk),
      .rst_n(rst_n),
      .satp(satp),
      .m_ptw_req_valid(req_valid),
      .m_ptw_req_ready(req_ready),
      .m_ptw_req_id(req_id),
      .m_ptw_req_vpn(req_vpn),
      .s_ptw_rsp_valid(rsp_valid),
      .s_ptw_rsp_id(rsp_id),
      .s_ptw_rsp_status(rsp_status),
      .s_ptw_rsp_level(rsp_level),
      .s_ptw_rsp_pte(rsp_pte)
  );

  always #5 clk = ~clk;

  assign rready = rst_n;

  // monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "tb_env: watchdog");
    end
    if (rst_n && rvalid && rready) begin
      bit others;
      others = 1'b0;
      foreach (beats_seen[i]) if (i != int'(rid) && beats_seen[i] % 4 != 0) others = 1'b1;
      beats.push_back('{id: rid, data: rdata, resp: rresp, last: rlast, interleaved: others});
      beats_seen[rid]++;
    end
    if (rst_n && rsp_valid)
      walk_rsps.push_back('{id: rsp_id, status: rsp_status, level: rsp_level, pte: rsp_pte});
  end

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("  error: %s", message);
    end
  endfunction

  function automatic void report(input string name);
    if (errors == 0) begin
      $display("PASS: %s", name);
      passed++;
    end else begin
      $display("FAIL: %s (%0d errors)", name, errors);
      failed++;
    end
    errors = 0;
  endfunction

  function automatic logic [`HF_AXI_DATA_W-1:0] ref_word(input logic [63:0] addr);
    longint index;
    index = longint'((addr - PROG_BASE) >> 4);
    return (index >= 0 && index < longint'(MEM_WORDS)) ? ref_mem[16'(index)] : '0;
  endfunction

  // stimulus changes at the falling edge, away from the sampling edge
  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    arvalid = 1'b0;
    req_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    beats.delete();
    walk_rsps.delete();
    foreach (beats_seen[i]) beats_seen[i] = 0;
  endtask

  task automatic send_ar(input logic [`HF_AXI_ID_W-1:0] id, input logic [`HF_PA_W-1:0] addr);
    @(negedge clk);
    arvalid = 1'b1;
    arid = id;
    araddr = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic wait_beats(input int count);
    int waited;
    waited = 0;
    while (beats.size() < count && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(beats.size() == count, $sformatf("%0d beats expected, %0d seen", count, beats.size()));
  endtask

  // beats of one burst in order, against the program image at prog_addr
  task automatic check_burst(input logic [`HF_AXI_ID_W-1:0] id, input logic [63:0] prog_addr,
                             input logic [1:0] resp);
    int beat;
    beat = 0;
    foreach (beats[i]) begin
      if (beats[i].id != id) continue;
      check(beats[i].resp == resp, $sformatf(
            "id %0d beat %0d resp %0d, expected %0d", id, beat, beats[i].resp, resp));
      check(beats[i].last == (beat == 3), $sformatf(
            "id %0d beat %0d rlast %0b", id, beat, beats[i].last));
      if (resp == 2'b00)
        check(beats[i].data == ref_word(prog_addr + 64'(beat * 16)), $sformatf(
              "id %0d beat %0d data %h, expected %h",
              id,
              beat,
              beats[i].data,
              ref_word(
                  prog_addr + 64'(beat * 16)
              )
              ));
      beat++;
    end
    check(beat == 4, $sformatf("id %0d: %0d beats", id, beat));
  endtask

  task automatic walk(input logic id, input logic [35:0] vpn);
    @(negedge clk);
    req_valid = 1'b1;
    req_id = id;
    req_vpn = vpn;
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic wait_walks(input int count);
    int waited;
    waited = 0;
    while (walk_rsps.size() < count && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(walk_rsps.size() == count, $sformatf(
          "%0d walk responses expected, %0d seen", count, walk_rsps.size()));
  endtask

  function automatic void check_leaf(input walk_rsp_t rsp, input logic [35:0] vpn,
                                     input logic [1:0] level);
    logic [31:0] ppn;
    ppn = level == 2'd0 ? page_scramble(vpn) : superpage_scramble(vpn);
    check(rsp.status == `HF_PTW_OK, $sformatf("vpn %h status %0d", vpn, rsp.status));
    check(rsp.level == level, $sformatf("vpn %h level %0d", vpn, rsp.level));
    check(rsp.pte[53:10] == 44'(ppn), $sformatf(
          "vpn %h ppn %h, expected %h", vpn, rsp.pte[53:10], ppn));
    check(rsp.pte[7:0] == 8'b0100_1011, $sformatf("vpn %h permissions %b", vpn, rsp.pte[7:0]));
  endfunction

  // tests
  task automatic test_one_burst();
    send_ar(2, 44'h0_8000_0040);
    wait_beats(4);
    check_burst(2, PROG_BASE + 64'h40, 2'b00);
    check(beats.size() == 0 || beats[0].id == 2, "unexpected id");
    report("axi_one_burst");
  endtask

  task automatic test_interleave();
    int rounds;
    int mixed;
    mixed = 0;
    for (rounds = 0; rounds < 4; rounds++) begin
      beats.delete();
      for (int id = 0; id < IDS; id++)
      send_ar(3'(id), 44'h0_8000_0000 + 44'(id * 64 + rounds * 512));
      wait_beats(4 * IDS);
      for (int id = 0; id < IDS; id++)
      check_burst(3'(id), PROG_BASE + 64'(id * 64 + rounds * 512), 2'b00);
      foreach (beats[i]) mixed += beats[i].interleaved;
    end
    check(mixed > 0, "no beats of different ids interleaved");
    check(u_axi.interleaved_beats > 0, "model counted no interleaving");
    $display("  %0d interleaved beats", mixed);
    report("axi_interleave");
  endtask

  task automatic test_scramble();
    logic [35:0] vpn;
    logic [31:0] ppn;
    beats.delete();
    vpn = PROG_VPN + 36'd1;
    ppn = page_scramble(vpn);
    check(ppn != 32'(vpn), "scrambled page equals its vpn");
    send_ar(1, {ppn, 12'h0c0});
    wait_beats(4);
    check_burst(1, 64'({vpn, 12'h0c0}), 2'b00);

    beats.delete();
    vpn = PROG_VPN + 36'd2;
    ppn = superpage_scramble(vpn) | 32'(vpn[8:0]);
    send_ar(5, {ppn, 12'h400});
    wait_beats(4);
    check_burst(5, 64'({vpn, 12'h400}), 2'b00);

    for (int page = 0; page < WINDOW_PAGES; page++) begin
      logic [63:0] addr;
      vpn = PROG_VPN + 36'(page);
      check(pa_to_prog({page_scramble(vpn), 12'h123}, addr) && addr == 64'({vpn, 12'h123}),
            $sformatf("4 KiB inverse of vpn %h", vpn));
      check(pa_to_prog({superpage_scramble(vpn) | 32'(vpn[8:0]), 12'h456}, addr
            ) && addr == 64'({vpn, 12'h456}), $sformatf("2 MiB inverse of vpn %h", vpn));
    end
    report("axi_scramble");
  endtask

  task automatic test_error();
    logic [31:0] err_page;
    logic [31:0] decerr_page;
    check($value$plusargs("axi_err_page=%h", err_page), "+axi_err_page missing");
    check($value$plusargs("axi_decerr_page=%h", decerr_page), "+axi_decerr_page missing");

    beats.delete();
    send_ar(3, {err_page, 12'h080});
    wait_beats(4);
    check_burst(3, '0, 2'b10);

    beats.delete();
    send_ar(4, {decerr_page, 12'h000});
    wait_beats(4);
    check_burst(4, '0, 2'b11);

    beats.delete();
    u_axi.inject_error(32'h8000_3, 2'b10);
    send_ar(6, 44'h0_8000_3100);
    send_ar(7, 44'h0_8000_4100);
    wait_beats(8);
    check_burst(6, '0, 2'b10);
    check_burst(7, PROG_BASE + 64'h4100, 2'b00);

    beats.delete();
    u_axi.clear_errors();
    send_ar(6, 44'h0_8000_3100);
    send_ar(0, 44'h0_0000_1000);
    wait_beats(8);
    check_burst(6, PROG_BASE + 64'h3100, 2'b00);
    check_burst(0, '0, 2'b11);
    report("axi_error");
  endtask

  // every traced instruction, fetched over the bus, scrambled on odd lines
  task automatic test_trace_lines();
    bit fetched[logic [63:0]];
    logic [`HF_AXI_DATA_W*4-1:0] line_data[logic [63:0]];
    string path;
    int mismatches;
    check($value$plusargs("trace=%s", path), "+trace missing");
    check(read_trace(path, trace), $sformatf("cannot read trace %s", path));
    foreach (trace[i]) fetched[{trace[i].pc[63:6], 6'd0}] = 1'b1;
    foreach (fetched[line]) begin
      logic [`HF_PA_W-1:0] pa;
      pa = line[6] ? {page_scramble(line[47:12]), line[11:0]} : line[`HF_PA_W-1:0];
      beats.delete();
      send_ar(line[8:6], pa);
      wait_beats(4);
      foreach (beats[i]) line_data[line][i*128+:128] = beats[i].data;
    end
    mismatches = 0;
    foreach (trace[i]) begin
      logic [63:0] line;
      logic [31:0] pair;
      logic [31:0] bits;
      line = {trace[i].pc[63:6], 6'd0};
      pair = 32'(line_data[line] >> (8 * trace[i].pc[5:0]));
      // a 32-bit instruction may run into the next line
      if (trace[i].pc[5:0] == 6'd62 && line_data.exists(line + 64))
        pair[31:16] = line_data[line+64][15:0];
      bits = pair[1:0] == 2'b11 ? pair[31:0] : {16'b0, pair[15:0]};
      if (bits != trace[i].insn) mismatches++;
    end
    check(mismatches == 0, $sformatf("%0d trace entries differ from the bus data", mismatches));
    $display("  %0d trace entries over %0d lines", trace.size(), fetched.size());
    report("axi_trace_lines");
  endtask

  task automatic test_walk();
    satp = make_satp(`HF_SATP_SV39, 16'h0001, 44'h1000);
    walk_rsps.delete();
    walk(0, PROG_VPN + 36'd5);
    wait_walks(1);
    check_leaf(walk_rsps[0], PROG_VPN + 36'd5, 2'd0);

    satp = make_satp(`HF_SATP_SV48, 16'h0001, 44'h1000);
    walk_rsps.delete();
    walk(1, PROG_VPN + 36'hfff);
    walk(0, 36'h0_0000_0010);
    wait_walks(2);
    foreach (walk_rsps[i])
      if (walk_rsps[i].id == 1'b1) check_leaf(walk_rsps[i], PROG_VPN + 36'hfff, 2'd0);
      else check(walk_rsps[i].status == `HF_PTW_PF, "unmapped vpn did not fault");

    satp = make_satp(`HF_SATP_SV39, 16'h0001, 44'h1000);
    walk_rsps.delete();
    walk(1, 36'h1_0008_0000);
    wait_walks(1);
    check(walk_rsps[0].status == `HF_PTW_PF, "non-canonical Sv39 vpn did not fault");
    report("ptw_walk");
  endtask

  task automatic test_out_of_order();
    int in_order;
    int reordered;
    in_order  = 0;
    reordered = 0;
    for (int pair = 0; pair < 40; pair++) begin
      logic [35:0] vpn0;
      logic [35:0] vpn1;
      vpn0 = PROG_VPN + 36'(256 + pair * 3);
      vpn1 = PROG_VPN + 36'(256 + pair * 3 + 1);
      walk_rsps.delete();
      walk(0, vpn0);
      walk(1, vpn1);
      wait_walks(2);
      if (walk_rsps.size() != 2) break;
      check(walk_rsps[0].id != walk_rsps[1].id, "two responses with one tag");
      foreach (walk_rsps[i]) check_leaf(walk_rsps[i], walk_rsps[i].id ? vpn1 : vpn0, 2'd0);
      if (walk_rsps[0].id == 1'b1) reordered++;
      else in_order++;
    end
    check(reordered > 0 && in_order > 0, $sformatf(
          "orders seen: %0d in order, %0d reordered", in_order, reordered));
    $display("  %0d pairs in order, %0d reordered", in_order, reordered);
    report("ptw_out_of_order");
  endtask

  task automatic test_fault();
    logic [35:0] pf_vpn;
    logic [35:0] af_vpn;
    logic [35:0] task_vpn;
    check($value$plusargs("ptw_pf_page=%h", pf_vpn), "+ptw_pf_page missing");
    check($value$plusargs("ptw_af_page=%h", af_vpn), "+ptw_af_page missing");
    task_vpn = PROG_VPN + 36'd20;
    satp = make_satp(`HF_SATP_SV48, 16'h0002, 44'h2000);

    walk_rsps.delete();
    walk(0, pf_vpn);
    walk(1, af_vpn);
    wait_walks(2);
    foreach (walk_rsps[i])
      check(walk_rsps[i].status == (walk_rsps[i].id ? `HF_PTW_AF : `HF_PTW_PF), $sformatf(
            "tag %0d status %0d", walk_rsps[i].id, walk_rsps[i].status));

    walk_rsps.delete();
    u_ptw.inject_fault(task_vpn, `HF_PTW_AF);
    walk(0, task_vpn);
    wait_walks(1);
    check(walk_rsps[0].status == `HF_PTW_AF, "injected access fault missing");

    walk_rsps.delete();
    u_ptw.clear_faults();
    walk(1, task_vpn);
    wait_walks(1);
    check_leaf(walk_rsps[0], task_vpn, 2'd0);
    report("ptw_fault");
  endtask

  task automatic test_superpage();
    logic [35:0] vpn;
    logic [43:0] pa;
    u_ptw.build_map(1'b1);
    satp = make_satp(`HF_SATP_SV39, 16'h0003, 44'h3000);
    vpn  = PROG_VPN + 36'h0f3;
    walk_rsps.delete();
    walk(1, vpn);
    wait_walks(1);
    check_leaf(walk_rsps[0], vpn, 2'd1);
    check(walk_rsps[0].pte[18:10] == 9'd0, "2 MiB leaf ppn not aligned");

    // the walker's leaf and the bus model must agree on the data
    pa = {walk_rsps[0].pte[41:19], vpn[8:0], 12'h000};
    beats.delete();
    send_ar(2, pa);
    wait_beats(4);
    check_burst(2, 64'({vpn, 12'h000}), 2'b00);
    u_ptw.build_map(1'b0);
    report("ptw_superpage");
  endtask

  task automatic test_reset();
    int late;
    int lat_axi;
    int lat_ptw;
    lat_axi = u_axi.lat_max;
    lat_ptw = u_ptw.lat_max;
    beats.delete();
    walk_rsps.delete();
    satp = make_satp(`HF_SATP_SV39, 16'h0001, 44'h1000);

    // long delays keep bursts and walks in flight when reset comes
    u_axi.lat_max = 80;
    u_ptw.lat_max = 80;
    fork
      begin
        for (int id = 0; id < 4; id++) send_ar(3'(id), 44'h0_8000_0000 + 44'(id * 64));
      end
      begin
        walk(0, PROG_VPN);
        walk(1, PROG_VPN + 36'd1);
      end
    join
    check(beats.size() < 16, "every burst finished before reset");
    check(walk_rsps.size() < 2, "every walk finished before reset");

    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check(!arready && !rvalid && !req_ready && !rsp_valid, "model busy in reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    beats.delete();
    walk_rsps.delete();
    foreach (beats_seen[i]) beats_seen[i] = 0;
    late = 0;
    repeat (200) begin
      @(negedge clk);
      late += int'(rvalid) + int'(rsp_valid);
    end
    check(late == 0, $sformatf("%0d responses after reset", late));
    u_axi.lat_max = lat_axi;
    u_ptw.lat_max = lat_ptw;

    // the models work again after reset
    send_ar(0, 44'h0_8000_0100);
    wait_beats(4);
    check_burst(0, PROG_BASE + 64'h100, 2'b00);
    walk(0, PROG_VPN + 36'd2);
    walk(1, PROG_VPN + 36'd3);
    wait_walks(2);
    foreach (walk_rsps[i])
      check_leaf(walk_rsps[i], walk_rsps[i].id ? PROG_VPN + 36'd3 : PROG_VPN + 36'd2, 2'd0);
    report("reset_drop");
  endtask

  // deliberate protocol violation; the run must stop on the assertion
  task automatic test_bad_arlen();
    arlen = 8'd2;
    send_ar(1, 44'h0_8000_0000);
    repeat (5) @(posedge clk);
    $display("FAIL: bad_arlen (assertion did not fire)");
    $fatal(1, "tb_env: bad_arlen");
  endtask

  initial begin
    string mem_file;
    string test;
    foreach (ref_mem[i]) ref_mem[i] = '0;
    if ($value$plusargs("mem=%s", mem_file)) $readmemh(mem_file, ref_mem);
    else $fatal(1, "tb_env: +mem missing");
    if (!$value$plusargs("env_test=%s", test)) test = "all";

    do_reset(4);
    if (test == "bad_arlen") test_bad_arlen();
    test_one_burst();
    test_interleave();
    test_scramble();
    test_error();
    test_trace_lines();
    test_walk();
    test_out_of_order();
    test_fault();
    test_superpage();
    test_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_env: failures");
    $finish(0);
  end

endmodule
