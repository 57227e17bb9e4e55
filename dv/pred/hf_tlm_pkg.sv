`include "hf_defs.vh"

package hf_tlm_pkg;

  localparam int TageTables = `HF_TAGE_TABLES;
  localparam int TageRows = `HF_TAGE_ROWS;
  localparam int TageRowW = `HF_TAGE_ROW_W;
  localparam int TagMax = `HF_TAGE_TAG_MAX;
  localparam int BimRows = `HF_BIM_ROWS;
  localparam int Slots = `HF_BTB_SLOTS;
  localparam int HistLen = `HF_GHIST_LEN;
  localparam int PathW = `HF_PHIST_W;
  localparam int IttTables = `HF_ITTAGE_TABLES;
  localparam int IttTagW = `HF_ITTAGE_TAG_W;
  localparam int VaW = `HF_VA_W;
  localparam int FtqDepth = `HF_FTQ_DEPTH;
  localparam int PtrW = `HF_FTQ_PTR_W;
  localparam int BtbSets = `HF_BTB_SETS;
  localparam int BtbWays = `HF_BTB_WAYS;
  localparam int BtbTagW = `HF_BTB_TAG_W;
  localparam int UbtbEntries = `HF_UBTB_ENTRIES;
  localparam int RasDepth = `HF_RAS_DEPTH;
  localparam int FailMax = 255;
  localparam int WinOffW = `HF_WIN_OFF_W;
  localparam int OffW = `HF_OFF_W;
  localparam int Parcels = `HF_PARCELS;
  localparam int LastParcel = Parcels - 1;

  // a build description holds up to the eight tables of P, whichever build is compiled
  localparam int BuildTables = 8;

  // E has no ITTAGE; its arrays keep one table so that the declarations stay legal
  localparam int IttSize = IttTables > 0 ? IttTables : 1;

  typedef bit [VaW-1:0] va_t;
  typedef bit [PtrW-1:0] ptr_t;

  // mismatches seen by the bound monitors
  int unsigned mon_errors;
  int unsigned mon_checks;

  // training checks against the commit stream
  int unsigned train_checks;
  int unsigned train_errors;

  // the address the direction and target predictors index with: the start with its parcel
  // folded into bits 16:13 (P) or 15:13 (E)
  function automatic va_t block_address(va_t start);
    va_t a = start;
    a[12+OffW:13] = a[12+OffW:13] ^ start[OffW:1];
    return a;
  endfunction

  // the window of an address and its parcel in it
  function automatic bit [VaW-1:0] window_of(va_t pc);
    return pc >> WinOffW;
  endfunction

  function automatic int parcel_of(va_t pc);
    return int'(pc[OffW:1]);
  endfunction

  function automatic int tage_hist_len(int table_index);
    case (table_index)
      0: return 4;
      1: return 8;
      2: return 17;
      3: return 35;
      4: return 72;
      5: return 150;
      6: return 310;
      default: return 640;
    endcase
  endfunction

  function automatic int tage_tag_width(int table_index);
    case (table_index)
      0: return 8;
      1, 2: return 9;
      3: return 10;
      4, 5: return 11;
      6: return 12;
      default: return 13;
    endcase
  endfunction

  function automatic int ittage_hist_len(int table_index);
    return 8 << table_index;
  endfunction

  // predictor sizes of a build, the compiled one unless +pred_build names another; the model
  // arrays have the compiled build's dimensions, so a P compile also runs E in its low tables
  // and rows, and an E compile runs E only
  class hf_pred_build;
    string name;
    int tage_tables;
    int hist_len[BuildTables];
    int tag_width[BuildTables];
    int ittage_tables;
    int window_bytes;
    int tage_rows;
    int row_width;
    int unsigned corrector_loop_bits;

    static function hf_pred_build p();
      hf_pred_build b = new();
      b.name = "P";
      b.tage_tables = 8;
      for (int i = 0; i < BuildTables; i++) begin
        b.hist_len[i]  = tage_hist_len(i);
        b.tag_width[i] = tage_tag_width(i);
      end
      b.ittage_tables = 5;
      b.window_bytes = 32;
      b.tage_rows = 512;
      b.row_width = 9;

      // the P baseline counts the bimodal and tagged tables only, as its recorded figures did
      b.corrector_loop_bits = 0;
      return b;
    endfunction

    static function hf_pred_build e();
      hf_pred_build b = new();
      int lengths[4] = '{4, 13, 40, 128};
      int widths[4] = '{8, 9, 10, 11};
      b.name = "E";
      b.tage_tables = 4;
      foreach (b.hist_len[i]) begin
        b.hist_len[i]  = i < 4 ? lengths[i] : 0;
        b.tag_width[i] = i < 4 ? widths[i] : 0;
      end
      b.ittage_tables = 0;
      b.window_bytes = 16;
      b.tage_rows = 256;
      b.row_width = 8;

      // corrector rows of four 6-bit counters, and loop entries of valid, tag, dir, trip, spec,
      // iter, conf, age, clean and last with its valid bit, both as in P
      b.corrector_loop_bits = `HF_SC_TABLES * `HF_SC_ROWS * 2 * Slots * `HF_SC_CTR_W
          + `HF_LOOP_ENTRIES * (1 + `HF_LOOP_TAG_W + 1 + 3 * `HF_LOOP_CNT_W + 2 + 3 + 1
                                + `HF_FTQ_PTR_W + 1);
      return b;
    endfunction

    // the build the definitions select
    static function hf_pred_build native();
`ifdef HF_BUILD_E
      return e();
`else
      return p();
`endif
    endfunction

    static function hf_pred_build from_plusargs();
      string choice;
      hf_pred_build b;
      if (!$value$plusargs("pred_build=%s", choice)) return native();
      if (choice == "E" || choice == "e") b = e();
      else if (choice == "P" || choice == "p") b = p();
      else $fatal(1, "unknown +pred_build=%s", choice);
      if (!b.fits()) $fatal(1, "build %s does not fit the compiled model arrays", b.name);
      return b;
    endfunction

    // the model arrays take this build's tables, rows and histories
    function bit fits();
      return tage_tables <= TageTables && tage_rows <= TageRows && row_width <= TageRowW &&
          ittage_tables <= IttTables && hist_len[tage_tables-1] <= HistLen;
    endfunction

    // block address a of a block start
    function va_t address(va_t start);
      va_t a = start;
      if (window_bytes == 32) a[16:13] = start[16:13] ^ start[4:1];
      else a[15:13] = start[15:13] ^ start[3:1];
      return a;
    endfunction

    // b of the index rules, from a block address (the req_pc of the tables)
    function bit [VaW-5:0] block(va_t a);
      if (window_bytes == 32) return {1'b0, a[VaW-1:5]};
      return a[VaW-1:4];
    endfunction

    // budget of the same-storage gshare baseline
    function int unsigned storage_bits();
      int unsigned bits = 2 * BimRows * Slots + corrector_loop_bits;
      for (int i = 0; i < tage_tables; i++)
        bits += tage_rows * Slots * (tag_width[i] + `HF_TAGE_CTR_W + `HF_TAGE_U_W);
      return bits;
    endfunction

    // largest power-of-two count of 2-bit counters that fits that storage
    function int unsigned gshare_index_bits();
      int unsigned index_bits = 0;
      while ((64'd2 << (index_bits + 1)) <= storage_bits()) index_bits++;
      return index_bits;
    endfunction
  endclass

  // ftq pointer arithmetic
  function automatic ptr_t ptr_inc(ptr_t ptr);
    ptr_t next;
    if (ptr[PtrW-2:0] == FtqDepth - 1) begin
      next[PtrW-1]   = !ptr[PtrW-1];
      next[PtrW-2:0] = '0;
    end else begin
      next = ptr;
      next[PtrW-2:0] = ptr[PtrW-2:0] + 1'b1;
    end
    return next;
  endfunction

  function automatic bit ptr_younger(ptr_t a, ptr_t b);
    if (a[PtrW-1] != b[PtrW-1]) return a[PtrW-2:0] < b[PtrW-2:0];
    return a[PtrW-2:0] > b[PtrW-2:0];
  endfunction

  function automatic int ptr_distance(ptr_t from, ptr_t to);
    int from_linear = from[PtrW-1] * FtqDepth + from[PtrW-2:0];
    int to_linear = to[PtrW-1] * FtqDepth + to[PtrW-2:0];
    return (to_linear - from_linear + 2 * FtqDepth) % (2 * FtqDepth);
  endfunction

  function automatic string ptr_str(ptr_t ptr);
    return $sformatf("%0d.%0d", ptr[PtrW-1], ptr[PtrW-2:0]);
  endfunction

  // ---------------------------------------------------------------
  // global history

  class hf_hist;
    bit [HistLen-1:0] dirs;
    bit [  PathW-1:0] path;

    function void clear();
      dirs = '0;
      path = '0;
    endfunction

    function hf_hist copy();
      hf_hist other = new();
      other.dirs = dirs;
      other.path = path;
      return other;
    endfunction

    // bit 0 of bits goes in first, so it ends up older
    function void shift(bit [1:0] count, bit [1:0] bits, bit taken, bit pathbit);
      for (int i = 0; i < count && i < 2; i++) dirs = {dirs[HistLen-2:0], bits[i]};
      if (taken) path = {path[PathW-2:0], pathbit};
    endfunction

    function bit [TagMax-1:0] fold(int len, int width);
      bit [TagMax-1:0] result = '0;
      for (int k = 0; k < len; k++) if (dirs[k]) result[k%width] ^= 1'b1;
      return result;
    endfunction

    function bit same(hf_hist other);
      return dirs == other.dirs && path == other.path;
    endfunction
  endclass

  class hf_folds;
    bit [TageTables*TageRowW-1:0] idx;
    bit [TageTables*TagMax-1:0] tag1;
    bit [TageTables*TagMax-1:0] tag2;
    bit [PathW-1:0] path;
    bit [IttSize*8-1:0] it_idx;
    bit [IttSize*IttTagW-1:0] it_tag1;
    bit [IttSize*IttTagW-1:0] it_tag2;
    hf_pred_build build;

    function new(hf_pred_build build = null);
      this.build = build != null ? build : hf_pred_build::native();
    endfunction

    function void compute(hf_hist hist);
      bit [TagMax-1:0] value;
      for (int i = 0; i < build.tage_tables; i++) begin
        value = hist.fold(build.hist_len[i], build.row_width);
        idx[TageRowW*i+:TageRowW] = value[TageRowW-1:0];
        tag1[TagMax*i+:TagMax] = hist.fold(build.hist_len[i], build.tag_width[i]);
        tag2[TagMax*i+:TagMax] = hist.fold(build.hist_len[i], build.tag_width[i] - 1);
      end
      for (int i = 0; i < build.ittage_tables; i++) begin
        value = hist.fold(ittage_hist_len(i), 8);
        it_idx[8*i+:8] = value[7:0];
        value = hist.fold(ittage_hist_len(i), IttTagW);
        it_tag1[IttTagW*i+:IttTagW] = value[IttTagW-1:0];
        value = hist.fold(ittage_hist_len(i), IttTagW - 1);
        it_tag2[IttTagW*i+:IttTagW] = value[IttTagW-1:0];
      end
      path = hist.path;
    endfunction
  endclass

  class hf_ghist_model;
    hf_hist spec;
    hf_hist commit;
    hf_hist ckpt[FtqDepth];
    // state written by spec_valid in each of the last three cycles, newest first
    hf_hist spec_pipe[3];

    function new();
      spec   = new();
      commit = new();
      foreach (ckpt[i]) ckpt[i] = null;
      reset();
    endfunction

    function void reset();
      spec.clear();
      commit.clear();
      foreach (spec_pipe[i]) spec_pipe[i] = null;
    endfunction

    // state the outputs must show in the current cycle
    function hf_hist visible(bit ovr_valid, bit [1:0] ovr_cnt, bit [1:0] ovr_bits, bit ovr_taken,
                             bit ovr_pathbit);
      hf_hist state;
      if (!ovr_valid) return spec;
      if (spec_pipe[2] == null) return null;
      state = spec_pipe[2].copy();
      state.shift(ovr_cnt, ovr_bits, ovr_taken, ovr_pathbit);
      return state;
    endfunction

    function string step(bit spec_valid, ptr_t spec_ptr, bit [1:0] spec_cnt, bit [1:0] spec_bits,
                         bit spec_taken, bit spec_pathbit, bit ovr_valid, bit [1:0] ovr_cnt,
                         bit [1:0] ovr_bits, bit ovr_taken, bit ovr_pathbit, bit rec_valid,
                         bit [1:0] rec_src, ptr_t rec_ptr, bit [1:0] rec_cnt, bit [1:0] rec_bits,
                         bit rec_taken, bit rec_pathbit, bit cm_valid, bit [1:0] cm_cnt,
                         bit [1:0] cm_bits, bit cm_taken, bit cm_pathbit);
      string  problem = "";
      hf_hist restored;
      hf_hist written = null;

      if (rec_valid) begin
        // the commit copy is taken as it stood before this cycle's commit
        case (rec_src)
          `HF_GHIST_REC_CKPT: begin
            restored = new();
            if (ckpt[rec_ptr[PtrW-2:0]] == null) problem = "restore from an unwritten checkpoint";
            else restored = ckpt[rec_ptr[PtrW-2:0]].copy();
          end
          `HF_GHIST_REC_COMMIT: restored = commit.copy();
          default: begin
            restored = new();
            commit.clear();
          end
        endcase
        // a restart names no block, so its bit fields are ignored
        if (rec_src != `HF_GHIST_REC_CLEAR)
          restored.shift(rec_cnt, rec_bits, rec_taken, rec_pathbit);
        spec = restored;
      end else begin
        if (ovr_valid) begin
          restored = visible(ovr_valid, ovr_cnt, ovr_bits, ovr_taken, ovr_pathbit);
          if (restored == null) problem = "override without a block three cycles earlier";
          else spec = restored;
        end
        if (spec_valid) begin
          ckpt[spec_ptr[PtrW-2:0]] = spec.copy();
          written = spec.copy();
          spec.shift(spec_cnt, spec_bits, spec_taken, spec_pathbit);
        end
      end
      spec_pipe[2] = spec_pipe[1];
      spec_pipe[1] = spec_pipe[0];
      spec_pipe[0] = written;

      if (cm_valid) commit.shift(cm_cnt, cm_bits, cm_taken, cm_pathbit);
      return problem;
    endfunction
  endclass

  // ---------------------------------------------------------------
  // TAGE with bimodal

  class hf_tage_read;
    va_t pc;
    int unsigned rows[TageTables];
    bit [TagMax-1:0] tags[TageTables];
    int unsigned bim_row;
    bit [TagMax-1:0] rd_tag[TageTables][Slots];
    bit [2:0] rd_ctr[TageTables][Slots];
    bit [1:0] rd_u[TageTables][Slots];
    bit [1:0] rd_bim[Slots];
    int provider[Slots];
    int alternate[Slots];
    bit pred[Slots];
    bit alt_pred[Slots];
    bit new_provider[Slots];
    bit alt_used[Slots];
    // TAGE direction, the alternate's prediction for a new provider while use_alt is 8 or more
    bit [Slots-1:0] taken;
    bit [Slots-1:0] provided;
    // opaque metadata the design returned for this read
    bit [`HF_TAGE_META_W-1:0] meta;
    longint unsigned serial;
  endclass

  // a remembered row write of one table; table TageTables stands for the bimodal table
  class hf_tage_row_write;
    int unsigned row;
    bit [TagMax-1:0] tag[Slots];
    bit [2:0] ctr[Slots];
    bit [1:0] u[Slots];
    bit [1:0] bim[Slots];
  endclass

  class hf_tage_model;
    bit [TagMax-1:0] tag[TageTables][TageRows][Slots];
    bit [2:0] ctr[TageTables][TageRows][Slots];
    bit [1:0] u[TageTables][TageRows][Slots];
    bit [1:0] bim[BimRows][Slots];
    bit [3:0] use_alt;
    hf_tage_row_write recent[TageTables+1][$];
    int unsigned fail_count;
    bit decay_low_next;
    int unsigned decays;
    int unsigned allocations;
    int unsigned alloc_failures;
    longint unsigned serial;
    hf_pred_build build;
    int tables;

    // rule options for trace studies; the defaults are the specified predictor, which the RTL
    // and the bound monitors follow
    int alloc_rule;       // 0 lowest free table, 1 second free table every other time, 2 two tables
    bit alt_train;        // train the alternate too while the provider is new
    bit use_alt_by_table; // one use-alt counter a provider table
    bit path_in_index = 1;
    int alloc_throttle;   // 1 no allocation above a weak provider, 2 half of those skipped
    bit bim_shared;       // the slots of a bimodal row share one hysteresis bit
    bit [3:0] use_alt_table[TageTables];
    bit [15:0] alloc_lfsr;

    function new(hf_pred_build build = null);
      this.build = build != null ? build : hf_pred_build::native();
      if (!this.build.fits()) $fatal(1, "TAGE model of build %s in a smaller compile", this.build.name);
      tables = this.build.tage_tables;
      reset();
      decay_low_next = 0;
    endfunction

    function void reset();
      for (int i = 0; i < TageTables; i++)
      for (int r = 0; r < TageRows; r++)
      for (int k = 0; k < Slots; k++) begin
        tag[i][r][k] = '0;
        ctr[i][r][k] = 3'd3;
        u[i][r][k]   = 2'd0;
      end
      for (int r = 0; r < BimRows; r++) for (int k = 0; k < Slots; k++) bim[r][k] = 2'd1;
      fail_count = 0;
      decay_low_next = 0;
      use_alt = 4'd8;
      foreach (use_alt_table[i]) use_alt_table[i] = 4'd8;
      alloc_lfsr = 16'hace1;
      foreach (recent[i]) recent[i].delete();
    endfunction

    // the newest of the last eight writes of a row, or null
    function hf_tage_row_write remembered(int table_index, int unsigned row);
      for (int n = recent[table_index].size() - 1; n >= 0; n--)
      if (recent[table_index][n].row == row) return recent[table_index][n];
      return null;
    endfunction

    function void remember(int table_index, hf_tage_row_write w);
      recent[table_index].push_back(w);
      if (recent[table_index].size() > 8) void'(recent[table_index].pop_front());
    endfunction

    function void reset_plane();
      decay_low_next = 0;
    endfunction

    static function int unsigned row_of(
        va_t pc, int table_index, bit [TageTables*TageRowW-1:0] fold_idx, bit [PathW-1:0] phist,
        hf_pred_build build = null);
      bit [VaW-5:0] b;
      bit [PathW-1:0] p = phist;
      int width;
      int length;
      int keep;
      if (build == null) build = hf_pred_build::native();
      b = build.block(pc);
      width = build.row_width;
      length = build.hist_len[table_index];
      keep = length < PathW ? length : PathW;
      for (int j = keep; j < PathW; j++) p[j] = 1'b0;
      return ((b ^ (b >> width) ^ fold_idx[TageRowW*table_index+:TageRowW] ^ p ^ (p >> width))
              & ((1 << width) - 1));
    endfunction

    static function bit [TagMax-1:0] tag_of(va_t pc, int table_index,
                                            bit [TageTables*TagMax-1:0] fold_tag1,
                                            bit [TageTables*TagMax-1:0] fold_tag2,
                                            hf_pred_build build = null);
      bit [VaW-5:0] b;
      int width;
      bit [TagMax-1:0] mask;
      bit [TagMax:0] value;
      if (build == null) build = hf_pred_build::native();
      b = build.block(pc);
      width = build.tag_width[table_index];
      mask = (TagMax'(1) << width) - 1'b1;
      value = {1'b0, TagMax'(b)} ^ {1'b0, fold_tag1[TagMax*table_index+:TagMax]}
            ^ ({1'b0, fold_tag2[TagMax*table_index+:TagMax]} << 1);
      return value[TagMax-1:0] & mask;
    endfunction

    function hf_tage_read predict(va_t pc, bit [TageTables*TageRowW-1:0] fold_idx,
                                  bit [TageTables*TagMax-1:0] fold_tag1,
                                  bit [TageTables*TagMax-1:0] fold_tag2, bit [PathW-1:0] phist);
      hf_tage_read r = new();
      bit [VaW-5:0] b = build.block(pc);
      r.pc = pc;
      r.serial = serial++;
      r.bim_row = b[11:0];
      for (int i = 0; i < tables; i++) begin
        r.rows[i] = row_of(pc, i, fold_idx, path_in_index ? phist : '0, build);
        r.tags[i] = tag_of(pc, i, fold_tag1, fold_tag2, build);
        for (int k = 0; k < Slots; k++) begin
          r.rd_tag[i][k] = tag[i][r.rows[i]][k];
          r.rd_ctr[i][k] = ctr[i][r.rows[i]][k];
          r.rd_u[i][k]   = u[i][r.rows[i]][k];
        end
      end
      for (int k = 0; k < Slots; k++) begin
        r.rd_bim[k] = bim[r.bim_row][k];
        r.provider[k] = -1;
        r.alternate[k] = -1;
        for (int i = tables - 1; i >= 0; i--) begin
          if (r.rd_tag[i][k] == r.tags[i]) begin
            if (r.provider[k] < 0) r.provider[k] = i;
            else if (r.alternate[k] < 0) r.alternate[k] = i;
          end
        end
        r.alt_pred[k] = r.alternate[k] >= 0 ? r.rd_ctr[r.alternate[k]][k] >= 4 : r.rd_bim[k] >= 2;
        r.pred[k] = r.provider[k] >= 0 ? r.rd_ctr[r.provider[k]][k] >= 4 : r.rd_bim[k] >= 2;
        r.new_provider[k] = r.provider[k] >= 0 && r.rd_u[r.provider[k]][k] == 2'd0 &&
            (r.rd_ctr[r.provider[k]][k] == 3'd3 || r.rd_ctr[r.provider[k]][k] == 3'd4);
        r.alt_used[k] = r.new_provider[k] &&
            (use_alt_by_table ? use_alt_table[r.provider[k]] : use_alt) >= 4'd8;
        r.taken[k] = r.alt_used[k] ? r.alt_pred[k] : r.pred[k];
        r.provided[k] = r.provider[k] >= 0;
      end
      return r;
    endfunction

    static function bit [2:0] step_ctr(bit [2:0] value, bit up);
      if (up) return value == 3'd7 ? value : value + 1'b1;
      return value == 3'd0 ? value : value - 1'b1;
    endfunction

    static function bit [1:0] step2(bit [1:0] value, bit up);
      if (up) return value == 2'd3 ? value : value + 1'b1;
      return value == 2'd0 ? value : value - 1'b1;
    endfunction

    // returns 1 when the update triggered a decay
    function bit update(hf_tage_read r, bit [Slots-1:0] mask, bit [Slots-1:0] outcome);
      bit [TagMax-1:0] new_tag[TageTables][Slots];
      bit [2:0] new_ctr[TageTables][Slots];
      bit [1:0] new_u[TageTables][Slots];
      bit [1:0] new_bim[Slots];
      bit row_written[TageTables];
      bit bim_written = 0;
      bit decay = 0;

      // old values: the newest remembered write of the row, else the row read at prediction
      for (int i = 0; i < tables; i++) begin
        hf_tage_row_write w = remembered(i, r.rows[i]);
        row_written[i] = 0;
        for (int k = 0; k < Slots; k++) begin
          new_tag[i][k] = w != null ? w.tag[k] : r.rd_tag[i][k];
          new_ctr[i][k] = w != null ? w.ctr[k] : r.rd_ctr[i][k];
          new_u[i][k]   = w != null ? w.u[k] : r.rd_u[i][k];
        end
      end
      begin
        hf_tage_row_write w = remembered(TageTables, r.bim_row);
        for (int k = 0; k < Slots; k++) new_bim[k] = w != null ? w.bim[k] : r.rd_bim[k];
      end

      for (int k = 0; k < Slots; k++) begin
        int p = r.provider[k];
        int alloc_table = -1;
        bit taken = outcome[k];
        if (!mask[k]) continue;

        // provider or bimodal
        if (p >= 0) begin
          new_ctr[p][k] = step_ctr(new_ctr[p][k], taken);
          if (r.alt_pred[k] != r.pred[k]) new_u[p][k] = step2(new_u[p][k], r.pred[k] == taken);
          row_written[p] = 1;
        end else begin
          new_bim[k]  = step2(new_bim[k], taken);
          bim_written = 1;
          if (bim_shared) for (int j = 0; j < Slots; j++) new_bim[j][0] = new_bim[k][0];
        end

        // alternate of a new provider
        if (alt_train && r.new_provider[k]) begin
          if (r.alternate[k] >= 0) begin
            new_ctr[r.alternate[k]][k] = step_ctr(new_ctr[r.alternate[k]][k], taken);
            row_written[r.alternate[k]] = 1;
          end else begin
            new_bim[k] = step2(new_bim[k], taken);
            bim_written = 1;
          end
        end

        // alternate choice for new providers
        if (r.new_provider[k] && r.pred[k] != r.alt_pred[k]) begin
          if (use_alt_by_table) begin
            bit [3:0] v = use_alt_table[p];
            use_alt_table[p] = r.alt_pred[k] == taken ? (v == 4'd15 ? v : v + 1'b1) :
                (v == 4'd0 ? v : v - 1'b1);
          end else
          use_alt = r.alt_pred[k] == taken ? (use_alt == 4'd15 ? use_alt : use_alt + 1'b1) :
              (use_alt == 4'd0 ? use_alt : use_alt - 1'b1);
        end

        // allocation when the TAGE direction was wrong
        if (alloc_throttle != 0 && p >= 0 && (r.rd_ctr[p][k] == 3'd3 || r.rd_ctr[p][k] == 3'd4)) begin
          alloc_lfsr = {alloc_lfsr[14:0], alloc_lfsr[15] ^ alloc_lfsr[13] ^ alloc_lfsr[12] ^ alloc_lfsr[10]};
          if (alloc_throttle == 1 || alloc_lfsr[0]) continue;
        end
        if (r.taken[k] != taken && p != tables - 1) begin
          int second = -1;
          for (int i = p + 1; i < tables; i++) begin
            if (new_u[i][k] == 2'd0) begin
              if (alloc_table < 0) alloc_table = i;
              else if (second < 0) second = i;
            end
          end
          if (alloc_rule != 0) alloc_lfsr = {alloc_lfsr[14:0],
                                             alloc_lfsr[15] ^ alloc_lfsr[13] ^ alloc_lfsr[12] ^ alloc_lfsr[10]};
          if (alloc_rule == 1 && second >= 0 && alloc_lfsr[0]) begin
            alloc_table = second;
            second = -1;
          end
          if (alloc_table >= 0) begin
            new_tag[alloc_table][k] = r.tags[alloc_table];
            new_ctr[alloc_table][k] = taken ? 3'd4 : 3'd3;
            new_u[alloc_table][k] = 2'd0;
            row_written[alloc_table] = 1;
            if (alloc_rule == 2 && second >= 0) begin
              new_tag[second][k] = r.tags[second];
              new_ctr[second][k] = taken ? 3'd4 : 3'd3;
              new_u[second][k] = 2'd0;
              row_written[second] = 1;
            end
            if (fail_count > 0) fail_count--;
            allocations++;
          end else begin
            for (int i = p + 1; i < tables; i++) begin
              new_u[i][k] = step2(new_u[i][k], 1'b0);
              row_written[i] = 1;
            end
            alloc_failures++;
            fail_count++;
            if (fail_count >= FailMax) begin
              decay = 1;
              fail_count = 0;
            end
          end
        end
      end

      // rows are written whole and remembered
      for (int i = 0; i < tables; i++) begin
        hf_tage_row_write w;
        if (!row_written[i]) continue;
        w = new();
        w.row = r.rows[i];
        for (int k = 0; k < Slots; k++) begin
          tag[i][r.rows[i]][k] = new_tag[i][k];
          ctr[i][r.rows[i]][k] = new_ctr[i][k];
          u[i][r.rows[i]][k]   = new_u[i][k];
          w.tag[k] = new_tag[i][k];
          w.ctr[k] = new_ctr[i][k];
          w.u[k] = new_u[i][k];
        end
        remember(i, w);
      end
      if (bim_written) begin
        hf_tage_row_write w = new();
        w.row = r.bim_row;
        for (int k = 0; k < Slots; k++) begin
          bim[r.bim_row][k] = new_bim[k];
          w.bim[k] = new_bim[k];
        end
        remember(TageTables, w);
      end

      if (decay) apply_decay();
      return decay;
    endfunction

    function void apply_decay();
      for (int i = 0; i < TageTables; i++)
      for (int row = 0; row < TageRows; row++)
      for (int k = 0; k < Slots; k++) begin
        if (decay_low_next) u[i][row][k][0] = 1'b0;
        else u[i][row][k][1] = 1'b0;
      end
      for (int i = 0; i < TageTables; i++)
      foreach (recent[i][n])
      for (int k = 0; k < Slots; k++) begin
        if (decay_low_next) recent[i][n].u[k][0] = 1'b0;
        else recent[i][n].u[k][1] = 1'b0;
      end
      decay_low_next = !decay_low_next;
      decays++;
    endfunction
  endclass

  // ---------------------------------------------------------------
  // BTB

  class hf_btb_slot;
    bit valid;
    bit [3:0] off;
    bit [2:0] cfi;
    bit rvc;
    va_t target;
    bit target_known;
    bit tway_valid;
    bit [1:0] tway;
    bit tway_known;

    function hf_btb_slot copy();
      hf_btb_slot other = new();
      other.valid = valid;
      other.off = off;
      other.cfi = cfi;
      other.rvc = rvc;
      other.target = target;
      other.target_known = target_known;
      other.tway_valid = tway_valid;
      other.tway = tway;
      other.tway_known = tway_known;
      return other;
    endfunction
  endclass

  class hf_btb_entry;
    bit valid;
    bit [BtbTagW-1:0] tag;
    bit [3:0] start;
    hf_btb_slot slot[Slots];
    bit ft_way_valid;
    bit [1:0] ft_way;
    bit ft_known;
    bit cut;

    function new();
      foreach (slot[k]) slot[k] = new();
    endfunction

    function hf_btb_entry copy();
      hf_btb_entry other = new();
      other.valid = valid;
      other.tag   = tag;
      other.start = start;
      foreach (slot[k]) other.slot[k] = slot[k].copy();
      other.ft_way_valid = ft_way_valid;
      other.ft_way = ft_way;
      other.ft_known = ft_known;
      other.cut = cut;
      return other;
    endfunction
  endclass

  class hf_btb_read;
    va_t pc;
    bit hit;
    bit ambiguous;
    int way;
    bit [BtbWays-1:0] valid;
    hf_btb_entry entry;
    bit [`HF_BTB_META_W-1:0] meta;
  endclass

  class hf_btb_model;
    hf_btb_entry ways[BtbSets][BtbWays];
    int unsigned rr;

    function new();
      for (int s = 0; s < BtbSets; s++) for (int w = 0; w < BtbWays; w++) ways[s][w] = new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < BtbSets; s++) for (int w = 0; w < BtbWays; w++) ways[s][w].valid = 0;
      rr = 0;
    endfunction

    // entries belong to a block start, so the start parcel is folded into the set
    static function int unsigned set_of(va_t pc);
      if (WinOffW == 5) return pc[14:5] ^ {pc[4:1], 6'b0};
      return pc[13:4] ^ {pc[3:1], 7'b0};
    endfunction

    static function bit [BtbTagW-1:0] tag_of(va_t pc);
      if (WinOffW == 5) return pc[26:15] ^ pc[38:27];
      return pc[25:14] ^ pc[37:26];
    endfunction

    function hf_btb_read predict(va_t pc);
      hf_btb_read r = new();
      int s = set_of(pc);
      r.pc  = pc;
      r.way = -1;
      for (int w = 0; w < BtbWays; w++) begin
        r.valid[w] = ways[s][w].valid;
        if (ways[s][w].valid && ways[s][w].tag == tag_of(pc) && ways[s][w].start == pc[OffW:1]) begin
          if (r.way < 0) r.way = w;
          else r.ambiguous = 1;
        end
      end
      r.hit = r.way >= 0;
      if (r.hit) r.entry = ways[s][r.way].copy();
      else r.entry = new();
      return r;
    endfunction

    // fields whose value the model does not know are taken as unchanged, because the design
    // copies them from the entry it hit
    static function bit same_entry(hf_btb_entry a, hf_btb_entry b);
      if (a.valid != b.valid || a.tag != b.tag || a.start != b.start || a.cut != b.cut) return 0;
      if (a.ft_known && b.ft_known &&
          (a.ft_way_valid != b.ft_way_valid || (a.ft_way_valid && a.ft_way != b.ft_way)))
        return 0;
      for (int k = 0; k < Slots; k++) begin
        if (a.slot[k].valid != b.slot[k].valid) return 0;
        if (!a.slot[k].valid) continue;
        if (a.slot[k].off != b.slot[k].off || a.slot[k].cfi != b.slot[k].cfi ||
            a.slot[k].rvc != b.slot[k].rvc)
          return 0;
        if (a.slot[k].target_known && b.slot[k].target_known &&
            a.slot[k].target != b.slot[k].target)
          return 0;
        if (a.slot[k].tway_known && b.slot[k].tway_known &&
            (a.slot[k].tway_valid != b.slot[k].tway_valid ||
             (a.slot[k].tway_valid && a.slot[k].tway != b.slot[k].tway)))
          return 0;
      end
      return 1;
    endfunction

    // the entry training writes, or null when nothing is written
    static function hf_btb_entry form(hf_btb_read r, va_t pc, bit [3:0] block_end, bit taken, va_t target,
                               bit [Slots-1:0] pd_valid, bit [Slots*OffW-1:0] pd_off,
                               bit [Slots*3-1:0] pd_cfi, bit [Slots-1:0] pd_rvc,
                               bit [Slots*VaW-1:0] pd_target, bit next_way_valid,
                               bit [1:0] next_way, bit way_known = 1);
      hf_btb_slot list[$];
      hf_btb_entry entry = new();
      int start = parcel_of(pc);
      bit any_new = 0;

      // predecoded transfers of the block
      for (int k = 0; k < Slots; k++) begin
        hf_btb_slot slot;
        int last;
        if (!pd_valid[k] || pd_off[OffW*k+:OffW] < start || pd_off[OffW*k+:OffW] > block_end) continue;
        slot = new();
        slot.valid = 1;
        slot.off = pd_off[OffW*k+:OffW];
        slot.cfi = pd_cfi[3*k+:3];
        slot.rvc = pd_rvc[k];
        last = slot.off + (slot.rvc ? 0 : 1);
        // the indirect exit takes the block's final target, every other slot its predecoded one
        slot.target = (slot.cfi != `HF_CFI_BR && slot.cfi != `HF_CFI_JAL &&
                       slot.cfi != `HF_CFI_CALL && taken && last == block_end) ?
            target : pd_target[VaW*k+:VaW];
        slot.target_known = 1;
        // the target way stays with a slot of the same parcel and kind, and the exit takes
        // the next block's way when it is known
        slot.tway_valid = 0;
        slot.tway = 0;
        slot.tway_known = way_known;
        if (r.hit)
          for (int j = 0; j < Slots; j++)
          if (r.entry.slot[j].valid && r.entry.slot[j].off == slot.off &&
              r.entry.slot[j].cfi == slot.cfi) begin
            slot.tway_valid = r.entry.slot[j].tway_valid;
            slot.tway = r.entry.slot[j].tway;
          end
        if (taken && last == block_end && next_way_valid) begin
          slot.tway_valid = 1;
          slot.tway = next_way;
        end
        list.push_back(slot);
        any_new = 1;
      end
      if (!any_new) return null;

      // the block's own transfers first, then slots of the entry read that lie after its end
      if (r.hit)
        for (int k = 0; k < Slots; k++)
        if (r.entry.slot[k].valid && r.entry.slot[k].off > block_end)
          list.push_back(r.entry.slot[k].copy());
      while (list.size() > Slots) void'(list.pop_back());
      list.sort(x) with (x.off);

      entry.valid = 1;
      entry.tag   = tag_of(pc);
      entry.start = pc[OffW:1];

      // cut after slot 1 once an exit past it was taken, uncut by a block that runs to the
      // last parcel
      entry.cut = 0;
      if (list.size() == Slots) begin
        int slot1_end = list[1].off + (list[1].rvc ? 0 : 1);
        if (slot1_end < LastParcel && taken && block_end > slot1_end) entry.cut = 1;
        else if (!taken && block_end == LastParcel) entry.cut = 0;
        else
          entry.cut = r.hit && r.entry.cut && r.entry.slot[1].valid &&
              r.entry.slot[1].off == list[1].off && r.entry.slot[1].rvc == list[1].rvc;
      end
      for (int k = 0; k < Slots; k++) begin
        if (k < list.size()) entry.slot[k] = list[k];
        else begin
          entry.slot[k].valid = 0;
        end
      end
      // the fall-through way is kept unless a not-taken block knows the next way
      entry.ft_way_valid = r.hit && r.entry.ft_way_valid;
      entry.ft_way = r.hit ? r.entry.ft_way : 2'd0;
      entry.ft_known = way_known;
      if (!taken && next_way_valid) begin
        entry.ft_way_valid = 1;
        entry.ft_way = next_way;
      end

      // an entry equal to the one hit at prediction is not written
      if (r.hit && same_entry(entry, r.entry)) return null;
      return entry;
    endfunction

    // a not-taken block without transfers up to its end clears an entry that names one there
    static function bit clears(hf_btb_read r, bit [3:0] block_end, bit taken,
                               bit [Slots-1:0] pd_valid, bit [Slots*OffW-1:0] pd_off, int start);
      if (taken || !r.hit) return 0;
      for (int k = 0; k < Slots; k++)
      if (pd_valid[k] && pd_off[OffW*k+:OffW] >= start && pd_off[OffW*k+:OffW] <= block_end)
        return 0;
      for (int k = 0; k < Slots; k++)
      if (r.entry.slot[k].valid && r.entry.slot[k].off <= block_end) return 1;
      return 0;
    endfunction

    function void clear(hf_btb_read r);
      ways[set_of(r.pc)][r.way].valid = 0;
    endfunction

    function void write(hf_btb_read r, hf_btb_entry entry);
      int s = set_of(r.pc);
      int way;
      if (r.hit) way = r.way;
      else begin
        way = -1;
        for (int w = 0; w < BtbWays; w++)
        if (!r.valid[w]) begin
          way = w;
          break;
        end
        if (way < 0) way = rr;
        rr = (rr + 1) % BtbWays;
      end
      ways[s][way] = entry;
    endfunction

    function void update(hf_btb_read r, va_t pc, bit [3:0] block_end, bit taken, va_t target,
                         bit [Slots-1:0] pd_valid, bit [Slots*OffW-1:0] pd_off,
                         bit [Slots*3-1:0] pd_cfi, bit [Slots-1:0] pd_rvc,
                         bit [Slots*VaW-1:0] pd_target, bit next_way_valid, bit [1:0] next_way);
      hf_btb_entry entry = form(r, pc, block_end, taken, target, pd_valid, pd_off, pd_cfi, pd_rvc,
                                pd_target, next_way_valid, next_way);
      if (entry != null) write(r, entry);
      else if (clears(r, block_end, taken, pd_valid, pd_off, parcel_of(pc))) clear(r);
    endfunction
  endclass

  // ---------------------------------------------------------------
  // micro-BTB

  class hf_ubtb_entry;
    bit valid;
    bit [23:0] tag;
    bit [3:0] block_end;
    bit taken;
    va_t target;
    bit [2:0] cfi;
    bit [1:0] hcnt;
    bit [1:0] hbits;
    bit way_valid;
    bit [1:0] way;
    bit way_known;
    bit has_br;
    bit has_ind;
    bit has_ret;
  endclass

  class hf_ubtb_model;
    hf_ubtb_entry entries[UbtbEntries];
    int unsigned  rr;

    function new();
      foreach (entries[i]) entries[i] = new();
      reset();
    endfunction

    function void reset();
      foreach (entries[i]) entries[i].valid = 0;
      rr = 0;
    endfunction

    function int find(va_t pc);
      foreach (entries[i]) if (entries[i].valid && entries[i].tag == pc[24:1]) return i;
      return -1;
    endfunction

    function void write(va_t pc, bit [3:0] block_end, bit taken, va_t target, bit [2:0] cfi,
                        bit [1:0] hcnt, bit [1:0] hbits, bit way_valid, bit [1:0] way, bit has_br,
                        bit has_ind, bit has_ret);
      int index = find(pc);
      hf_ubtb_entry entry;
      if (index < 0) begin
        foreach (entries[i])
        if (!entries[i].valid) begin
          index = i;
          break;
        end
        if (index < 0) index = rr;
        rr = (rr + 1) % UbtbEntries;
      end
      entry = entries[index];
      entry.valid = 1;
      entry.tag = pc[24:1];
      entry.block_end = block_end;
      entry.taken = taken;
      entry.target = target;
      entry.cfi = cfi;
      entry.hcnt = hcnt;
      entry.hbits = hbits;
      entry.way_valid = way_valid;
      entry.way = way;
      entry.way_known = 1;
      entry.has_br = has_br;
      entry.has_ind = has_ind;
      entry.has_ret = has_ret;
    endfunction

    function void set_way(va_t pc, bit [1:0] way);
      int index = find(pc);
      if (index < 0) return;
      entries[index].way_valid = 1;
      entries[index].way = way;
    endfunction
  endclass

  // ---------------------------------------------------------------
  // return stack

  class hf_ras_op;
    ptr_t ptr;
    bit   push;
    bit   pop;
    va_t  addr;
  endclass

  class hf_ras_stack;
    va_t addr[RasDepth];
    bit known[RasDepth];
    int unsigned top;
    // live entries: an overflowing push loses the oldest, a pop of an empty stack stays at 0
    int unsigned depth;

    function void clear();
      foreach (known[i]) known[i] = 0;
      top   = 0;
      depth = 0;
    endfunction

    function hf_ras_stack copy();
      hf_ras_stack other = new();
      other.addr  = addr;
      other.known = known;
      other.top   = top;
      other.depth = depth;
      return other;
    endfunction

    function void apply(bit push, bit pop, va_t push_addr);
      if (push) begin
        top = (top + 1) % RasDepth;
        addr[top] = push_addr;
        known[top] = 1;
        if (depth < RasDepth) depth++;
      end else if (pop) begin
        top = (top + RasDepth - 1) % RasDepth;
        if (depth > 0) depth--;
      end
    endfunction
  endclass

  class hf_ras_model;
    hf_ras_stack committed;
    hf_ras_op pending[$];
    bit in_sync;

    function new();
      committed = new();
      reset();
    endfunction

    function void reset();
      committed.clear();
      pending.delete();
      in_sync = 1;
    endfunction

    function hf_ras_stack view();
      hf_ras_stack seen = committed.copy();
      foreach (pending[i]) seen.apply(pending[i].push, pending[i].pop, pending[i].addr);
      return seen;
    endfunction

    // top of the committed stack with every uncommitted op applied; an empty stack predicts
    // nothing here, because its return takes the target of its BTB slot
    function bit top(output va_t value);
      hf_ras_stack seen = view();
      value = seen.addr[seen.top];
      return seen.known[seen.top] && seen.depth > 0 && in_sync;
    endfunction

    function bit empty();
      hf_ras_stack seen = view();
      return seen.depth == 0 && in_sync;
    endfunction

    function int position(ptr_t ptr);
      foreach (pending[i]) if (pending[i].ptr == ptr) return i;
      return -1;
    endfunction

    function void predict_op(ptr_t ptr, bit push, bit pop, va_t push_addr);
      hf_ras_op op = new();
      int at = position(ptr);
      if (at >= 0) while (pending.size() > at) void'(pending.pop_back());
      op.ptr  = ptr;
      op.push = push;
      op.pop  = pop;
      op.addr = push_addr;
      pending.push_back(op);
    endfunction

    function void repair(ptr_t ptr, bit push, bit pop, va_t push_addr);
      int at = position(ptr);
      if (at < 0) begin
        pending.delete();
        return;
      end
      while (pending.size() > at + 1) void'(pending.pop_back());
      pending[at].push = push;
      pending[at].pop  = pop;
      pending[at].addr = push_addr;
    endfunction

    // returns 0 when no uncommitted op was known for the committed block
    function bit commit(bit push, bit pop, va_t push_addr);
      committed.apply(push, pop, push_addr);
      if (pending.size() == 0) return 0;
      void'(pending.pop_front());
      return 1;
    endfunction
  endclass

  `include "hf_sc_model.svh"
  `include "hf_loop_model.svh"
  `include "hf_ittage_model.svh"

  // ---------------------------------------------------------------
  // exit target at F2

  // the slot of a BTB read that ends at the block's end with the exit's kind, or -1
  function automatic int exit_slot(hf_btb_read r, int block_end, bit [2:0] cfi);
    if (r == null || !r.hit) return -1;
    for (int k = 0; k < Slots; k++)
    if (r.entry.slot[k].valid && r.entry.slot[k].cfi == cfi &&
        r.entry.slot[k].off + (r.entry.slot[k].rvc ? 0 : 1) == block_end)
      return k;
    return -1;
  endfunction

  // A return takes a live stack top. An indirect jump takes the ITTAGE target in a build with
  // ITTAGE, which is itself the slot target without a provider. Every other exit, and every
  // indirect jump of a build without ITTAGE, takes the slot target.
  function automatic va_t exit_target(hf_pred_build build, hf_btb_slot slot, bit ras_live,
                                      va_t ras_top, hf_ittage_read itt);
    if (slot.cfi == `HF_CFI_RET && ras_live) return ras_top;
    if ((slot.cfi == `HF_CFI_JALR || slot.cfi == `HF_CFI_ICALL) && build.ittage_tables > 0) begin
      if (itt == null) $fatal(1, "indirect exit of build %s without an ITTAGE read", build.name);
      return itt.target;
    end
    return slot.target;
  endfunction

  // ---------------------------------------------------------------
  // commit stream and training expectations

  class hf_commit_insn;
    va_t pc;
    bit rvc;
    bit [2:0] cfi;
    va_t target;
    va_t next_pc;
    bit self_taken;
  endclass

  class hf_commit_block;
    ptr_t ptr;
    hf_commit_insn insns[$];
    bit next_known;
    // the straddling transfer before this block, as a one-parcel transfer at the
    // parcel 0 of this block's window (counted only for a block that starts there)
    hf_commit_insn straddle;
  endclass

  function automatic bit is_straddler(hf_commit_insn insn);
    return parcel_of(insn.pc) == LastParcel && !insn.rvc && insn.cfi != `HF_CFI_NONE;
  endfunction

  // what training must see of a committed block, from its instructions alone
  class hf_block_outcome;
    va_t start;
    int start_parcel;
    int block_end;
    bit taken;
    bit [2:0] exit_cfi;
    int exit_parcel;
    va_t target;
    bit known;
    bit [Slots-1:0] pd_valid;
    bit [Slots*OffW-1:0] pd_off;
    bit [Slots*3-1:0] pd_cfi;
    bit [Slots-1:0] pd_rvc;
    bit [Slots*VaW-1:0] pd_target;

    function string str();
      return $sformatf("start %h end %0d taken %b exit %0d at %0d target %h", start, block_end,
                       taken, exit_cfi, exit_parcel, target);
    endfunction
  endclass

  class hf_pred_snapshot;
    ptr_t ptr;
    hf_btb_read btb;
    hf_tage_read tage;
    hf_ittage_read ittage;
  endclass

  class hf_ittage_expect;
    ptr_t ptr;
    hf_ittage_read read;
    hf_block_outcome block;
  endclass

  class hf_tage_expect;
    ptr_t ptr;
    hf_tage_read read;
    hf_block_outcome block;
    bit [Slots-1:0] mask;
    bit [Slots-1:0] outcome;
  endclass

  class hf_btb_expect;
    ptr_t ptr;
    hf_btb_read read;
    hf_block_outcome block;
    bit writes;
  endclass

  bit commit_stream_on;
  hf_commit_block commit_stream[$];

  // reads answered at F2, published by the table monitors with the time of their clock edge
  hf_tage_read tage_f2_read;
  realtime tage_f2_time;
  hf_btb_read btb_f2_read;
  realtime btb_f2_time;
  hf_ittage_read ittage_f2_read;
  realtime ittage_f2_time;
  hf_sc_read sc_f2_read;
  realtime sc_f2_time;

  // the TAGE update of the current edge as the commit stream has it, for the corrector and loop
  // monitors, which train on the same slots
  realtime tage_upd_time;
  bit [Slots-1:0] tage_upd_mask;
  bit [Slots-1:0] tage_upd_outcome;
  bit [Slots-1:0] tage_upd_pred;
  hf_ittage_expect ittage_expect[$];

  // return-stack operation of every committed block, in commit order
  class hf_ras_expect;
    ptr_t ptr;
    bit push;
    bit pop;
    va_t addr;
  endclass
  hf_ras_expect ras_expect[$];

  // returns predicted at F2 while the return stack held no live entry
  int unsigned ras_empty_pops;

  hf_tage_expect tage_expect[$];
  hf_btb_expect btb_expect[$];
  int unsigned trained_blocks;
  int unsigned untrained_blocks;
  int unsigned f2_without_btb;

  // usefulness decay, as the TAGE model trained from the commit stream sees it
  int unsigned tage_decays;
  int unsigned tage_decays_with_alloc;
  int unsigned tage_decays_after_alloc;
  int unsigned tage_allocations;
  int unsigned tage_alloc_failures;

  function automatic void train_error(string text);
    train_errors++;
    if (train_errors <= 20) $display("[%0t] ERROR training: %s", $time, text);
  endfunction

  function automatic int unsigned parcels_of(bit rvc);
    return rvc ? 1 : 2;
  endfunction

  function automatic hf_block_outcome block_outcome(hf_commit_block block, va_t start);
    hf_block_outcome o = new();
    hf_commit_insn last;
    hf_commit_insn insns[$];
    int count = 0;
    insns = block.insns;
    if (block.straddle != null && parcel_of(start) == 0 &&
        window_of(block.straddle.pc) == window_of(start))
      insns.push_front(block.straddle);
    o.start = start;
    o.start_parcel = parcel_of(start);
    o.pd_valid = '0;
    o.pd_off = '0;
    o.pd_cfi = '0;
    o.pd_rvc = '0;
    o.pd_target = '0;
    o.known = block.next_known && insns.size() > 0;
    if (insns.size() == 0) return o;
    last = insns[$];
    o.block_end = parcel_of(last.pc) + parcels_of(last.rvc) - 1;
    if (o.block_end > LastParcel) o.block_end = LastParcel;
    o.exit_cfi = last.cfi;
    o.exit_parcel = parcel_of(last.pc);
    o.taken = last.cfi != `HF_CFI_NONE &&
        (last.cfi != `HF_CFI_BR || last.next_pc != last.pc + 2 * parcels_of(last.rvc));
    if (last.cfi != `HF_CFI_NONE && last.cfi != `HF_CFI_BR &&
        last.next_pc == last.pc + 2 * parcels_of(last.rvc))
      o.taken = last.self_taken;
    o.target = last.next_pc;
    if (is_straddler(last)) begin
      o.taken = 0;
      o.exit_cfi = `HF_CFI_NONE;
      o.target = (window_of(last.pc) + 1'b1) << WinOffW;
    end

    // transfers that predecode reports and training keeps
    foreach (insns[i]) begin
      hf_commit_insn insn = insns[i];
      if (insn.cfi == `HF_CFI_NONE || count == Slots) continue;
      if (window_of(insn.pc) != window_of(start) || parcel_of(insn.pc) < o.start_parcel) continue;
      if (parcel_of(insn.pc) + parcels_of(insn.rvc) - 1 > LastParcel) continue;
      o.pd_valid[count] = 1'b1;
      o.pd_off[OffW*count+:OffW] = OffW'(parcel_of(insn.pc));
      o.pd_cfi[3*count+:3] = insn.cfi;
      o.pd_rvc[count] = insn.rvc;
      o.pd_target[VaW*count+:VaW] = insn.target;
      count++;
    end
    return o;
  endfunction

  // the slots a block's TAGE update trains and their outcomes
  function automatic void tage_training(hf_btb_read btb, hf_block_outcome o,
                                        output bit [Slots-1:0] mask,
                                        output bit [Slots-1:0] outcome);
    bit exit_reported = 0;
    mask = '0;
    outcome = '0;
    if (btb == null || !btb.hit) return;
    // training finds the exit's first parcel among the reported transfers only
    for (int j = 0; j < Slots; j++)
      if (o.pd_valid[j] && int'(o.pd_off[OffW*j+:OffW]) == o.exit_parcel) exit_reported = 1;
    for (int k = 0; k < Slots; k++) begin
      hf_btb_slot slot = btb.entry.slot[k];
      if (!slot.valid || slot.cfi != `HF_CFI_BR) continue;
      if (slot.off < o.start_parcel || slot.off > o.block_end) continue;
      mask[k] = 1'b1;
      outcome[k] = o.taken && o.exit_cfi == `HF_CFI_BR && exit_reported && slot.off == o.exit_parcel;
    end
  endfunction

endpackage
