`include "hf_defs.vh"

module tb_pred_trace;
  import hf_tlm_pkg::*;

  class transfer;
    int parcel;
    int last_parcel;
    bit [2:0] cfi;
    bit taken;
    bit [63:0] pc;
  endclass

  hf_pred_build build;
  hf_hist hist;
  hf_folds folds;
  hf_tage_model tage;
  hf_sc_model sc;
  hf_loop_model loop_pred;
  ptr_t ptr;

  bit [63:0] pcs[$];
  bit [31:0] insns[$];

  va_t start;
  bit open;
  transfer block[$];

  int unsigned branches;
  int unsigned mispredicts;
  int unsigned loop_used;
  int unsigned blocks;

  // gshare of hf_pred_build::gshare_index_bits() counters, indexed by pc[32:1] ^ history
  int unsigned gshare_bits;
  bit [1:0] gshare[];
  bit [31:0] gshare_history;
  int unsigned gshare_mispredicts;

  // rule options of the study (plusargs), all off by default
  int sc_tage_weight;
  bit sc_weak_only;
  bit loop_gate;
  int loop_gate_count;
  string options = "";

  function automatic bit [2:0] cfi_of(bit [31:0] insn);
    bit link_rd;
    bit link_rs1;
    if (insn[1:0] == 2'b11) begin
      link_rd = insn[11:7] == 5'd1 || insn[11:7] == 5'd5;
      link_rs1 = insn[19:15] == 5'd1 || insn[19:15] == 5'd5;
      case (insn[6:0])
        7'h63: return `HF_CFI_BR;
        7'h6f: return link_rd ? `HF_CFI_CALL : `HF_CFI_JAL;
        7'h67: begin
          if (link_rd) return `HF_CFI_ICALL;
          if (insn[11:7] == 5'd0 && link_rs1) return `HF_CFI_RET;
          return `HF_CFI_JALR;
        end
        default: return `HF_CFI_NONE;
      endcase
    end
    if (insn[1:0] == 2'b01 && insn[15:13] == 3'b101) return `HF_CFI_JAL;
    if (insn[1:0] == 2'b01 && insn[15:14] == 2'b11) return `HF_CFI_BR;
    if (insn[1:0] == 2'b10 && insn[15:13] == 3'b100 && insn[6:2] == 5'd0 && insn[11:7] != 5'd0) begin
      if (insn[12]) return `HF_CFI_ICALL;
      if (insn[11:7] == 5'd1 || insn[11:7] == 5'd5) return `HF_CFI_RET;
      return `HF_CFI_JALR;
    end
    return `HF_CFI_NONE;
  endfunction

  function automatic void gshare_branch(bit [63:0] pc, bit taken);
    bit [31:0] mask = (32'd1 << gshare_bits) - 1;
    int unsigned index = (pc[32:1] ^ gshare_history) & mask;
    if (gshare[index][1] != taken) gshare_mispredicts++;
    if (taken && gshare[index] != 2'd3) gshare[index]++;
    else if (!taken && gshare[index] != 2'd0) gshare[index]--;
    gshare_history = ((gshare_history << 1) | taken) & mask;
  endfunction

  // the counter behind the TAGE direction of a slot, centred on zero (-7 to 7)
  function automatic int tage_centred(hf_tage_read t, int k);
    int source = t.alt_used[k] ? t.alternate[k] : t.provider[k];
    if (source >= 0) return 2 * int'(t.rd_ctr[source][k]) - 7;
    return 2 * (2 * int'(t.rd_bim[k]) - 3);
  endfunction

  // Predict and train one block at once, with every branch of it known. The conditional
  // branches among its transfers are its history bits, in order.
  function automatic void close_block(bit taken_exit, int end_parcel);
    hf_tage_read t;
    hf_sc_read c;
    hf_loop_lookup l;
    va_t a = build.address(start);
    bit [OffW*Slots-1:0] offsets = '0;
    bit [Slots-1:0] mask = '0;
    bit [Slots-1:0] outcome = '0;
    bit [Slots-1:0] tage_sc = '0;
    bit [Slots-1:0] final_dir = '0;
    bit [1:0] count = 0;
    bit [1:0] bits = 0;
    bit wrong = 0;
    va_t last_parcel;

    foreach (block[k]) begin
      offsets[OffW*k+:OffW] = OffW'(block[k].parcel);
      if (block[k].cfi != `HF_CFI_BR) continue;
      mask[k] = 1'b1;
      outcome[k] = block[k].taken;
    end
    folds.compute(hist);
    t = tage.predict(a, folds.idx, folds.tag1, folds.tag2, folds.path);
    for (int k = 0; k < Slots; k++) begin
      int centred = tage_centred(t, k);
      sc.tage_bias[k][0] = sc_tage_weight * centred;
      sc.tage_bias[k][1] = sc_tage_weight * centred;
    end
    // one row per block, so the flag is that of the block's first conditional branch
    sc.tage_weak = 0;
    for (int k = Slots - 1; k >= 0; k--)
    if (mask[k]) sc.tage_weak = tage_centred(t, k) > -5 && tage_centred(t, k) < 5;
    c = sc.predict(a, folds.idx[(ScTables-1)*TageRowW-1:0]);
    l = loop_pred.lookup(start, offsets);
    for (int k = 0; k < Slots; k++) begin
      bit flip;
      bit override;
      if (!mask[k]) continue;
      flip = c.flip[t.taken[k]][k];
      if (sc_weak_only && (tage_centred(t, k) == 7 || tage_centred(t, k) == -7)) flip = 0;
      tage_sc[k] = t.taken[k] ^ flip;
      override = l.hit[k] && l.used[k] && (!loop_gate || loop_gate_count >= 0);
      if (loop_gate && l.hit[k] && l.used[k] && l.taken[k] != tage_sc[k]) begin
        if (l.taken[k] == outcome[k]) loop_gate_count = loop_gate_count < 63 ? loop_gate_count + 1 : 63;
        else loop_gate_count = loop_gate_count > -64 ? loop_gate_count - 1 : -64;
      end
      final_dir[k] = override ? l.taken[k] : tage_sc[k];
      if (override) loop_used++;
      branches++;
      if (final_dir[k] != outcome[k]) begin
        mispredicts++;
        wrong = 1;
      end
      bits[count] = outcome[k];
      count++;
    end

    // speculative loop step, repaired with the outcomes when a direction was wrong
    loop_pred.spec_step(l, ptr, mask, final_dir);
    loop_pred.end_cycle();
    if (wrong) loop_pred.repair(ptr, 0, count, bits);
    if (mask != 0) begin
      void'(tage.update(t, mask, outcome));
      sc.update(c, mask, outcome, t.taken);
      loop_pred.update(l, mask, outcome, tage_sc);
      loop_pred.end_cycle();
    end

    last_parcel = ((start >> WinOffW) << WinOffW) + 2 * end_parcel;
    hist.shift(count, bits, taken_exit, last_parcel[1] ^ last_parcel[5]);
    ptr = ptr_inc(ptr);
    blocks++;
    block.delete();
    open = 0;
  endfunction

  function automatic void add_transfer(int parcel, int last_parcel, bit [2:0] cfi, bit taken,
                                       bit [63:0] pc);
    transfer x = new();
    x.parcel = parcel;
    x.last_parcel = last_parcel;
    x.cfi = cfi;
    x.taken = taken;
    x.pc = pc;
    block.push_back(x);
    if (cfi == `HF_CFI_BR) gshare_branch(pc, taken);
  endfunction

  // Blocks end at a taken transfer, after their second transfer (a cut entry) and at the end of
  // the window. A 32-bit transfer in the last parcel is predicted by the block at parcel 0 of the
  // next window, as a one-parcel transfer there.
  task automatic run_trace();
    va_t next_start = pcs[0];
    open = 0;
    for (int i = 0; i + 1 < pcs.size(); i++) begin
      bit [63:0] pc = pcs[i];
      bit [31:0] insn = insns[i];
      bit rvc = insn[1:0] != 2'b11;
      int size = rvc ? 2 : 4;
      bit [2:0] cfi = cfi_of(insn);
      bit taken = cfi != `HF_CFI_NONE && pcs[i+1] != pc + size;
      int parcel = parcel_of(pc);
      int last = parcel + (rvc ? 0 : 1);
      va_t window_end = ((va_t'(pc) >> WinOffW) + 1) << WinOffW;

      if (!open) begin
        start = window_of(next_start) == window_of(pc) && next_start <= pc ? next_start : pc;
        open = 1;
      end
      if (last > LastParcel && cfi != `HF_CFI_NONE) begin
        close_block(0, LastParcel);
        start = window_end;
        open = 1;
        add_transfer(0, 0, cfi, taken, pc);
        if (taken) begin
          close_block(1, 0);
          next_start = pcs[i+1];
        end else next_start = window_end;
        continue;
      end
      if (cfi != `HF_CFI_NONE) add_transfer(parcel, last, cfi, taken, pc);
      if (taken) begin
        close_block(1, last);
        next_start = pcs[i+1];
      end else if (block.size() == Slots && last < LastParcel) begin
        close_block(0, last);
        next_start = pc + size;
      end else if (last >= LastParcel) begin
        close_block(0, LastParcel);
        next_start = window_end;
      end else if (pcs[i+1] != pc + size) begin
        // a trap or return from one, outside the block rules
        close_block(0, last);
        next_start = pcs[i+1];
      end
    end
    if (open) close_block(0, LastParcel);
  endtask

  task automatic read_options();
    int value;
    if ($value$plusargs("alloc_rule=%d", value)) begin
      tage.alloc_rule = value;
      options = {options, $sformatf(" alloc_rule=%0d", value)};
    end
    if ($value$plusargs("alloc_throttle=%d", value)) begin
      tage.alloc_throttle = value;
      options = {options, $sformatf(" alloc_throttle=%0d", value)};
    end
    if ($test$plusargs("alt_train")) begin
      tage.alt_train = 1;
      options = {options, " alt_train"};
    end
    if ($test$plusargs("use_alt_by_table")) begin
      tage.use_alt_by_table = 1;
      options = {options, " use_alt_by_table"};
    end
    if ($test$plusargs("no_path")) begin
      tage.path_in_index = 0;
      options = {options, " no_path"};
    end
    if ($value$plusargs("sc_tage_weight=%d", value)) begin
      sc_tage_weight = value;
      options = {options, $sformatf(" sc_tage_weight=%0d", value)};
    end
    if ($value$plusargs("sc_theta=%d", value)) begin
      sc.theta_init = value;
      sc.theta = value;
      options = {options, $sformatf(" sc_theta=%0d", value)};
    end
    if ($test$plusargs("sc_conf_in_bias")) begin
      sc.conf_in_bias = 1;
      options = {options, " sc_conf_in_bias"};
    end
    if ($test$plusargs("bim_shared")) begin
      tage.bim_shared = 1;
      options = {options, " bim_shared"};
    end
    if ($test$plusargs("sc_double_rows")) begin
      sc.double_rows = 1;
      options = {options, " sc_double_rows"};
    end
    if ($test$plusargs("sc_local")) begin
      sc.local_input = 1;
      options = {options, " sc_local"};
    end
    if ($test$plusargs("sc_weak_only")) begin
      sc_weak_only = 1;
      options = {options, " sc_weak_only"};
    end
    if ($value$plusargs("loop_conf=%d", value)) begin
      loop_pred.conf_max = value;
      options = {options, $sformatf(" loop_conf=%0d", value)};
    end
    if ($test$plusargs("loop_off")) begin
      loop_pred.never_used = 1;
      options = {options, " loop_off"};
    end
    if ($test$plusargs("loop_gate")) begin
      loop_gate = 1;
      loop_gate_count = -1;
      options = {options, " loop_gate"};
    end
    if (options != "") $display("TRACE options:%s", options);
  endtask

  initial begin
    string path;
    string name;
    int fd;
    bit [63:0] pc;
    bit [31:0] insn;

    build = hf_pred_build::from_plusargs();
    if (!$value$plusargs("trace=%s", path)) $fatal(1, "no +trace");
    if (!$value$plusargs("name=%s", name)) name = path;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%h %h\n", pc, insn) == 2) begin
      pcs.push_back(pc);
      insns.push_back(insn);
    end
    $fclose(fd);
    if (pcs.size() < 2) $fatal(1, "%s holds no trace", path);

    hist = new();
    hist.clear();
    folds = new(build);
    tage = new(build);
    sc = new(build);
    loop_pred = new();
    read_options();
    ptr = '0;
    gshare_bits = build.gshare_index_bits();
    gshare = new[1 << gshare_bits];
    foreach (gshare[i]) gshare[i] = 2'd1;
    gshare_history = 0;

    run_trace();
    if (branches == 0) $fatal(1, "%s: no conditional branch", name);
    $display("TRACE %s build %s: %0d instructions, %0d blocks, %0d conditional branches", name,
             build.name, pcs.size(), blocks, branches);
    $display("TRACE %s build %s: TAGE-SC-L %0d mispredicts (loop used %0d), gshare 2^%0d counters for %0d bits %0d mispredicts",
             name, build.name, mispredicts, loop_used, gshare_bits, build.storage_bits(),
             gshare_mispredicts);
    $display("RESULT %s %s %0d %0d %0d", name, build.name, branches, mispredicts, gshare_mispredicts);
    $finish;
  end

endmodule
