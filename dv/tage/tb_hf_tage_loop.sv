`include "hf_defs.vh"

module tb_hf_tage_loop;

  localparam CYCLES = 60000;
  localparam META_W = `HF_LOOP_META_W;
  localparam N = 32;

  bit clk = 0;
  bit rst_n = 0;
  bit sweep_valid = 0;
  bit req_valid = 0;
  bit [`HF_VA_W-1:0] req_pc = 0;
  wire [1:0] resp_hit;
  wire [1:0] resp_used;
  wire [1:0] resp_taken;
  wire [META_W-1:0] resp_meta;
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

  always #5 clk = ~clk;

  // reference entries
  typedef struct {
    bit valid;
    bit [15:0] tag;
    bit slot;
    bit dir;
    int trip;
    int spec;
    int iter;
    int conf;
    int age;
  } entry_t;

  entry_t ent[N];
  int victim;
  bit ck_valid[48];
  int ck_entry[48];
  int ck_spec[48];
  int ck_pos[48];

  bit [`HF_VA_W-1:0] pc_pool[10];
  int trip_of[10];
  int count_of[10];

  int errors = 0;
  int checks = 0;
  int used = 0;
  int frees = 0;
  int allocs = 0;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, what);
  endtask

  function automatic bit [15:0] tag_of(bit [`HF_VA_W-1:0] pc);
    return pc[20:5] ^ pc[36:21];
  endfunction

  function automatic int spec_step(int value, bit same);
    if (!same) return 0;
    return value == 1023 ? value : value + 1;
  endfunction

  // lookup against the state before the cycle
  task automatic lookup(bit [15:0] tag, output bit [1:0] hit, output bit [1:0] use_it,
                        output bit [1:0] dir, output int e_of[2], output bit [META_W-1:0] meta);
    meta = '0;
    meta[15:0] = tag;
    for (int k = 0; k < 2; k++) begin
      hit[k] = 0;
      use_it[k] = 0;
      dir[k] = 0;
      e_of[k] = 0;
      for (int e = 0; e < N; e++) begin
        if (ent[e].valid && ent[e].tag == tag && ent[e].slot == k) begin
          hit[k] = 1;
          e_of[k] = e;
          use_it[k] = ent[e].conf == 3;
          dir[k] = (ent[e].spec == ent[e].trip) ? !ent[e].dir : ent[e].dir;
        end
      end
      meta[16+8*k] = hit[k];
      meta[16+8*k+1+:5] = 5'(e_of[k]);
      meta[16+8*k+6] = dir[k];
      meta[16+8*k+7] = use_it[k];
    end
  endtask

  task automatic train(bit [1:0] mask, bit [1:0] taken, bit [1:0] final_dir,
                       bit [META_W-1:0] meta, ref bit rewritten[N]);
    bit tried = 0;
    bit [15:0] tag = meta[15:0];
    bit held[2];
    for (int k = 0; k < 2; k++) begin
      held[k] = 0;
      for (int e = 0; e < N; e++)
      if (ent[e].valid && ent[e].tag == tag && ent[e].slot == k) held[k] = 1;
    end
    for (int k = 0; k < 2; k++) begin
      int e = meta[16+8*k+1+:5];
      bit hit = meta[16+8*k] && ent[e].valid && ent[e].tag == tag && ent[e].slot == k;
      bit lp = meta[16+8*k+6];
      bit was_used = meta[16+8*k+7];
      bit y = taken[k];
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
        if (!held[k]) begin
          if (!ent[victim].valid || ent[victim].age == 0) begin
            ent[victim] = '{1, tag, k[0], !y, 0, 0, 0, 0, 7};
            rewritten[victim] = 1;
            allocs++;
          end else ent[victim].age--;
          victim = (victim + 1) % N;
        end
      end
    end
  endtask

  initial begin
    foreach (pc_pool[i]) begin
      pc_pool[i] = {$urandom, $urandom} & 48'h7fff_ffff_ffe0;
      trip_of[i] = $urandom_range(2, 12);
      count_of[i] = 0;
    end
    foreach (ent[e]) ent[e] = '{0, 0, 0, 0, 0, 0, 0, 0, 0};
    foreach (ck_valid[i]) ck_valid[i] = 0;
    victim = 0;

    repeat (3) @(negedge clk);
    rst_n = 1;
    sweep_valid = 1;
    repeat (4) @(negedge clk);
    sweep_valid = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit [1:0] hit;
      bit [1:0] use_it;
      bit [1:0] dir;
      int e_of[2];
      bit [META_W-1:0] meta;
      bit rewritten[N];
      int p;
      foreach (rewritten[e]) rewritten[e] = 0;

      // lookup and step of one block
      p = $urandom_range(0, 9);
      req_valid = $urandom_range(0, 4) != 0;
      req_pc = pc_pool[p];
      spec_valid = req_valid && $urandom_range(0, 5) != 0;
      spec_ptr = 7'($urandom_range(0, 47));
      spec_mask = 2'($urandom_range(1, 3));
      spec_taken = 2'($urandom);
      lookup(tag_of(req_pc), hit, use_it, dir, e_of, meta);
      if (!req_valid) begin
        hit = 0;
        use_it = 0;
        dir = 0;
        meta = {16'h0, 16'h0} | tag_of(req_pc);
      end

      // training of the same pool entry in loop order
      upd_valid = $urandom_range(0, 2) == 0;
      p = $urandom_range(0, 9);
      upd_mask = 2'($urandom_range(1, 3));
      count_of[p]++;
      upd_taken = count_of[p] > trip_of[p] ? 2'b00 : 2'b11;
      if (count_of[p] > trip_of[p]) count_of[p] = 0;
      upd_final = $urandom_range(0, 3) != 0 ? ~upd_taken : 2'($urandom);
      begin
        bit [1:0] h2, u2, d2;
        int e2[2];
        lookup(tag_of(pc_pool[p]), h2, u2, d2, e2, upd_meta);
      end

      rep_valid = $urandom_range(0, 15) == 0;
      rep_clear = $urandom_range(0, 7) == 0;
      rep_ptr = 7'($urandom_range(0, 47));
      rep_cnt = 2'($urandom_range(0, 2));
      rep_bits = 2'($urandom);

      #1;
      checks++;
      if (resp_hit !== hit) fail($sformatf("hit %b, expected %b", resp_hit, hit));
      if (resp_used !== (use_it & hit)) fail("used");
      if ((resp_taken & hit) !== (dir & hit)) begin
        fail("direction");
        for (int k = 0; k < 2; k++)
        if (hit[k] && errors < 4)
          $display("  slot %0d entry %0d spec %0d trip %0d dir %0d rtl spec %0d trip %0d", k, e_of[k],
                   ent[e_of[k]].spec, ent[e_of[k]].trip, ent[e_of[k]].dir,
                   dut.spec_reg[10*e_of[k]+:10], dut.trip_reg[10*e_of[k]+:10]);
      end
      if (req_valid && resp_meta !== meta) fail($sformatf("metadata differs in %h", resp_meta ^ meta));
      used += $countones(resp_used);

      // update, repair, step
      if (upd_valid) train(upd_mask, upd_taken, upd_final, upd_meta, rewritten);
      if (rep_valid && rep_clear) begin
        foreach (ent[e]) ent[e].spec = ent[e].iter;
      end else if (rep_valid && ck_valid[rep_ptr]) begin
        automatic int e = ck_entry[rep_ptr];
        ent[e].spec = ck_spec[rep_ptr];
        if (ck_pos[rep_ptr] < rep_cnt)
          ent[e].spec = spec_step(ent[e].spec, rep_bits[ck_pos[rep_ptr]] == ent[e].dir);
      end
      if (spec_valid) begin
        automatic int k = -1;
        automatic int pos;
        if (spec_mask[0] && hit[0]) k = 0;
        else if (spec_mask[1] && hit[1]) k = 1;
        ck_valid[spec_ptr] = k >= 0;
        if (k >= 0) begin
          automatic int e = e_of[k];
          pos = (k == 1 && spec_mask[0]) ? 1 : 0;
          ck_entry[spec_ptr] = e;
          ck_spec[spec_ptr] = ent[e].spec;
          ck_pos[spec_ptr] = pos;
          if (!rewritten[e]) ent[e].spec = spec_step(ent[e].spec, spec_taken[k] == ent[e].dir);
        end
      end
      @(negedge clk);
    end

    $display("tb_hf_tage_loop: %0d checks, %0d used, %0d allocations, %0d frees, %0d errors",
             checks, used, allocs, frees, errors);
    if (used == 0 || allocs == 0) fail("stimulus reached no confident entry");
    if (errors == 0) $display("PASS tb_hf_tage_loop");
    else $fatal(1, "FAIL tb_hf_tage_loop");
    $finish;
  end

endmodule
