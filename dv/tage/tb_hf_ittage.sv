`include "hf_defs.vh"

module tb_hf_ittage;

  localparam CYCLES = 100000;
  localparam STREAM_CYCLES = 3000;
  localparam META_W = `HF_ITTAGE_META_W;
  localparam TABLES = 5;

  bit clk = 0;
  bit rst_n = 0;
  bit sweep_valid = 0;
  bit [9:0] sweep_idx = 0;
  bit req_valid = 0;
  bit [`HF_VA_W-1:0] req_pc = 0;
  bit [TABLES*25-1:0] req_folds = 0;
  bit [`HF_VA_W-1:0] resp_base = 0;
  wire resp_hit;
  wire resp_alt_hit;
  wire [`HF_VA_W-1:0] resp_target;
  wire [META_W-1:0] resp_meta;
  bit upd_valid = 0;
  bit [`HF_VA_W-1:0] upd_target = 0;
  bit [META_W-1:0] upd_meta = 0;

  hf_ittage dut (.*);

  always #5 clk = ~clk;

  // reference state
  bit e_valid[TABLES][256];
  bit [8:0] e_tag[TABLES][256];
  bit [1:0] e_conf[TABLES][256];
  bit [46:0] e_target[TABLES][256];
  bit e_u[TABLES][256];
  int fail_count;

  // one read as the reference saw it
  typedef struct {
    bit [7:0] idx[TABLES];
    bit [8:0] tag[TABLES];
    bit u[TABLES];
    int provider;
    bit [1:0] conf;
    bit alt_same;
    bit [46:0] target;
    bit [META_W-1:0] meta;
  } read_t;

  bit [`HF_VA_W-1:0] pc_pool[64];
  bit [TABLES*25-1:0] fold_pool[16];
  bit [`HF_VA_W-1:0] target_pool[6];

  int errors = 0;
  int checks = 0;
  int hits = 0;
  int allocs = 0;
  int decays = 0;
  int stream_reads = 0;
  int stream_updates = 0;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, what);
  endtask

  function automatic bit [7:0] fold8(bit [TABLES*25-1:0] folds, int t, int which);
    return which == 0 ? folds[25*t+:8] : folds[25*t+17+:8];
  endfunction

  // the F2 half waits for the base target
  read_t stage[2];
  bit stage_valid[2];
  read_t waiting[$];

  function automatic read_t lookup(bit [`HF_VA_W-1:0] pc, bit [TABLES*25-1:0] folds);
    read_t r;
    bit [15:0] b = pc[20:5];
    for (int t = 0; t < TABLES; t++) begin
      r.idx[t] = b[7:0] ^ b[15:8] ^ folds[25*t+:8];
      r.tag[t] = b[8:0] ^ folds[25*t+8+:9] ^ {folds[25*t+17+:8], 1'b0};
      r.u[t] = e_u[t][r.idx[t]];
    end
    return r;
  endfunction

  // the F2 result: entries as they stood at the read, carried in the structure
  bit [58:0] seen[2][TABLES];

  task automatic finish_read(ref read_t r, input bit [58:0] entries[TABLES],
                             input bit [`HF_VA_W-1:0] base);
    bit [46:0] alt;
    r.provider = -1;
    r.target = base[47:1];
    alt = base[47:1];
    r.conf = 0;
    for (int t = 0; t < TABLES; t++) begin
      if (entries[t][58] && entries[t][57:49] == r.tag[t]) begin
        alt = r.target;
        r.provider = t;
        r.conf = entries[t][48:47];
        r.target = entries[t][46:0];
      end
    end
    r.alt_same = r.provider >= 0 && alt == r.target;
    r.meta = '0;
    r.meta[0] = 1;
    for (int t = 0; t < TABLES; t++) begin
      r.meta[1+8*t+:8] = r.idx[t];
      r.meta[41+9*t+:9] = r.tag[t];
      r.meta[93+t] = r.u[t];
    end
    r.meta[86] = r.provider >= 0;
    r.meta[87+:3] = r.provider >= 0 ? 3'(r.provider) : 3'd0;
    r.meta[90+:2] = r.conf;
    r.meta[92] = r.alt_same;
    r.meta[98+:47] = r.target;
  endtask

  task automatic train(read_t r, bit [46:0] t_target);
    bit correct = r.target == t_target;
    bit cand[TABLES];
    int chosen = -1;
    bit any = 0;
    if (r.provider >= 0) begin
      int p = r.provider;
      bit [58:0] ent;
      if (!r.alt_same) e_u[p][r.idx[p]] = correct;
      e_valid[p][r.idx[p]] = 1;
      e_tag[p][r.idx[p]] = r.tag[p];
      if (correct) begin
        e_conf[p][r.idx[p]] = r.conf == 3 ? 2'd3 : r.conf + 2'd1;
        e_target[p][r.idx[p]] = r.target;
      end else if (r.conf != 0) begin
        e_conf[p][r.idx[p]] = r.conf - 2'd1;
        e_target[p][r.idx[p]] = r.target;
      end else begin
        e_conf[p][r.idx[p]] = 0;
        e_target[p][r.idx[p]] = t_target;
      end
    end
    if (correct || r.provider == TABLES - 1) return;
    for (int t = 0; t < TABLES; t++) begin
      cand[t] = t > r.provider;
      any |= cand[t];
      if (cand[t] && !r.u[t] && chosen < 0) chosen = t;
    end
    if (!any) return;
    if (chosen >= 0) begin
      allocs++;
      e_valid[chosen][r.idx[chosen]] = 1;
      e_tag[chosen][r.idx[chosen]] = r.tag[chosen];
      e_conf[chosen][r.idx[chosen]] = 0;
      e_target[chosen][r.idx[chosen]] = t_target;
      e_u[chosen][r.idx[chosen]] = 0;
      if (fail_count > 0) fail_count--;
    end else begin
      for (int t = 0; t < TABLES; t++) if (cand[t]) e_u[t][r.idx[t]] = 0;
      if (fail_count == 254) begin
        fail_count = 0;
        decays++;
        foreach (e_u[t, i]) e_u[t][i] = 0;
      end else fail_count++;
    end
  endtask

  // an update that cannot allocate: no provider, every table useful, wrong target
  function automatic read_t craft_failure(read_t r);
    r.provider = -1;
    r.conf = 0;
    r.alt_same = 0;
    foreach (r.u[t]) r.u[t] = 1;
    r.meta[86] = 0;
    r.meta[87+:3] = 0;
    r.meta[90+:2] = 0;
    r.meta[92] = 0;
    r.meta[93+:TABLES] = '1;
    return r;
  endfunction

  function automatic bit [58:0] entry_of(int t, bit [7:0] i);
    return {e_valid[t][i], e_tag[t][i], e_conf[t][i], e_target[t][i]};
  endfunction

  initial begin
    foreach (pc_pool[i]) pc_pool[i] = {$urandom, $urandom} & 48'h7fff_ffff_ffe0;
    foreach (fold_pool[i]) fold_pool[i] = {$urandom, $urandom, $urandom, $urandom};
    foreach (target_pool[i]) target_pool[i] = {$urandom, $urandom} & 48'h7fff_ffff_fffe;
    foreach (e_valid[t, i]) begin
      e_valid[t][i] = 0;
      e_tag[t][i] = 0;
      e_conf[t][i] = 0;
      e_target[t][i] = 0;
      e_u[t][i] = 0;
    end
    fail_count = 0;

    repeat (3) @(negedge clk);
    rst_n = 1;
    sweep_valid = 1;
    for (int i = 0; i < 1024; i++) begin
      sweep_idx = 10'(i);
      @(negedge clk);
    end
    sweep_valid = 0;

    // The run ends with one indirect jump in a one-block loop: a read of the same rows in every
    // cycle and an update of them in every cycle.
    for (int cycle = 0; cycle < CYCLES + STREAM_CYCLES; cycle++) begin
      bit stream;
      read_t r;
      bit [`HF_VA_W-1:0] final_target;
      bit [META_W-1:0] final_meta;
      stream = cycle >= CYCLES;
      // F2: the base target is given in the response cycle
      if (stage_valid[1]) begin
        r = stage[1];
        resp_base = target_pool[$urandom_range(0, 5)];
        #1;
        finish_read(r, seen[1], resp_base);
        checks++;
        if (resp_hit !== (r.provider >= 0)) fail("hit");
        // the block prediction takes the base for a missing provider and completes the metadata
        final_target = resp_hit ? resp_target : resp_base;
        final_meta = resp_meta;
        final_meta[`HF_ITTAGE_META_ALT_SAME] = resp_hit &&
            (resp_alt_hit ? resp_meta[`HF_ITTAGE_META_ALT_SAME] :
             resp_base[`HF_VA_W-1:1] == resp_target[`HF_VA_W-1:1]);
        final_meta[`HF_ITTAGE_META_TARGET+:`HF_VA_W-1] = final_target[`HF_VA_W-1:1];
        if (final_target !== {r.target, 1'b0})
          fail($sformatf("target %h, expected %h", final_target, {r.target, 1'b0}));
        if (final_meta !== r.meta) fail($sformatf("metadata differs in %h", final_meta ^ r.meta));
        if (resp_hit) hits++;
        waiting.push_back(r);
      end
      stage[1] = stage[0];
      stage_valid[1] = stage_valid[0];
      seen[1] = seen[0];
      stage_valid[0] = 0;

      // a read sees updates accepted before this cycle
      req_valid = stream || $urandom_range(0, 3) != 0;
      req_pc = pc_pool[stream ? 0 : $urandom_range(0, 63)];
      req_folds = fold_pool[stream ? 0 : $urandom_range(0, 15)];
      stream_reads += stream && req_valid;
      if (req_valid) begin
        stage[0] = lookup(req_pc, req_folds);
        for (int t = 0; t < TABLES; t++) seen[0][t] = entry_of(t, stage[0].idx[t]);
        stage_valid[0] = 1;
      end

      // updates are accepted in their cycle
      upd_valid = waiting.size() > 8 || (waiting.size() > 0 && (stream || $urandom_range(0, 2) == 0));
      if (upd_valid) begin
        r = waiting[0];
        // targets follow the index most of the time
        upd_target = $urandom_range(0, 3) != 0 ? target_pool[r.idx[0] % 6] :
            target_pool[$urandom_range(0, 5)];
        if (cycle >= CYCLES - 20000 && cycle < CYCLES - 10000 && $urandom_range(0, 9) != 0) begin
          r = craft_failure(r);
          waiting[0] = r;
          upd_target = {r.target + 47'd1, 1'b0};
        end
        upd_meta = r.meta;
        void'(waiting.pop_front());
        train(r, upd_target[47:1]);
        stream_updates += stream;
      end
      #1;
      @(negedge clk);
    end

    $display("tb_hf_ittage: %0d checks, %0d hits, %0d allocations, %0d decays, %0d errors",
             checks, hits, allocs, decays, errors);
    $display("tb_hf_ittage: one-block loop of %0d cycles, %0d reads, %0d updates", STREAM_CYCLES,
             stream_reads, stream_updates);
    if (stream_reads < STREAM_CYCLES || stream_updates < STREAM_CYCLES - 3)
      fail("the one-block loop did not read and update in every cycle");
    if (checks < CYCLES / 2 || hits == 0 || allocs == 0 || decays < 2)
      fail("stimulus reached too little");
    if (errors == 0) $display("PASS tb_hf_ittage");
    else $fatal(1, "FAIL tb_hf_ittage");
    $finish;
  end

endmodule
