`include "hf_defs.vh"

module tb_hf_tage;

  localparam TABLES = `HF_TAGE_TABLES;
  localparam IDX_W = `HF_TAGE_ROW_W;
  localparam ROWS = `HF_TAGE_ROWS;
  localparam TAG_MAX = `HF_TAGE_TAG_MAX;
  localparam WIN_W = `HF_WIN_OFF_W;
  localparam META_W = `HF_TAGE_META_W;
  localparam CYCLES = 40000;
  localparam STREAM_CYCLES = 3000;
  localparam WATCHDOG = 60000;

  // the layout the design documents for its metadata
  localparam META_SLOT_LSB = 1;
  localparam META_SLOT_W = 10;
  localparam META_BIM_IDX = 21;
  localparam META_BIM_ROW = 33;
  localparam META_USED = 442;
  localparam META_NEW = 438;
  localparam META_ALT_USED = 440;

`ifdef HF_BUILD_E
  int table_len[TABLES] = '{4, 13, 40, 128};
  int tag_w[TABLES] = '{8, 9, 10, 11};
`else
  int table_len[TABLES] = '{4, 8, 17, 35, 72, 150, 310, 640};
  int tag_w[TABLES] = '{8, 9, 9, 10, 11, 11, 12, 13};
`endif
  // a table's field: 9-bit index, tag, then the two entries of the row read
  int meta_lsb[TABLES];

  bit clk = 0;
  bit rst_n = 0;
  bit sweep_valid = 0;
  bit [9:0] sweep_idx = 0;
  bit req_valid = 0;
  bit [`HF_VA_W-1:0] req_pc = 0;
  bit [TABLES*IDX_W-1:0] req_fold_idx = 0;
  bit [TABLES*TAG_MAX-1:0] req_fold_tag1 = 0;
  bit [TABLES*TAG_MAX-1:0] req_fold_tag2 = 0;
  bit [15:0] req_phist = 0;
  wire [1:0] resp_taken;
  wire [1:0] resp_provided;
  wire [META_W-1:0] resp_meta;
  bit upd_valid = 0;
  bit [1:0] upd_mask = 0;
  bit [1:0] upd_taken = 0;
  bit [META_W-1:0] upd_meta = 0;
  wire [1:0] resp_final;
  bit f2_keep = 0;
  bit [`HF_FTQ_PTR_W-1:0] f2_ptr = 0;
  bit [1:0] f2_hist_mask = 0;
  bit [`HF_BTB_SLOTS*`HF_OFF_W-1:0] f2_slot_off = 0;
  bit rep_valid = 0;
  bit rep_clear = 0;
  bit [`HF_FTQ_PTR_W-1:0] rep_ptr = 0;
  bit [1:0] rep_cnt = 0;
  bit [1:0] rep_bits = 0;

  hf_tage dut (.*);

  always #5 clk = ~clk;

  // reference state
  bit [TAG_MAX-1:0] ref_tag[TABLES][ROWS][2];
  bit [2:0] ref_ctr[TABLES][ROWS][2];
  bit [1:0] ref_u[TABLES][ROWS][2];
  bit [1:0] ref_bim[4096][2];
  int ref_fail;
  int ref_use_alt;
  // rows of each table (the bimodal last) written by the last eight row writes
  int recent[TABLES+1][$];
  int alt_uses;
  int forwards;
  bit ref_decay_low;
  int decays;
  int allocations;
  int failures;

  // stimulus pools, so that tags hit
  bit [`HF_VA_W-1:0] pc_pool[32];
  bit [TABLES*IDX_W-1:0] fidx_pool[8];
  bit [TABLES*TAG_MAX-1:0] ftag1_pool[8];
  bit [TABLES*TAG_MAX-1:0] ftag2_pool[8];
  bit [15:0] phist_pool[8];

  int errors = 0;
  int checks = 0;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, what);
  endtask

  function automatic bit [META_W-1:0] predict(bit [`HF_VA_W-1:0] pc, bit [TABLES*IDX_W-1:0] fidx,
                                              bit [TABLES*TAG_MAX-1:0] ft1,
                                              bit [TABLES*TAG_MAX-1:0] ft2, bit [15:0] ph);
    bit [META_W-1:0] meta = '0;
    bit [43:0] b = 44'(pc >> WIN_W);
    bit [IDX_W-1:0] idx[TABLES];
    bit [TAG_MAX-1:0] tag[TABLES];
    bit [11:0] bidx = b[11:0];
    meta[0] = 1;
    for (int t = 0; t < TABLES; t++) begin
      bit [15:0] p = ph;
      bit [IDX_W-1:0] pfold;
      bit [TAG_MAX-1:0] mask = (TAG_MAX'(1) << tag_w[t]) - 1;
      int lsb = meta_lsb[t];
      if (table_len[t] < 16) p = ph & ((16'h1 << table_len[t]) - 1);
      pfold = IDX_W'(p) ^ IDX_W'(p >> IDX_W);
      idx[t] = IDX_W'(b) ^ IDX_W'(b >> IDX_W) ^ fidx[IDX_W*t+:IDX_W] ^ pfold;
      tag[t] = (TAG_MAX'(b) ^ ft1[TAG_MAX*t+:TAG_MAX] ^ (ft2[TAG_MAX*t+:TAG_MAX] << 1)) & mask;
      meta[lsb+:9] = 9'(idx[t]);
      for (int k = 0; k < tag_w[t]; k++) meta[lsb+9+k] = tag[t][k];
      for (int s = 0; s < 2; s++) begin
        int e = lsb + 9 + tag_w[t] + s * (tag_w[t] + 5);
        meta[e+:2]   = ref_u[t][idx[t]][s];
        meta[e+2+:3] = ref_ctr[t][idx[t]][s];
        for (int k = 0; k < tag_w[t]; k++) meta[e+5+k] = ref_tag[t][idx[t]][s][k];
      end
    end
    meta[META_BIM_IDX+:12]  = bidx;
    meta[META_BIM_ROW+:2]   = ref_bim[bidx][0];
    meta[META_BIM_ROW+2+:2] = ref_bim[bidx][1];
    for (int s = 0; s < 2; s++) begin
      int prov = -1;
      int alt = -1;
      bit pred, alt_pred;
      int f = META_SLOT_LSB + META_SLOT_W * s;
      for (int t = TABLES - 1; t >= 0; t--) begin
        if (ref_tag[t][idx[t]][s] == tag[t]) begin
          if (prov < 0) prov = t;
          else if (alt < 0) alt = t;
        end
      end
      pred = prov >= 0 ? ref_ctr[prov][idx[prov]][s][2] : ref_bim[bidx][s][1];
      alt_pred = alt >= 0 ? ref_ctr[alt][idx[alt]][s][2] : ref_bim[bidx][s][1];
      if (prov >= 0) begin
        meta[META_NEW+s] = (ref_ctr[prov][idx[prov]][s] inside {3, 4}) && ref_u[prov][idx[prov]][s] == 0;
        meta[META_ALT_USED+s] = meta[META_NEW+s] && ref_use_alt >= 8;
      end
      meta[f] = prov >= 0;
      meta[f+1+:3] = prov >= 0 ? 3'(prov) : 3'd0;
      meta[f+4] = alt >= 0;
      meta[f+5+:3] = alt >= 0 ? 3'(alt) : 3'd0;
      meta[f+8] = pred;
      meta[f+9] = alt_pred;
    end
    return meta;
  endfunction

  function automatic bit fwd(int t, int idx);
    foreach (recent[t][i]) if (recent[t][i] == idx) return 1;
    return 0;
  endfunction

  function automatic void wrote(int t, int idx);
    recent[t].push_back(idx);
    if (recent[t].size() > 8) void'(recent[t].pop_front());
  endfunction

  // training rules, applied in the cycle the update is accepted
  function automatic void train(bit [1:0] mask, bit [1:0] taken, bit [META_W-1:0] meta);
    bit [TAG_MAX-1:0] ntag[TABLES][2];
    bit [2:0] nctr[TABLES][2];
    bit [1:0] nu[TABLES][2];
    bit touch[TABLES];
    bit [1:0] nbim[2];
    bit bim_touch = 0;
    bit do_decay = 0;
    bit [11:0] bidx = meta[META_BIM_IDX+:12];
    if (!meta[0]) return;
    // old rows: the latest recent write of the row, else the values read at prediction
    for (int t = 0; t < TABLES; t++) begin
      bit [IDX_W-1:0] ridx = meta[meta_lsb[t]+:IDX_W];
      bit live = fwd(t, ridx);
      forwards += live;
      touch[t] = 0;
      for (int s = 0; s < 2; s++) begin
        int e = meta_lsb[t] + 9 + tag_w[t] + s * (tag_w[t] + 5);
        nu[t][s]   = live ? ref_u[t][ridx][s] : meta[e+:2];
        nctr[t][s] = live ? ref_ctr[t][ridx][s] : meta[e+2+:3];
        ntag[t][s] = 0;
        for (int k = 0; k < tag_w[t]; k++) ntag[t][s][k] = meta[e+5+k];
        if (live) ntag[t][s] = ref_tag[t][ridx][s];
      end
    end
    nbim[0] = fwd(TABLES, bidx) ? ref_bim[bidx][0] : meta[META_BIM_ROW+:2];
    nbim[1] = fwd(TABLES, bidx) ? ref_bim[bidx][1] : meta[META_BIM_ROW+2+:2];
    for (int s = 0; s < 2; s++) begin
      int f = META_SLOT_LSB + META_SLOT_W * s;
      bit prov_hit = meta[f];
      int prov = meta[f+1+:3];
      bit pred = meta[f+8];
      bit alt_pred = meta[f+9];
      bit dir = meta[META_ALT_USED+s] ? alt_pred : pred;
      bit o = taken[s];
      bit cand_u[TABLES];
      if (!mask[s]) continue;
      for (int t = 0; t < TABLES; t++) cand_u[t] = nu[t][s] == 0;
      if (meta[META_NEW+s] && alt_pred != pred) begin
        if (alt_pred == o && ref_use_alt < 15) ref_use_alt++;
        if (alt_pred != o && ref_use_alt > 0) ref_use_alt--;
      end
      if (prov_hit) begin
        touch[prov] = 1;
        if (o && nctr[prov][s] != 7) nctr[prov][s]++;
        if (!o && nctr[prov][s] != 0) nctr[prov][s]--;
        if (alt_pred != pred) begin
          if (pred == o && nu[prov][s] != 3) nu[prov][s]++;
          if (pred != o && nu[prov][s] != 0) nu[prov][s]--;
        end
      end else begin
        bim_touch = 1;
        if (o && nbim[s] != 3) nbim[s]++;
        if (!o && nbim[s] != 0) nbim[s]--;
      end
      if (dir != o && !(prov_hit && prov == TABLES - 1)) begin
        int first = prov_hit ? prov + 1 : 0;
        int pick = -1;
        for (int t = first; t < TABLES; t++) begin
          if (pick < 0 && cand_u[t]) pick = t;
        end
        if (pick >= 0) begin
          int lsb = meta_lsb[pick];
          touch[pick]   = 1;
          ntag[pick][s] = 0;
          for (int k = 0; k < tag_w[pick]; k++) ntag[pick][s][k] = meta[lsb+9+k];
          nctr[pick][s] = o ? 4 : 3;
          nu[pick][s]   = 0;
          allocations++;
          if (ref_fail > 0) ref_fail--;
        end else begin
          for (int t = first; t < TABLES; t++) begin
            touch[t] = 1;
            nu[t][s] = nu[t][s] - 1;
          end
          failures++;
          ref_fail++;
          if (ref_fail == 255) begin
            ref_fail = 0;
            do_decay = 1;
          end
        end
      end
    end
    for (int t = 0; t < TABLES; t++) begin
      bit [IDX_W-1:0] idx = meta[meta_lsb[t]+:IDX_W];
      if (!touch[t]) continue;
      wrote(t, idx);
      for (int s = 0; s < 2; s++) begin
        ref_tag[t][idx][s] = ntag[t][s];
        ref_ctr[t][idx][s] = nctr[t][s];
        ref_u[t][idx][s]   = nu[t][s];
      end
    end
    if (bim_touch) begin
      wrote(TABLES, bidx);
      ref_bim[bidx][0] = nbim[0];
      ref_bim[bidx][1] = nbim[1];
    end
    if (do_decay) begin
      decays++;
      for (int t = 0; t < TABLES; t++)
      for (int r = 0; r < ROWS; r++)
      for (int s = 0; s < 2; s++) ref_u[t][r][s][ref_decay_low?0 : 1] = 0;
      ref_decay_low = !ref_decay_low;
    end
  endfunction

  // an update that fails to allocate: wrong prediction, every candidate useful
  function automatic bit [META_W-1:0] craft_failure(bit [META_W-1:0] meta, bit o);
    int f = META_SLOT_LSB;
    meta[f]   = 0;
    meta[f+8] = !o;
    meta[f+9] = !o;
    for (int t = 0; t < TABLES; t++) begin
      int e = meta_lsb[t] + 9 + tag_w[t];
      meta[e+:2] = 2'($urandom_range(3, 1));
    end
    return meta;
  endfunction

  // a slot without a provider whose prediction is wrong: it allocates when one of its entries has
  // u at zero, and fails when none has
  function automatic bit [META_W-1:0] craft_slot(bit [META_W-1:0] meta, int s, bit o, bit fails);
    int f = META_SLOT_LSB + META_SLOT_W * s;
    meta[f]   = 0;
    meta[f+1+:3] = 0;
    meta[f+8] = !o;
    meta[f+9] = !o;
    meta[META_NEW+s] = 0;
    meta[META_ALT_USED+s] = 0;
    for (int t = 0; t < TABLES; t++) begin
      int e = meta_lsb[t] + 9 + tag_w[t] + s * (tag_w[t] + 5);
      meta[e+:2] = fails ? 2'($urandom_range(3, 1)) : 2'd0;
    end
    return meta;
  endfunction

  bit [META_W-1:0] exp_meta[2];
  bit exp_valid[2];
  bit [META_W-1:0] meta_fifo[$];
  int cycle = 0;
  int preds = 0;
  int updates = 0;
  int provided = 0;
  int stream_reads = 0;
  int stream_updates = 0;
  bit decay_next = 0;

  initial begin
    void'($urandom(32'd7));
    meta_lsb[0] = 37;
    for (int t = 1; t < TABLES; t++) meta_lsb[t] = meta_lsb[t-1] + 9 + 3 * tag_w[t-1] + 10;
    for (int i = 0; i < 32; i++) pc_pool[i] = 48'({$urandom, $urandom}) & 48'hffff_ffff_fffe;
    for (int i = 0; i < 8; i++) begin
      for (int t = 0; t < TABLES; t++) begin
        fidx_pool[i][IDX_W*t+:IDX_W] = IDX_W'($urandom);
        ftag1_pool[i][TAG_MAX*t+:TAG_MAX] = TAG_MAX'($urandom) & ((TAG_MAX'(1) << tag_w[t]) - 1);
        ftag2_pool[i][TAG_MAX*t+:TAG_MAX] =
            TAG_MAX'($urandom) & ((TAG_MAX'(1) << (tag_w[t] - 1)) - 1);
      end
      phist_pool[i] = 16'($urandom);
    end
    for (int t = 0; t < TABLES; t++)
    for (int r = 0; r < ROWS; r++)
    for (int s = 0; s < 2; s++) begin
      ref_tag[t][r][s] = 0;
      ref_ctr[t][r][s] = 3;
      ref_u[t][r][s]   = 0;
    end
    for (int r = 0; r < 4096; r++) ref_bim[r] = '{2'd1, 2'd1};
    ref_fail = 0;
    ref_decay_low = 0;
    ref_use_alt = 8;
    foreach (recent[t]) recent[t].delete();
    exp_valid = '{0, 0};

    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int i = 0; i < 1024; i++) begin
      sweep_valid = 1;
      sweep_idx   = 10'(i);
      @(negedge clk);
    end
    sweep_valid = 0;

    // A one-block loop closes the run: a read of the same rows in every cycle and an update of
    // those rows in every cycle, each update seen by the read of the next cycle.
    while (cycle < CYCLES + STREAM_CYCLES) begin
      automatic bit crafted_phase = (cycle / 2000) % 4 == 2;
      automatic bit stream = cycle >= CYCLES;
      @(negedge clk);
      cycle++;

      // F2 response of the read issued two cycles ago
      if (exp_valid[1]) begin
        checks++;
        // the corrector and loop fields above the TAGE fields have their own testbenches
        if (resp_meta[META_USED-1:0] !== exp_meta[1][META_USED-1:0]) begin
          fail($sformatf("meta mismatch cycle %0d, differing bits %h", cycle,
                         resp_meta[META_USED-1:0] ^ exp_meta[1][META_USED-1:0]));
        end
        for (int s = 0; s < 2; s++) begin
          automatic int f = META_SLOT_LSB + META_SLOT_W * s;
          if (resp_taken[s] !== (exp_meta[1][META_ALT_USED+s] ? exp_meta[1][f+9] : exp_meta[1][f+8]))
            fail($sformatf("taken slot %0d", s));
          alt_uses += exp_meta[1][META_ALT_USED+s];
          if (resp_provided[s] !== exp_meta[1][f]) fail($sformatf("provided slot %0d", s));
          if (resp_provided[s]) provided++;
        end
        meta_fifo.push_back(resp_meta);
      end
      exp_valid[1] = exp_valid[0];
      exp_meta[1]  = exp_meta[0];
      exp_valid[0] = 0;

      // update, accepted in its cycle
      upd_valid = 0;
      if (meta_fifo.size() > 0 && (stream || decay_next || $urandom_range(99) < 70)) begin
        automatic bit [META_W-1:0] m = meta_fifo.pop_front();
        upd_mask  = 2'($urandom_range(3, 1));
        upd_taken = stream ? {1'b0, $urandom_range(15) != 0} : 2'($urandom);
        if (crafted_phase && !stream && ref_fail == 254 && !decay_next) begin
          // The next failure decays. Either slot 0 fails and slot 1 allocates in this update,
          // or slot 0 allocates and slot 1 fails here, and the decay follows in the next cycle,
          // while the allocated row is written.
          upd_mask = 2'b11;
          decay_next = $urandom_range(1);
          m = craft_slot(m, 0, upd_taken[0], !decay_next);
          m = craft_slot(m, 1, upd_taken[1], decay_next);
        end else if (decay_next || (crafted_phase && !stream && $urandom_range(99) < 80)) begin
          upd_mask = 2'b01;
          m = craft_failure(m, upd_taken[0]);
          decay_next = 0;
        end
        if (!stream && $urandom_range(99) < 2) m[0] = 0;
        upd_meta  = m;
        upd_valid = 1;
      end
      if (meta_fifo.size() > 40) void'(meta_fifo.pop_front());

      // request
      req_valid = 0;
      if (stream || $urandom_range(99) < 85) begin
        automatic int f = stream ? 0 : $urandom_range(7);
        req_valid = 1;
        req_pc = pc_pool[stream ? 0 : $urandom_range(31)];
        req_fold_idx = fidx_pool[f];
        req_fold_tag1 = ftag1_pool[f];
        req_fold_tag2 = ftag2_pool[f];
        req_phist = phist_pool[f];
        exp_valid[0] = 1;
        exp_meta[0] = predict(req_pc, req_fold_idx, req_fold_tag1, req_fold_tag2, req_phist);
        preds++;
        stream_reads += stream;
      end
      if (upd_valid) begin
        train(upd_mask, upd_taken, upd_meta);
        updates++;
        stream_updates += stream;
      end
      if (cycle > WATCHDOG) begin
        $display("FAIL tb_hf_tage: watchdog");
        $fatal(1);
      end
    end

    $display(
        "tb_hf_tage: %0d reads checked, %0d updates, %0d provided slots, %0d allocations, %0d failures, %0d decays",
        checks, updates, provided, allocations, failures, decays);
    $display("tb_hf_tage: %0d alternate uses, %0d forwarded rows", alt_uses, forwards);
    $display("tb_hf_tage: one-block loop of %0d cycles, %0d reads, %0d updates",
             STREAM_CYCLES, stream_reads, stream_updates);
    if (stream_reads < STREAM_CYCLES - 2 || stream_updates < STREAM_CYCLES - 4)
      fail("the one-block loop did not read and update in every cycle");
    if (decays < 2) fail("fewer than two decays exercised");
    if (alt_uses == 0 || forwards == 0) fail("no alternate use or no forwarded row exercised");
    if (errors == 0) begin
      $display("PASS tb_hf_tage");
      $finish;
    end else begin
      $display("FAIL tb_hf_tage: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
