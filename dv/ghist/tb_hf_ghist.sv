`include "hf_defs.vh"

module tb_hf_ghist;

  localparam CYCLES = 30000;
  localparam WATCHDOG = 40000;
  localparam TAGE_TABLES = `HF_TAGE_TABLES;
  localparam ITT_TABLES = `HF_ITTAGE_TABLES;
  localparam IDX_W = `HF_TAGE_ROW_W;
  localparam TAG_MAX = `HF_TAGE_TAG_MAX;

  bit clk = 0;
  bit rst_n = 0;
  wire [TAGE_TABLES*IDX_W-1:0] fold_idx;
  wire [TAGE_TABLES*TAG_MAX-1:0] fold_tag1;
  wire [TAGE_TABLES*TAG_MAX-1:0] fold_tag2;
  wire [15:0] phist;
  wire [`HF_ITTAGE_FOLDS_BUS_W-1:0] spec_itt_folds;
  bit spec_valid = 0;
  bit [6:0] spec_ptr = 0;
  bit [1:0] spec_cnt = 0;
  bit [1:0] spec_bits = 0;
  bit spec_taken = 0;
  bit spec_pathbit = 0;
  bit ovr_fire = 0;
  bit [1:0] ovr_cnt = 0;
  bit [1:0] ovr_bits = 0;
  bit ovr_taken = 0;
  bit ovr_pathbit = 0;
  bit rec_valid = 0;
  bit [1:0] rec_src = 0;
  bit [6:0] rec_ptr = 0;
  bit [1:0] rec_cnt = 0;
  bit [1:0] rec_bits = 0;
  bit rec_taken = 0;
  bit rec_pathbit = 0;
  bit cm_valid = 0;
  bit [1:0] cm_cnt = 0;
  bit [1:0] cm_bits = 0;
  bit cm_taken = 0;
  bit cm_pathbit = 0;

  hf_ghist dut (.*);

  always #5 clk = ~clk;

  typedef struct {
    bit [1:0] cnt;
    bit [1:0] bits;
    bit taken;
    bit pathbit;
  } outcome_t;

  typedef struct {
    bit [6:0] ptr;
    int spec_cycle;
    outcome_t final_bits;
    bit hist[$];
    bit [15:0] path;
  } block_t;

  // TAGE tables, then ITTAGE tables
`ifdef HF_BUILD_E
  int lens[4] = '{4, 13, 40, 128};
  int tag_w[4] = '{8, 9, 10, 11};
`else
  int lens[13] = '{4, 8, 17, 35, 72, 150, 310, 640, 8, 16, 32, 64, 128};
  int tag_w[8] = '{8, 9, 9, 10, 11, 11, 12, 13};
