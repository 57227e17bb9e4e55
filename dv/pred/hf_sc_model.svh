  // ---------------------------------------------------------------
  // statistical corrector

  localparam int ScTables = 4;
  localparam int ScRows = 128;
  localparam int ScRowsMax = 2 * ScRows;
  localparam int ScThetaInit = 32;

  typedef bit signed [5:0] sc_ctr_t;

  class hf_sc_read;
    va_t pc;
    int unsigned rows[ScTables];
    // counters read, by table, TAGE outcome and slot
    sc_ctr_t ctr[ScTables][2][Slots];
    int sum[Slots][2];
    int bias[Slots][2];
    bit [Slots-1:0] flip[2];
    int unsigned theta;
    bit [127:0] meta;
  endclass

  // a remembered row write of one corrector table
  class hf_sc_row_write;
    int unsigned row;
    sc_ctr_t ctr[2][Slots];
  endclass

  class hf_sc_model;
    sc_ctr_t ctr[ScTables][ScRowsMax][2][Slots];
    hf_sc_row_write recent[ScTables][$];
    int unsigned theta;
    int tc;
    int unsigned row_writes;
    int unsigned theta_steps;
    hf_pred_build build;

    // rule options for trace studies; the defaults are the specified corrector
    int tage_bias[Slots][2]; // added to the sums, set by the caller before each prediction
    int theta_init = ScThetaInit;
    bit double_rows;         // 256 rows a table, the eighth row bit from b[14] and the fold's top bit
    bit conf_in_bias;        // the bias table row also takes a weak-TAGE flag, set by the caller
    bit tage_weak;
    bit local_input;         // the last table takes a 12-bit history of the block's own branches
    bit [11:0] local_hist[64];

    function new(hf_pred_build build = null);
      this.build = build != null ? build : hf_pred_build::native();
      reset();
    endfunction

    function void reset();
      for (int j = 0; j < ScTables; j++)
      for (int r = 0; r < ScRowsMax; r++)
      for (int o = 0; o < 2; o++) for (int k = 0; k < Slots; k++) ctr[j][r][o][k] = '0;
      theta = theta_init;
      foreach (local_hist[i]) local_hist[i] = '0;
      foreach (tage_bias[k, o]) tage_bias[k][o] = 0;
      tc = 0;
      foreach (recent[j]) recent[j].delete();
    endfunction

    // the newest of the table's last eight writes of a row, or null
    function hf_sc_row_write remembered(int table_index, int unsigned row);
      for (int n = recent[table_index].size() - 1; n >= 0; n--)
      if (recent[table_index][n].row == row) return recent[table_index][n];
      return null;
    endfunction

    // fold j-1 of the port is the index fold of TAGE table j, 9 bits in P and 8 in E, in fields
    // of the compiled fold width
    static function int unsigned row_of(va_t pc, int table_index,
                                        bit [(ScTables-1)*TageRowW-1:0] folds,
                                        hf_pred_build build = null);
      bit [VaW-5:0] b;
      bit [6:0] row;
      bit [8:0] fold;
      if (build == null) build = hf_pred_build::native();
      b = build.block(pc);
      row = b[6:0] ^ b[13:7];
      if (table_index == 0) return row;
      fold = 9'(folds[TageRowW*(table_index-1)+:TageRowW]);
      if (build.row_width == 8) return row ^ fold[6:0] ^ {6'b0, fold[7]};
      return row ^ fold[6:0] ^ {5'b0, fold[8:7]};
    endfunction

    static function int sum_of(hf_sc_read r, int k, int o);
      int total = 0;
      for (int j = 0; j < ScTables; j++) total += 2 * int'(r.ctr[j][o][k]) + 1;
      return total + r.bias[k][o];
    endfunction

    static function int magnitude(int value);
      return value < 0 ? -value : value;
    endfunction

    function hf_sc_read predict(va_t pc, bit [(ScTables-1)*TageRowW-1:0] folds);
      hf_sc_read r = new();
      r.pc = pc;
      r.theta = theta;
      r.bias = tage_bias;
      for (int j = 0; j < ScTables; j++) begin
        r.rows[j] = row_of(pc, j, folds, build);
        if (conf_in_bias && j == 0 && tage_weak) r.rows[j] ^= ScRows / 2;
        if (double_rows) begin
          bit [VaW-5:0] b = build.block(pc);
          bit [TageRowW-1:0] fold = j > 0 ? folds[TageRowW*(j-1)+:TageRowW] : '0;
          r.rows[j] += ScRows * (b[14] ^ fold[TageRowW-1]);
        end
        if (local_input && j == ScTables - 1) begin
          bit [VaW-5:0] b = build.block(pc);
          bit [11:0] h = local_hist[b[5:0]];
          r.rows[j] = (b[6:0] ^ h[6:0] ^ {2'b0, h[11:7]}) & (ScRows - 1);
        end
        for (int o = 0; o < 2; o++) for (int k = 0; k < Slots; k++) r.ctr[j][o][k] = ctr[j][r.rows[j]][o][k];
      end
      for (int o = 0; o < 2; o++) r.flip[o] = '0;
      for (int k = 0; k < Slots; k++)
      for (int o = 0; o < 2; o++) begin
        r.sum[k][o] = sum_of(r, k, o);
        r.flip[o][k] = (r.sum[k][o] >= 0) != o[0] && magnitude(r.sum[k][o]) >= int'(theta);
      end
      return r;
    endfunction

    static function sc_ctr_t step_ctr(sc_ctr_t value, bit up);
      if (up) return value == 6'sd31 ? value : value + 6'sd1;
      return value == -6'sd32 ? value : value - 6'sd1;
    endfunction

    // pred holds the TAGE direction of each slot recorded at prediction
    function void update(hf_sc_read r, bit [Slots-1:0] mask, bit [Slots-1:0] outcome,
                         bit [Slots-1:0] pred);
      sc_ctr_t next[ScTables][2][Slots];
      int unsigned theta_before = theta;
      bit write = 0;

      // old rows: the newest remembered write of the row, else the row read at prediction
      for (int j = 0; j < ScTables; j++) begin
        hf_sc_row_write w = remembered(j, r.rows[j]);
        for (int o = 0; o < 2; o++)
        for (int k = 0; k < Slots; k++) next[j][o][k] = w != null ? w.ctr[o][k] : r.ctr[j][o][k];
      end

      for (int k = 0; k < Slots; k++) begin
        int o = pred[k];
        int total;
        bit d;
        bit y = outcome[k];
        if (!mask[k]) continue;
        total = sum_of(r, k, o);
        d = total >= 0;

        // counters
        if (d != y || magnitude(total) < int'(theta_before)) begin
          for (int j = 0; j < ScTables; j++) next[j][o][k] = step_ctr(next[j][o][k], y);
          write = 1;
        end

        // threshold
        if (d != o[0]) begin
          if (d != y) begin
            if (tc == 31) begin
              tc = 0;
              if (theta < 255) theta++;
              theta_steps++;
            end else tc++;
          end else begin
            if (tc == -32) begin
              tc = 0;
              if (theta > 0) theta--;
              theta_steps++;
            end else tc--;
          end
        end
      end

      if (local_input) begin
        bit [VaW-5:0] b = build.block(r.pc);
        for (int k = 0; k < Slots; k++)
        if (mask[k]) local_hist[b[5:0]] = {local_hist[b[5:0]][10:0], outcome[k]};
      end

      if (!write) return;
      row_writes++;
      for (int j = 0; j < ScTables; j++) begin
        hf_sc_row_write w = new();
        w.row = r.rows[j];
        for (int o = 0; o < 2; o++)
        for (int k = 0; k < Slots; k++) begin
          ctr[j][r.rows[j]][o][k] = next[j][o][k];
          w.ctr[o][k] = next[j][o][k];
        end
        recent[j].push_back(w);
        if (recent[j].size() > 8) void'(recent[j].pop_front());
      end
    endfunction
  endclass
