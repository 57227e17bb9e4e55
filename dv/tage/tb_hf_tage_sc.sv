`include "hf_defs.vh"

module tb_hf_tage_sc;

  localparam CYCLES = 30000;
  localparam META_W = `HF_SC_META_W;
  localparam FOLD_W = `HF_TAGE_ROW_W;

  bit clk = 0;
  bit rst_n = 0;
  bit sweep_valid = 0;
  bit [9:0] sweep_idx = 0;
  bit req_valid = 0;
  bit [`HF_VA_W-1:0] req_pc = 0;
  bit [3*FOLD_W-1:0] req_fold = 0;
  wire [35:0] resp_sum;
  wire [3:0] resp_flip;
  wire [META_W-1:0] resp_meta;
  bit upd_valid = 0;
  bit [1:0] upd_mask = 0;
  bit [1:0] upd_taken = 0;
  bit [1:0] upd_pred = 0;
  bit [META_W-1:0] upd_meta = 0;

  hf_tage_sc dut (.*);

  always #5 clk = ~clk;

  // reference state
  bit signed [5:0] ctr[4][128][2][2];
  int theta;
  int tc;

  // last eight row writes of each table, newest last
  bit [6:0] recent_row[4][$];
  bit [23:0] recent_data[4][$];
  int forwarded = 0;

  bit [`HF_VA_W-1:0] pc_pool[16];
  bit [3*FOLD_W-1:0] fold_pool[4];
  bit bias[16];

  int errors = 0;
  int checks = 0;
  int flips = 0;
  int theta_moves = 0;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR @%0t: %s", $time, what);
  endtask

  function automatic bit [6:0] row_of(bit [`HF_VA_W-1:0] pc, bit [3*FOLD_W-1:0] fold, int j);
    bit [43:0] b = 44'(pc >> `HF_WIN_OFF_W);
    bit [6:0] r = b[6:0] ^ b[13:7];
    bit [FOLD_W-1:0] f;
    if (j == 0) return r;
    f = fold[FOLD_W*(j-1)+:FOLD_W];
    return r ^ f[6:0] ^ 7'(f >> 7);
  endfunction

  function automatic int sum_of(bit signed [5:0] c[4]);
    int total = 0;
    foreach (c[j]) total += 2 * c[j] + 1;
    return total;
  endfunction

  // expected responses, two deep
  bit exp_valid[2];
  bit [35:0] exp_sum[2];
  bit [3:0] exp_flip[2];
  bit [META_W-1:0] exp_meta[2];
  bit [META_W-1:0] pending[$];
  int pending_slot[$];

  task automatic predict(bit [`HF_VA_W-1:0] pc, bit [3*FOLD_W-1:0] fold);
    bit [META_W-1:0] meta = '0;
    bit [35:0] sums;
    bit [3:0] flip;
    bit [6:0] rows[4];
    for (int j = 0; j < 4; j++) begin
      rows[j] = row_of(pc, fold, j);
      meta[7*j+:7] = rows[j];
      for (int o = 0; o < 2; o++)
      for (int k = 0; k < 2; k++) meta[28+24*j+12*o+6*k+:6] = ctr[j][rows[j]][o][k];
    end
    for (int k = 0; k < 2; k++)
    for (int o = 0; o < 2; o++) begin
      bit signed [5:0] c[4];
      int s;
      for (int j = 0; j < 4; j++) c[j] = ctr[j][rows[j]][o][k];
      s = sum_of(c);
      sums[9*(2*k+o)+:9] = 9'(s);
      flip[2*k+o] = ((s >= 0) != o) && ((s < 0 ? -s : s) >= theta);
    end
    meta[124+:4] = flip;
    exp_valid[0] = 1;
    exp_sum[0] = sums;
    exp_flip[0] = flip;
    exp_meta[0] = meta;
  endtask

  task automatic train(bit [1:0] mask, bit [1:0] taken, bit [1:0] pred, bit [META_W-1:0] meta);
    bit do_train[2];
    bit write = 0;
    int start_theta = theta;
    for (int k = 0; k < 2; k++) begin
      bit signed [5:0] c[4];
      int s;
      bit d;
      do_train[k] = 0;
      if (!mask[k]) continue;
      for (int j = 0; j < 4; j++) c[j] = meta[28+24*j+12*pred[k]+6*k+:6];
      s = sum_of(c);
      d = s >= 0;
      do_train[k] = d != taken[k] || (s < 0 ? -s : s) < start_theta;
      write |= do_train[k];
      if (d != pred[k]) begin
        if (d != taken[k]) begin
          if (tc == 31) begin
            tc = 0;
            if (theta < 255) theta++;
            theta_moves++;
          end else tc++;
        end else begin
          if (tc == -32) begin
            tc = 0;
            if (theta > 0) theta--;
            theta_moves++;
          end else tc--;
        end
      end
    end
    if (!write) return;
    for (int j = 0; j < 4; j++) begin
      bit [6:0] r = meta[7*j+:7];
      bit [23:0] old = meta[28+24*j+:24];
      bit [23:0] data;

      // old row: the newest remembered write of the row, else the row read at prediction
      for (int n = recent_row[j].size() - 1; n >= 0; n--) begin
        if (recent_row[j][n] == r) begin
          if (recent_data[j][n] != old) forwarded++;
          old = recent_data[j][n];
          break;
        end
      end
      for (int o = 0; o < 2; o++)
      for (int k = 0; k < 2; k++) ctr[j][r][o][k] = old[12*o+6*k+:6];
      for (int k = 0; k < 2; k++) begin
        if (!do_train[k]) continue;
        if (taken[k] && ctr[j][r][pred[k]][k] != 31) ctr[j][r][pred[k]][k]++;
        if (!taken[k] && ctr[j][r][pred[k]][k] != -32) ctr[j][r][pred[k]][k]--;
      end

      for (int o = 0; o < 2; o++)
      for (int k = 0; k < 2; k++) data[12*o+6*k+:6] = ctr[j][r][o][k];
      recent_row[j].push_back(r);
      recent_data[j].push_back(data);
      if (recent_row[j].size() > 8) begin
        void'(recent_row[j].pop_front());
        void'(recent_data[j].pop_front());
      end
    end
  endtask

  initial begin
    foreach (pc_pool[i]) begin
      pc_pool[i] = {$urandom, $urandom} & 48'hffff_ffff_ffe0;
      bias[i] = $urandom_range(0, 1);
    end
    foreach (fold_pool[i]) fold_pool[i] = (3 * FOLD_W)'($urandom);
    foreach (ctr[j, r, o, k]) ctr[j][r][o][k] = 0;
    theta = 32;
    tc = 0;

    repeat (3) @(negedge clk);
    rst_n = 1;
    sweep_valid = 1;
    for (int i = 0; i < 1024; i++) begin
      sweep_idx = 10'(i);
      @(negedge clk);
    end
    sweep_valid = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int p;
      // F2 check of the read two cycles back
      if (exp_valid[1]) begin
        checks++;
        if (resp_sum !== exp_sum[1]) fail($sformatf("sum %h, expected %h", resp_sum, exp_sum[1]));
        if (resp_flip !== exp_flip[1])
          fail($sformatf("flip %b, expected %b", resp_flip, exp_flip[1]));
        if (resp_meta !== exp_meta[1]) fail("metadata");
        flips += $countones(resp_flip);
        pending.push_back(resp_meta);
        pending_slot.push_back($urandom_range(0, 15));
      end
      exp_valid[1] = exp_valid[0];
      exp_sum[1] = exp_sum[0];
      exp_flip[1] = exp_flip[0];
      exp_meta[1] = exp_meta[0];
      exp_valid[0] = 0;

      // a read this cycle sees the state before this cycle's update
      p = $urandom_range(0, 15);
      req_valid = $urandom_range(0, 3) != 0;
      req_pc = pc_pool[p];
      req_fold = fold_pool[$urandom_range(0, 3)];
      if (req_valid) predict(req_pc, req_fold);

      upd_valid = pending.size() > 6 || (pending.size() > 0 && $urandom_range(0, 1));
      if (upd_valid) begin
        upd_meta = pending.pop_front();
        p = pending_slot.pop_front();
        upd_mask = 2'($urandom_range(1, 3));
        upd_pred = 2'($urandom);
        // mostly the pool's bias, so that counters saturate and the threshold moves
        upd_taken = $urandom_range(0, 9) != 0 ? {2{bias[p]}} : 2'($urandom);
        train(upd_mask, upd_taken, upd_pred, upd_meta);
      end
      @(negedge clk);
    end

    $display(
        "tb_hf_tage_sc: %0d checks, %0d flips, %0d threshold steps, theta %0d, %0d rows from recent writes, %0d errors",
        checks, flips, theta_moves, theta, forwarded, errors);
    if (checks < CYCLES / 2 || flips == 0) fail("stimulus reached too few reads or no reversal");
    if (forwarded == 0) fail("no update found its row changed since the prediction read");
    if (errors == 0) $display("PASS tb_hf_tage_sc");
    else $fatal(1, "FAIL tb_hf_tage_sc");
    $finish;
  end

endmodule