`endif

  bit spec_hist[$];
  bit [15:0] spec_path;
  bit cm_hist[$];
  bit [15:0] cm_path;
  block_t live[$];
  bit [6:0] next_ptr;
  int last_rec = -10;
  bit ovr_armed = 0;
  bit ovr_dropped = 0;
  outcome_t ovr_armed_o;
  bit issued[int];
  int errors = 0;
  int checks = 0;
  int counts[string];

  function automatic bit [6:0] ptr_inc(bit [6:0] p);
    return p[5:0] == 6'd47 ? {~p[6], 6'd0} : p + 7'd1;
  endfunction

  function automatic outcome_t pick();
    outcome_t o;
    o.cnt = 2'($urandom_range(2));
    o.bits = 2'($urandom);
    o.taken = 1'($urandom);
    o.pathbit = 1'($urandom);
    return o;
  endfunction

  function automatic void shift_in(ref bit hist[$], ref bit [15:0] path, input outcome_t o);
    for (int i = 0; i < o.cnt; i++) hist.push_front(o.bits[i]);
    while (hist.size() > 700) void'(hist.pop_back());
    if (o.taken) path = {path[14:0], o.pathbit};
  endfunction

  function automatic bit [12:0] fold(ref bit hist[$], input int len, input int width);
    bit [12:0] f = 0;
    for (int k = 0; k < len && k < hist.size(); k++) if (hist[k]) f[k%width] ^= 1'b1;
    return f;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, what);
  endtask

  task automatic check_outputs(ref bit hist[$], input bit [15:0] path);
    checks++;
    for (int t = 0; t < TAGE_TABLES; t++) begin
      if (fold_idx[IDX_W*t+:IDX_W] !== IDX_W'(fold(hist, lens[t], IDX_W)))
        fail($sformatf("index fold T%0d", t + 1));
      if (fold_tag1[TAG_MAX*t+:TAG_MAX] !== TAG_MAX'(fold(hist, lens[t], tag_w[t])))
        fail($sformatf("tag fold 1 T%0d", t + 1));
      if (fold_tag2[TAG_MAX*t+:TAG_MAX] !== TAG_MAX'(fold(hist, lens[t], tag_w[t] - 1)))
        fail($sformatf("tag fold 2 T%0d", t + 1));
    end
    if (ITT_TABLES == 0 && spec_itt_folds !== '0) fail("ITTAGE folds of a build without ITTAGE");
    for (int j = 0; j < ITT_TABLES; j++) begin
      if (spec_itt_folds[25*j+:8] !== 8'(fold(hist, lens[TAGE_TABLES+j], 8)))
        fail($sformatf("ITTAGE index fold %0d", j));
      if (spec_itt_folds[25*j+8+:9] !== 9'(fold(hist, lens[TAGE_TABLES+j], 9)))
        fail($sformatf("ITTAGE tag fold 1 %0d", j));
      if (spec_itt_folds[25*j+17+:8] !== 8'(fold(hist, lens[TAGE_TABLES+j], 8)))
        fail($sformatf("ITTAGE tag fold 2 %0d", j));
    end
    if (phist !== path) fail("path history");
  endtask

  initial begin
    int cycle = 0;
    void'($urandom(32'd11));
    spec_path = 0;
    cm_path   = 0;
    next_ptr  = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;

    while (cycle < CYCLES) begin
      automatic bit do_rec = 0;
      automatic bit do_ovr = 0;
      automatic bit do_cm = 0;
      automatic bit do_spec = 0;
      automatic int victim = -1;
      automatic outcome_t o;
      automatic bit vis_hist[$];
      automatic bit [15:0] vis_path;
      @(negedge clk);
      cycle++;
      spec_valid = 0;
      ovr_fire   = 0;
      rec_valid  = 0;
      cm_valid   = 0;

      // redirect from the backend or predecode
      // back-to-back redirects are allowed; the restore cycle issues a block
      if ($urandom_range(99) < 3) begin
        automatic int kind = $urandom_range(99);
        if (kind < 5) begin
          do_rec = 1;
          rec_src = `HF_GHIST_REC_CLEAR;
          {rec_cnt, rec_bits, rec_taken, rec_pathbit} = '0;
          live.delete();
          spec_hist.delete();
          cm_hist.delete();
          spec_path = 0;
          cm_path   = 0;
        end else if (live.size() > 0 && cycle - live[0].spec_cycle >= 4) begin
          automatic int pos = kind < 30 ? 0 : $urandom_range(live.size() - 1);
          if (cycle - live[pos].spec_cycle < 4) pos = 0;
          o = pick();
          do_rec = 1;
          rec_src = pos == 0 && kind < 30 ? `HF_GHIST_REC_COMMIT : `HF_GHIST_REC_CKPT;
          rec_ptr = live[pos].ptr;
          {rec_cnt, rec_bits, rec_taken, rec_pathbit} = {o.cnt, o.bits, o.taken, o.pathbit};
          if (rec_src == `HF_GHIST_REC_COMMIT) begin
            spec_hist = cm_hist;
            spec_path = cm_path;
          end else begin
            spec_hist = live[pos].hist;
            spec_path = live[pos].path;
          end
          shift_in(spec_hist, spec_path, o);
          live[pos].final_bits = o;
          while (live.size() > pos + 1) void'(live.pop_back());
          next_ptr = ptr_inc(live[pos].ptr);
        end
        if (do_rec) begin
          rec_valid = 1;
          last_rec  = cycle;
          counts["rec"]++;
        end
      end

      // override of the block issued three cycles ago, fired at F2 in the cycle before
      foreach (live[i]) if (live[i].spec_cycle == cycle - 3) victim = i;
      // a redirect of the broadcast cycle or of the cycle before wins over the override
      if (ovr_armed && (do_rec || ovr_dropped)) begin
        ovr_armed = 0;
        counts["ovr_lost"]++;
      end
      if (ovr_armed) begin
        if (victim < 0) $fatal(1, "override armed without a block at F2");
        o = ovr_armed_o;
        do_ovr = 1;
        ovr_armed = 0;
        spec_hist = live[victim].hist;
        spec_path = live[victim].path;
        shift_in(spec_hist, spec_path, o);
        live[victim].final_bits = o;
        while (live.size() > victim + 1) void'(live.pop_back());
        next_ptr = ptr_inc(live[victim].ptr);
        counts["ovr"]++;
      end

      // outputs in this cycle
      vis_hist = spec_hist;
      vis_path = spec_path;

      // commit of the oldest block, with its final bits
      if (live.size() > 0 && cycle - live[0].spec_cycle >= 4 && $urandom_range(99) < 45) begin
        do_cm = 1;
        cm_valid = 1;
        o = live[0].final_bits;
        {cm_cnt, cm_bits, cm_taken, cm_pathbit} = {o.cnt, o.bits, o.taken, o.pathbit};
        shift_in(cm_hist, cm_path, o);
        void'(live.pop_front());
        counts["cm"]++;
      end

      // next block
      if (!do_rec && live.size() < 44 && $urandom_range(99) < 80) begin
        automatic block_t b;
        o = pick();
        b.ptr = next_ptr;
        b.spec_cycle = cycle;
        b.final_bits = o;
        b.hist = spec_hist;
        b.path = spec_path;
        live.push_back(b);
        spec_valid = 1;
        issued[cycle] = 1;
        spec_ptr = next_ptr;
        {spec_cnt, spec_bits, spec_taken, spec_pathbit} = {o.cnt, o.bits, o.taken, o.pathbit};
        shift_in(spec_hist, spec_path, o);
        next_ptr = ptr_inc(next_ptr);
        counts["spec"]++;
      end

      if ($test$plusargs("trace"))
        $display(
            "[%0d] rec %0d src %0d ptr %h %0d/%b ovr %0d %0d/%b spec %0d ptr %h %0d/%b cm %0d %0d/%b live %0d",
            cycle,
            rec_valid,
            rec_src,
            rec_ptr,
            rec_cnt,
            rec_bits,
            do_ovr,
            ovr_cnt,
            ovr_bits,
            spec_valid,
            spec_ptr,
            spec_cnt,
            spec_bits,
            cm_valid,
            cm_cnt,
            cm_bits,
            live.size()
        );

      #1;
      if (!do_rec) check_outputs(vis_hist, vis_path);

      // The block issued two cycles ago reaches F2 and may be overridden in the next cycle. An
      // override fired in a redirect cycle is dropped by that redirect.
      if (!do_ovr && $urandom_range(99) < 25) begin
        automatic bit at_f2 = 0;
        foreach (live[i]) if (live[i].spec_cycle == cycle - 2) at_f2 = 1;
        if (do_rec) at_f2 = issued.exists(cycle - 2);
        if (at_f2) begin
          ovr_armed = 1;
          ovr_dropped = do_rec;
          ovr_armed_o = pick();
          ovr_fire = 1;
          {ovr_cnt, ovr_bits, ovr_taken, ovr_pathbit} = {
            ovr_armed_o.cnt, ovr_armed_o.bits, ovr_armed_o.taken, ovr_armed_o.pathbit
          };
        end
      end

      if (cycle > WATCHDOG) begin
        $display("FAIL tb_hf_ghist: watchdog");
        $fatal(1);
      end
    end

    $display(
        "tb_hf_ghist: %0d checks, %0d spec, %0d override, %0d lost to a redirect, %0d redirect, %0d commit",
        checks, counts["spec"], counts["ovr"], counts["ovr_lost"], counts["rec"], counts["cm"]);
    if (errors == 0) begin
      $display("PASS tb_hf_ghist");
      $finish;
    end else begin
      $display("FAIL tb_hf_ghist: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
