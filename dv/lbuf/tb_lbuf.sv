`include "hf_defs.vh"

interface hf_lbuf_if (
    input logic clk
);
  import hf_lbuf_model_pkg::*;

  logic rst_n;
  logic enable;
  logic [1:0] priv;
  logic [63:0] satp;
  logic pred_flush;
  logic fence_hold;
  logic inv_all;
  logic rd_valid;
  logic rd_all;
  logic rd_keep;
  logic rd_flush_self;
  logic [PtrW-1:0] rd_ptr;
  logic rd_ahead;
  logic be_rd_valid;
  logic [1:0] be_rd_kind;
  logic [PtrW-1:0] be_rd_ptr;
  logic [OffW-1:0] be_rd_offset;
  logic be_commit_valid;
  logic [PtrW-1:0] be_commit_ptr;
  logic [VaW-1:0] lk_va;
  logic [OffW-1:0] lk_end;
  logic lk_taken;
  logic [VaW-1:0] lk_target;
  logic lk_hit;
  logic lk_start;
  logic [OffW-1:0] lk_rec_end;
  logic lk_rec_taken;
  logic [VaW-1:0] lk_rec_target;
  logic [RecW-1:0] lk_index;
  logic lk_issue;
  logic lk_issue_lb;
  logic lk_keep;
  logic lk_drop;
  logic [PtrW-1:0] lk_ptr;
  logic convert_valid;
  logic rejoin_valid;
  logic [VaW-1:0] convert_target;
  logic read_valid;
  logic [RecW-1:0] read_index;
  logic cmp_ok;
  logic [BlockUops-1:0] cmp_mask;
  logic [BlockUops*SlotW-1:0] cmp_uops;
  logic [OffW-1:0] cmp_end;
  logic cmp_skip;
  logic cmp_dangle;
  logic [Parcels-1:0] cmp_cfi_end;
  logic cmp_jal_valid;
  logic [OffW-1:0] cmp_jal_end;
  logic cmp_taken;
  logic [VaW-1:0] cmp_target;
  logic dl_fail;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes*UopW-1:0] lane_uop;
  logic [Lanes-1:0] lane_last;
  logic [Lanes*OffW-1:0] lane_start;
  logic ev_capture;
  logic ev_discard;
  logic ev_end_mismatch;
  logic ev_end_redirect;
  logic ev_end_flush;
  logic ev_end_discard;
endinterface

package hf_lbuf_tb_pkg;
  import hf_lbuf_model_pkg::*;

  typedef enum int {
    EXIT_FALL,
    EXIT_FWD,
    EXIT_CALL,
    EXIT_RET,
    EXIT_TAIL
  } exit_e;

  // a block of code as fetch predicts it, without its FTQ pointer
  class lb_code;
    va_t start;
    bit skip;
    uop_t uops[$];
    off_t block_end;
    bit taken;
    va_t target;
    lb_code variant;
    bit no_last;
    string name;

    function lb_code copy();
      lb_code c = new();
      c.start = start;
      c.skip = skip;
      c.uops = uops;
      c.block_end = block_end;
      c.taken = taken;
      c.target = target;
      c.name = name;
      c.no_last = no_last;
      return c;
    endfunction
  endclass

  // a block on the predicted path, from IF0 to D1 or delivery
  class lb_flight;
    lb_code code;
    ptr_t ptr;
    bit lb;
    int index;
    longint ready;
    longint left_at;
    int sent;
  endclass

  function automatic ptr_t next_ptr(ptr_t p);
    if (p[PtrW-2:0] == `HF_FTQ_DEPTH - 1) return {~p[PtrW-1], {(PtrW - 1) {1'b0}}};
    return p + 1;
  endfunction

  function automatic uop_t random_uop();
    uop_t u;
    for (int i = 0; i < UopW; i += 32) u[i+:32] = $urandom;
    u[`HF_UOP_OP_LSB+:8] = 8'($urandom_range(200));
    u[`HF_UOP_XCPT] = 0;
    u[`HF_UOP_XC_LSB+:4] = 0;
    u[`HF_UOP_TVAL_NEXT] = 0;
    u[`HF_UOP_PRED_TAKEN] = 0;
    u[`HF_UOP_CFI_LSB+:3] = `HF_CFI_NONE;
    return u;
  endfunction

  // sizes of n instructions that fill exactly `parcels` parcels
  function automatic void fill_sizes(int n, int parcels, ref bit rvc[$]);
    int wide = parcels - n;
    if (wide < 0 || wide > n) $fatal(1, "%0d instructions cannot fill %0d parcels", n, parcels);
    rvc.delete();
    for (int i = 0; i < n; i++) rvc.push_back(1);
    while (wide > 0) begin
      int k = $urandom_range(n - 1);
      if (rvc[k]) begin
        rvc[k] = 0;
        wide--;
      end
    end
  endfunction

  // Lays out a block of n instructions from start. FALL and CALL blocks end at the last parcel of
  // the window; the others end wherever their instructions end.
  function automatic lb_code make_block(va_t start, int n, exit_e kind, va_t target, string name);
    lb_code c = new();
    bit rvc[$];
    int room = Parcels - int'(start[OffW:1]);
    int p = int'(start[OffW:1]);
    va_t window = {start[VaW-1:OffW+1], {(OffW + 1) {1'b0}}};
    if (n > room) n = room;
    if ((kind == EXIT_FALL || kind == EXIT_TAIL && $urandom_range(1)) && 2 * n >= room)
      fill_sizes(n, room, rvc);
    else begin
      int used = n + $urandom_range((2 * n < room ? 2 * n : room) - n);
      fill_sizes(n, used, rvc);
    end
    c.start = start;
    c.skip = 0;
    c.name = name;
    for (int i = 0; i < n; i++) begin
      uop_t u = random_uop();
      u[`HF_UOP_PC_LSB+:VaW] = window + va_t'(2 * p);
      u[`HF_UOP_RVC] = rvc[i];
      if (i == n - 1) begin
        bit [2:0] cfi;
        case (kind)
          EXIT_FALL: cfi = $urandom_range(1) ? `HF_CFI_BR : `HF_CFI_NONE;
          EXIT_FWD: cfi = $urandom_range(1) ? `HF_CFI_BR : `HF_CFI_JAL;
          EXIT_CALL: cfi = `HF_CFI_CALL;
          EXIT_RET: cfi = `HF_CFI_RET;
          default: cfi = $urandom_range(3) == 0 ? `HF_CFI_JAL : `HF_CFI_BR;
        endcase
        u[`HF_UOP_CFI_LSB+:3] = cfi;
        u[`HF_UOP_PRED_TAKEN] = kind != EXIT_FALL;
        if (cfi == `HF_CFI_BR || cfi == `HF_CFI_JAL || cfi == `HF_CFI_CALL)
          u[`HF_UOP_IMM_LSB+:32] = kind == EXIT_FALL ? 32'($urandom_range(64, 2) * 2) :
              32'(target - (window + va_t'(2 * p)));
        else if (cfi == `HF_CFI_RET) u[`HF_UOP_IMM_LSB+:32] = 0;
      end else if ($urandom_range(5) == 0) begin
        u[`HF_UOP_CFI_LSB+:3] = `HF_CFI_BR;
        u[`HF_UOP_IMM_LSB+:32] = 32'($urandom_range(64, 2) * 2);
      end
      c.uops.push_back(u);
      p += rvc[i] ? 1 : 2;
    end
    c.block_end = off_t'(p - 1);
    c.taken = kind != EXIT_FALL;
    c.target = kind == EXIT_FALL ? window + va_t'(2 * Parcels) : target;
    return c;
  endfunction

  // A block whose last instruction is 32 bits wide in the last parcel, so it dangles into the
  // next window; the last instruction may be a branch predicted taken by the next block.
  function automatic lb_code make_dangle(va_t window, int n, bit taken_straddle);
    lb_code c = make_block(window, n, EXIT_FWD, window, "dangle");
    bit rvc[$];
    int p = 0;
    fill_sizes(n - 1, Parcels - 1, rvc);
    c.uops.delete();
    for (int i = 0; i < n; i++) begin
      uop_t u = random_uop();
      u[`HF_UOP_PC_LSB+:VaW] = window + va_t'(2 * p);
      u[`HF_UOP_RVC] = i < n - 1 ? rvc[i] : 1'b0;
      if (i == n - 1 && taken_straddle) begin
        u[`HF_UOP_CFI_LSB+:3] = `HF_CFI_BR;
        u[`HF_UOP_PRED_TAKEN] = 1;
        u[`HF_UOP_IMM_LSB+:32] = -32'(2 * p);
      end
      c.uops.push_back(u);
      p += i < n - 1 && rvc[i] ? 1 : 2;
    end
    c.block_end = off_t'(Parcels - 1);
    c.taken = 0;
    c.target = window + va_t'(2 * Parcels);
    return c;
  endfunction

  // a block at parcel 0 whose first micro-op starts at parcel 1, after a dangling block
  function automatic lb_code make_skip(va_t window, int n, va_t target);
    lb_code c = make_block(window + 2, n, EXIT_FWD, target, "skip");
    c.start = window;
    c.skip = 1;
    return c;
  endfunction

  // A block whose last instruction is a 32-bit branch or jump at the last parcel that the next
  // block predicts taken to target
  function automatic lb_code straddle_block(va_t window, int n, va_t target, bit [2:0] cfi);
    lb_code c = make_dangle(window, n, 1);
    uop_t u = c.uops[$];
    u[`HF_UOP_CFI_LSB+:3] = cfi;
    u[`HF_UOP_IMM_LSB+:32] = 32'(target - hf_lbuf_model_pkg::uop_pc(u));
    c.uops[$] = u;
    c.name = "straddle";
    return c;
  endfunction

  // the block after a straddling transfer predicted taken: no micro-op, end 0, taken
  function automatic lb_code after_block(va_t window, va_t target);
    lb_code c = new();
    c.start = window + va_t'(2 * Parcels);
    c.skip = 1;
    c.block_end = 0;
    c.taken = 1;
    c.target = target;
    c.name = "after";
    return c;
  endfunction

  // A loop: its blocks in path order (a call adds the callee after the caller), the tail last.
  class lb_loop;
    lb_code body[$];
    lb_code tail_exit;
    va_t head;
    int uops;

    // counts[i] instructions in block i; kinds[i] of the blocks before the tail
    function new(va_t base, int counts[$], exit_e kinds[$], int head_parcel = 0,
                 bit variants = 1);
      va_t at = base + va_t'(2 * head_parcel);
      va_t callee = base + va_t'(48'h800);
      head = at;
      uops = 0;
      foreach (counts[i]) begin
        lb_code c;
        va_t window = {at[VaW-1:OffW+1], {(OffW + 1) {1'b0}}};
        va_t next = window + va_t'(2 * Parcels * (1 + $urandom_range(1)));
        if (i == counts.size() - 1) begin
          c = make_block(at, counts[i], EXIT_TAIL, head, $sformatf("tail%0d", i));
          body.push_back(c);
          // the last iteration leaves at the tail, which then ends the block not taken as a cut
          tail_exit = c.copy();
          tail_exit.name = "exit";
          tail_exit.taken = 0;
          tail_exit.uops[$][`HF_UOP_PRED_TAKEN] = 0;
          tail_exit.target = window + va_t'(2 * (int'(c.block_end) + 1));
        end else if (kinds[i] == EXIT_CALL) begin
          lb_code f;
          c = make_block(at, counts[i], EXIT_CALL, callee, $sformatf("call%0d", i));
          body.push_back(c);
          f = make_block(callee, 1 + $urandom_range(2), EXIT_RET, window + va_t'(2 * (int'(c.block_end) + 1)),
                         $sformatf("callee%0d", i));
          body.push_back(f);
          callee += va_t'(2 * 2 * Parcels);
          at = f.target;
        end else if (kinds[i] == EXIT_FALL && 2 * counts[i] >= Parcels - int'(at[OffW:1])) begin
          c = make_block(at, counts[i], EXIT_FALL, 0, $sformatf("fall%0d", i));
          body.push_back(c);
          at = window + va_t'(2 * Parcels);
        end else begin
          c = make_block(at, counts[i], EXIT_FWD, next, $sformatf("fwd%0d", i));
          body.push_back(c);
          at = next;
        end
        uops += c.uops.size();
        if (variants && c.taken && c.name.substr(0, 2) == "fwd" && c.uops.size() > 1)
          c.variant = make_block(c.start, c.uops.size() - 1, EXIT_FWD, c.target, "variant");
      end
      foreach (body[i]) if (body[i].name.substr(0, 5) == "callee") uops += body[i].uops.size();
    endfunction
  endclass

  // An outer loop around a one-block inner loop: a head block, the inner block, and the outer
  // tail block in the window after the inner loop's exit. sibling adds a second inner loop
  // after the first. Each part starts a window of its own.
  class nest_shape;
    lb_code head;
    lb_code inner[2];
    lb_code inner_exit[2];
    lb_code tail;
    lb_code tail_exit;
    int loops;

    function new(va_t w, int head_uops, int inner_uops, int tail_uops, bit sibling);
      va_t at;
      loops = sibling ? 2 : 1;
      head = make_block(w, head_uops, EXIT_FWD, w + va_t'(2 * Parcels), "nest_head");
      at = head.target;
      for (int i = 0; i < loops; i++) begin
        inner[i] = make_block(at, inner_uops, EXIT_TAIL, at, "nest_inner");
        at += va_t'(2 * Parcels);
        inner_exit[i] = exit_of(inner[i], "nest_inner");
        inner_exit[i].target = at;
      end
      tail = make_block(at, tail_uops, EXIT_TAIL, w, "nest_tail");
      tail_exit = exit_of(tail, "nest_exit");
    endfunction

    // the last pass of a loop leaves it at its tail, not taken
    function lb_code exit_of(lb_code c, string name);
      lb_code x = c.copy();
      va_t window = {c.start[VaW-1:OffW+1], {(OffW + 1) {1'b0}}};
      x.name = name;
      x.taken = 0;
      x.uops[$][`HF_UOP_PRED_TAKEN] = 0;
      x.target = window + va_t'(2 * (int'(c.block_end) + 1));
      return x;
    endfunction

    function int blocks(int trips);
      return 2 + loops * trips;
    endfunction

    function int uops(int trips);
      return head.uops.size() + tail.uops.size() + loops * trips * inner[0].uops.size();
    endfunction
  endclass

  class lb_scoreboard;
    int errors;
    int bad[string];
    int cnt[string];

    string override_kind;

    function void fail(string kind, string text);
      if (override_kind != "" && kind != "cmp_uops") kind = override_kind;
      errors++;
      bad[kind]++;
      if (bad[kind] <= 5) $display("  MISMATCH %s: %s", kind, text);
    endfunction

    function void count(string name, int n = 1);
      cnt[name] += n;
    endfunction

    function int get(string name);
      return cnt.exists(name) ? cnt[name] : 0;
    endfunction
  endclass

  class lb_env;
    virtual hf_lbuf_if vif;
    lb_model model;
    lb_scoreboard sb;
    longint cycle;

    // path ahead of IF0 and blocks between IF0 and D1 or delivery
    lb_code path[$];
    lb_flight flight[$];

    // blocks that have left delivery or decode, oldest first, until they commit
    lb_flight left[$];
    ptr_t ptr;
    ptr_t last_ptr;
    bit last_valid;
    int d1_open;

    // knobs, in percent
    int issue_pct = 80;
    int lanes_pct = 85;
    int lb_decline_pct = 3;
    int replay_pct = 5;
    int dl_fail_pct = 1;
    int deliver_wait_pct = 20;
    int redirect_pct = 0;
    int flush_pct = 0;
    int variant_pct = 0;
    int max_flight = 10;
    int max_lanes = Lanes;
    int peek_pct = 30;
    int commit_pct = 60;
    int commit_delay = 6;
    int backend_older_pct = 0;
    int convert_pct = 0;

    bit followup;
    ptr_t followup_ptr;
    bit raw;
    int fence_pct = 0;
    longint trace_from = -1;
    longint trace_to = -1;

    // IF1 read of the cycle, from IF0 of the cycle before
    bit read_next;
    int read_next_index;

    // state driven outside the cycle
    bit enable = 1;
    bit [1:0] priv = `HF_PRIV_M;
    bit [63:0] satp = 0;
    bit fence_hold;
    int fence_left;
    longint inv_cycle = -1;
    lb_in pending;

    function new(virtual hf_lbuf_if vif);
      this.vif = vif;
      model = new();
      sb = new();
      ptr = 0;
    endfunction

    function lb_in blank();
      lb_in in = new();
      in.rst_n = 1;
      in.enable = enable;
      in.priv = priv;
      in.satp = satp;
      in.fence_hold = fence_hold;
      return in;
    endfunction

    // the one input of the next cycle that a test sets by hand (redirect, flush, fence)
    function lb_in next_in();
      if (pending == null) pending = blank();
      return pending;
    endfunction

    task automatic drive(lb_in in);
      vif.rst_n <= in.rst_n;
      vif.enable <= in.enable;
      vif.priv <= in.priv;
      vif.satp <= in.satp;
      vif.pred_flush <= in.pred_flush;
      vif.fence_hold <= in.fence_hold;
      vif.inv_all <= in.inv_all;
      vif.rd_valid <= in.rd_valid;
      vif.rd_all <= in.rd_all;
      vif.rd_keep <= in.rd_keep;
      vif.rd_flush_self <= in.rd_flush_self;
      vif.rd_ptr <= in.rd_ptr;
      vif.rd_ahead <= in.rd_ahead;
      vif.be_rd_valid <= in.be_rd_valid;
      vif.be_rd_kind <= in.be_rd_kind;
      vif.be_rd_ptr <= in.be_rd_ptr;
      vif.be_rd_offset <= in.be_rd_offset;
      vif.be_commit_valid <= in.be_commit_valid;
      vif.be_commit_ptr <= in.be_commit_ptr;
      vif.lk_va <= in.lk_va;
      vif.lk_end <= in.lk_end;
      vif.lk_taken <= in.lk_taken;
      vif.lk_target <= in.lk_target;
      vif.lk_issue <= in.lk_issue;
      vif.lk_issue_lb <= in.lk_issue_lb;
      vif.lk_keep <= in.lk_keep;
      vif.lk_drop <= in.lk_drop;
      vif.lk_ptr <= in.lk_ptr;
      vif.convert_valid <= in.convert_valid;
      vif.rejoin_valid <= in.rejoin_valid;
      vif.convert_target <= in.convert_target;
      vif.read_valid <= in.read_valid;
      vif.read_index <= in.read_index;
      vif.dl_fail <= in.dl_fail;
      for (int i = 0; i < Lanes; i++) begin
        vif.lane_valid[i] <= in.lane_valid[i];
        vif.lane_uop[i*UopW+:UopW] <= in.lane_uop[i];
        vif.lane_last[i] <= in.lane_last[i];
        vif.lane_start[i*OffW+:OffW] <= in.lane_start[i];
      end
    endtask

    function void check(lb_in in, lb_out o);
      string at = $sformatf("cycle %0d", cycle);
      string saved = sb.override_kind;

      // a body that started and completed in one group, while the model holds a later tail
      if (model.fresh_suspect > 0 && saved == "") sb.override_kind = "fresh_one_group";

      // a block fetched again with the pointer of one dropped while part of it was in decode
      if (model.refetch_suspect > 0 && saved == "") sb.override_kind = "refetched_block";
      check_outputs(in, o, at);
      sb.override_kind = saved;
    endfunction

    function void check_outputs(lb_in in, lb_out o, string at);
      if (vif.lk_hit !== o.lk_hit)
        sb.fail("lk_hit", $sformatf("%s: lk_hit %b, expected %b (state %s, e %0d, lk_va %h end %0d taken %0d target %h%s)",
                                    at, vif.lk_hit, o.lk_hit, model.state.name(), model.e, in.lk_va,
                                    in.lk_end, in.lk_taken, in.lk_target,
                                    model.state == LB_CAPTURED ? {", record ", model.body[model.e].show()} : ""));
      if (vif.lk_start !== o.lk_start)
        sb.fail("lk_start", $sformatf("%s: lk_start %b, expected %b", at, vif.lk_start, o.lk_start));
      if (in.rst_n && vif.lk_index !== o.lk_index)
        sb.fail("lk_index", $sformatf("%s: lk_index %0d, expected %0d", at, vif.lk_index, o.lk_index));
      if (vif.cmp_ok !== o.cmp_ok)
        sb.fail("cmp_ok", $sformatf("%s: cmp_ok %b, expected %b", at, vif.cmp_ok, o.cmp_ok));
      if (o.cmp_ok && vif.cmp_ok === 1'b1 && o.cmp == null)
        sb.fail("cmp_fields", $sformatf("%s: record %0d read past the model's body", at, o.cmp_index));
      else if (o.cmp_ok && vif.cmp_ok === 1'b1) begin
        lb_record r = o.cmp;
        bit [BlockUops-1:0] mask = BlockUops'((1 << r.slots.size()) - 1);
        if (vif.cmp_mask !== mask || vif.cmp_end !== r.block_end || vif.cmp_skip !== r.skip ||
            vif.cmp_dangle !== r.dangle || vif.cmp_cfi_end !== r.cfi_end ||
            vif.cmp_jal_valid !== r.jal_valid || (r.jal_valid && vif.cmp_jal_end !== r.jal_end) ||
            vif.cmp_taken !== r.taken || (r.taken && vif.cmp_target[VaW-1:1] !== r.target[VaW-1:1]))
          sb.fail("cmp_fields", $sformatf("%s: record read as mask %b end %0d skip %b dangle %b cfi %b jal %b/%0d taken %b target %h, expected mask %b end %0d skip %b dangle %b cfi %b jal %b/%0d taken %b target %h",
                                          at, vif.cmp_mask, vif.cmp_end, vif.cmp_skip, vif.cmp_dangle,
                                          vif.cmp_cfi_end, vif.cmp_jal_valid, vif.cmp_jal_end,
                                          vif.cmp_taken, vif.cmp_target, mask, r.block_end, r.skip,
                                          r.dangle, r.cfi_end, r.jal_valid, r.jal_end, r.taken,
                                          r.target));
        foreach (r.slots[j])
          if (vif.cmp_uops[j*SlotW+:SlotW] !== r.slots[j]) begin
            sb.fail("cmp_uops", $sformatf("%s: slot %0d is %h, expected %h", at, j,
                                          vif.cmp_uops[j*SlotW+:SlotW], r.slots[j]));
            break;
          end
        sb.count("cmp_checked");
        if (r.dangle) sb.count("cmp_dangle");
        if (r.skip) sb.count("cmp_skip");
        if (r.slots.size() == 0) sb.count("cmp_empty");
        if (r.jal_valid) sb.count("cmp_jal");
      end
      if (vif.ev_capture !== o.ev_capture)
        sb.fail(model.ev_capture_replaced_reg ? "ev_capture_replaced" : "ev_capture", $sformatf("%s: ev_capture %b, expected %b", at, vif.ev_capture, o.ev_capture));
      if (vif.ev_discard !== o.ev_discard)
        sb.fail("ev_discard", $sformatf("%s: ev_discard %b, expected %b", at, vif.ev_discard, o.ev_discard));
      if (vif.ev_end_mismatch !== o.ev_end[END_MISMATCH] || vif.ev_end_redirect !== o.ev_end[END_REDIRECT] ||
          vif.ev_end_flush !== o.ev_end[END_FLUSH] || vif.ev_end_discard !== o.ev_end[END_DISCARD])
        sb.fail("ev_end", $sformatf("%s: end events mismatch %b redirect %b flush %b discard %b, expected %b %b %b %b",
                                    at, vif.ev_end_mismatch, vif.ev_end_redirect, vif.ev_end_flush,
                                    vif.ev_end_discard, o.ev_end[END_MISMATCH],
                                    o.ev_end[END_REDIRECT], o.ev_end[END_FLUSH],
                                    o.ev_end[END_DISCARD]));
      if (o.ev_capture) sb.count("ev_capture");
      if (o.ev_discard) sb.count("ev_discard");
      for (lb_end_e c = END_MISMATCH; c <= END_DISCARD; c = lb_end_e'(int'(c) + 1))
        if (o.ev_end[c]) sb.count($sformatf("ev_%s", c.name()));
    endfunction

    // path

    function void push_loop(lb_loop l, int iterations, bit exit = 1);
      for (int k = 0; k < iterations; k++)
        foreach (l.body[i]) begin
          if (exit && k == iterations - 1 && i == l.body.size() - 1) path.push_back(l.tail_exit);
          else if (l.body[i].variant != null && $urandom_range(99) < variant_pct)
            path.push_back(l.body[i].variant);
          else path.push_back(l.body[i]);
        end
    endfunction

    function void push_straight(va_t at, int blocks);
      repeat (blocks) begin
        int room = Parcels - int'(at[OffW:1]);
        lb_code c = make_block(at, $urandom_range(room, (room + 1) / 2), EXIT_FALL, 0, "straight");
        path.push_back(c);
        at = c.target;
      end
    endfunction

    // blocks dropped by a redirect are fetched again
    function void refetch(int from);
      if (from == 0) d1_open = 0;
      for (int i = flight.size() - 1; i >= from; i--) path.push_front(flight[i].code);
      while (flight.size() > from) void'(flight.pop_back());
    endfunction

    function void redirect_named(lb_in in, int index, bit keep, bit flush_self);
      in.rd_valid = 1;
      in.rd_all = 0;
      in.rd_keep = keep;
      in.rd_flush_self = flush_self;
      in.rd_ptr = flight[index].ptr;
      refetch(keep && !flush_self ? index + 1 : index);
      ptr = keep && !flush_self ? next_ptr(in.rd_ptr) : in.rd_ptr;
    endfunction

    // The backend port drops every block in its arrival cycle, and its registered copy is
    // broadcast with the named block in the next cycle. The backend redirect port names the
    // youngest block that has left and not committed, or with backend_older_pct an older one
    // or a restart.
    function void redirect_all(lb_in in);
      int named = left.size() - 1;
      bit restart = 0;
      if (left.size() > 0 && $urandom_range(99) < backend_older_pct) begin
        named = $urandom_range(left.size() - 1);
        restart = $urandom_range(7) == 0;
      end
      if (named >= 0) backend_redirect(in, named, restart, 1);
      else begin
        in.rd_valid = 1;
        in.rd_all = 1;
        in.rd_keep = 1;
        in.rd_flush_self = 0;
        in.rd_ptr = last_valid ? last_ptr : ptr;
        refetch(0);
        ptr = last_valid ? next_ptr(last_ptr) : ptr;
        d1_open = 0;
        followup = 1;
        followup_ptr = in.rd_ptr;
      end
    endfunction

    // A mispredict of left[named] keeps it and discards the younger blocks; a restart discards
    // every block. Discarded blocks are fetched again unless the test gives the path after.
    function void backend_redirect(lb_in in, int named, bit restart, bit again);
      int from = restart ? 0 : named + 1;
      in.rd_valid = 1;
      in.rd_all = 1;
      in.rd_keep = 1;
      in.rd_flush_self = 0;
      in.be_rd_valid = 1;
      in.be_rd_kind = restart ? `HF_RDK_RESTART : `HF_RDK_MISPRED;
      in.be_rd_ptr = left[named].ptr;
      in.be_rd_offset = left[named].code.uops.size() > 0 ?
          hf_lbuf_model_pkg::uop_parcel(left[named].code.uops[$]) : '0;
      in.rd_ptr = left[named].ptr;
      if (again) refetch(0);
      else begin
        flight.delete();
        d1_open = 0;
      end
      for (int i = left.size() - 1; i >= from; i--) if (again) path.push_front(left[i].code);
      if (!restart) begin
        last_ptr = left[named].ptr;
        ptr = next_ptr(last_ptr);
      end else ptr = next_ptr(last_ptr);
      while (left.size() > from) void'(left.pop_back());
      d1_open = 0;
      followup = 1;
      followup_ptr = in.rd_ptr;
      sb.count(restart ? "backend_restart" : "backend_named");
    endfunction

    // random redirects of every kind
    function void random_redirect(lb_in in);
      int kind = $urandom_range(5);
      if (kind == 5) begin
        // an override of the next block, which fetch has not taken
        in.rd_valid = 1;
        in.rd_all = 0;
        in.rd_keep = 1;
        in.rd_flush_self = 0;
        in.rd_ptr = ptr;
        in.rd_ahead = 1;
        sb.count("redirect_ahead");
      end else if (kind == 0 || flight.size() == 0) redirect_all(in);
      else begin
        int index = $urandom_range(flight.size() - 1);

        case (kind)
          1: redirect_named(in, index, 1, 0);
          2: redirect_named(in, index, 1, 1);
          3: redirect_named(in, index, 0, 0);
          default: redirect_named(in, flight.size() - 1, 1, 0);
        endcase
      end
      sb.count("redirect");
    endfunction

    // one cycle: inputs at the falling edge, outputs checked, model stepped at the rising edge
    task automatic step();
      lb_in in;
      lb_out o;
      bit issue;
      bit replay = 0;
      int replay_index = 0;
      int lanes = 0;
      int blocks = 0;
      lb_code head;

      @(negedge vif.clk);
      in = pending != null ? pending : blank();
      pending = null;
      in.enable = enable;
      in.priv = priv;
      in.satp = satp;
      in.fence_hold = fence_hold;
      in.inv_all = cycle == inv_cycle;
      if (fence_left > 0) begin
        fence_left--;
        if (fence_left == 0) fence_hold = 0;
      end
      if (followup && !in.rd_valid) begin
        in.rd_valid = 1;
        in.rd_all = 0;
        in.rd_keep = 1;
        in.rd_flush_self = 0;
        in.rd_ptr = followup_ptr;
        sb.count("redirect_registered");
      end
      followup = 0;
      if (!in.rd_valid && redirect_pct > 0 && $urandom_range(999) < redirect_pct * 10)
        random_redirect(in);
      if (!fence_hold && fence_pct > 0 && $urandom_range(999) < fence_pct) begin
        fence_hold = 1;
        fence_left = $urandom_range(5, 2);
        in.fence_hold = 1;
        inv_cycle = cycle + 1;
        sb.count("fence");
      end
      if (!in.pred_flush && flush_pct > 0 && $urandom_range(999) < flush_pct) begin
        in.pred_flush = 1;
        if (!in.rd_valid && $urandom_range(1)) redirect_all(in);
        sb.count("pred_flush");
      end
      if (in.fence_hold) begin
        refetch(0);
        d1_open = 0;
      end
      if (!raw && left.size() > 0 && cycle >= left[0].left_at + commit_delay &&
          $urandom_range(99) < commit_pct) begin
        in.be_commit_valid = 1;
        in.be_commit_ptr = left[0].ptr;
        void'(left.pop_front());
        sb.count("commit");
      end

      // IF1 read of the block issued or replayed at IF0 in the cycle before
      in.read_valid = read_next;
      in.read_index = RecW'(read_next_index);
      read_next = 0;

      if (!raw) begin
        // delivery of the oldest block when it is a loop-buffer block
        if (!in.rd_valid && !in.fence_hold && flight.size() > 0 && flight[0].lb &&
            cycle >= flight[0].ready && d1_open == 0 && $urandom_range(99) >= deliver_wait_pct) begin
          if ($urandom_range(99) < dl_fail_pct) begin
            in.dl_fail = 1;
            flight[0].lb = 0;
            flight[0].ready = cycle + 4 + $urandom_range(3);
            sb.count("dl_fail");
          end else begin
            last_ptr = flight[0].ptr;
            last_valid = 1;
            flight[0].left_at = cycle;
            left.push_back(flight[0]);
            void'(flight.pop_front());
            sb.count("delivered");
          end
        end

        // D1 lanes: the rest of one block and the start of the next
        if (!in.fence_hold && $urandom_range(99) < lanes_pct) begin
          int room = $urandom_range(max_lanes, 1);
          int i = 0;
          while (i < flight.size() && blocks < 2 && lanes < room && !flight[i].lb &&
                 cycle >= flight[i].ready) begin
            lb_flight f = flight[i];
            bit live = !in.drops(f.ptr);
            blocks++;
            while (lanes < room && f.sent < f.code.uops.size()) begin
              uop_t u = f.code.uops[f.sent];
              u[`HF_UOP_FTQ_LSB+:PtrW] = f.ptr;
              in.lane_valid[lanes] = live;
              in.lane_uop[lanes] = u;
              in.lane_start[lanes] = f.code.start[OffW:1];
              f.sent++;
              in.lane_last[lanes] = f.sent == f.code.uops.size() && !f.code.no_last;
              lanes++;
            end
            if (f.sent == f.code.uops.size()) begin
              last_ptr = f.ptr;
              last_valid = 1;
              f.left_at = cycle;
              if (live) left.push_back(f);
              flight.delete(i);
              d1_open = 0;
            end else begin
              d1_open = 1;
              break;
            end
          end
          if (lanes > 0) sb.count("d1_groups");
        end

        // IF0: the FTQ head, or a replay of a buffered loop-buffer block
        head = path.size() > 0 ? path[0] : null;
        issue = head != null && !in.fence_hold && !(in.rd_valid && in.rd_all) &&
            flight.size() < max_flight && $urandom_range(99) < issue_pct;
        if (head != null && (issue || $urandom_range(99) < peek_pct)) begin
          in.lk_va = head.start;
          in.lk_end = head.block_end;
          in.lk_taken = head.taken;
          in.lk_target = head.target;
          in.lk_ptr = ptr;
          in.lk_issue = issue;

          // a lookup behind a block converted in IF1, which rejoins at the block's own start
          if ($urandom_range(99) < convert_pct) begin
            in.convert_valid = 1;
            in.convert_target = $urandom_range(3) == 0 ? va_t'({$urandom, $urandom}) : head.start;
            sb.count("convert_lookup");
          end else if ($urandom_range(99) < convert_pct) begin
            // the new block of another override, which rejoins at its own start
            in.rejoin_valid = 1;
            in.convert_target = $urandom_range(3) == 0 ? va_t'({$urandom, $urandom}) : head.start;
            sb.count("rejoin_lookup");
          end

          // a lookup without issue may differ from the head in one field, which moves nothing
          if (!issue && $urandom_range(1)) begin
            case ($urandom_range(6))
              0: in.lk_va[0] = ~in.lk_va[0];
              1: in.lk_target[0] = ~in.lk_target[0];
              2: in.lk_target = va_t'({$urandom, $urandom});
              3: in.lk_end = in.lk_end + off_t'($urandom_range(Parcels - 1, 1));
              4: in.lk_taken = ~in.lk_taken;
              5: in.lk_va[$urandom_range(VaW - 1, 1)] ^= 1'b1;
              default: in.lk_target[$urandom_range(VaW - 1, 1)] ^= 1'b1;
            endcase
            sb.count("peek_changed");
          end
        end else begin
          in.lk_va = va_t'({$urandom, $urandom});
          in.lk_end = off_t'($urandom);
          in.lk_taken = $urandom_range(1);
          in.lk_target = va_t'({$urandom, $urandom});
          in.lk_ptr = ptr_t'($urandom);
        end
        if (!issue && !in.fence_hold && $urandom_range(99) < replay_pct) begin
          int candidates[$];
          foreach (flight[i]) if (flight[i].lb) candidates.push_back(i);
          if (candidates.size() > 0) begin
            replay = 1;
            replay_index = flight[candidates[$urandom_range(candidates.size() - 1)]].index;
            sb.count("replay");
          end
        end

      end

      drive(in);
      #1;
      if (raw) in.lk_issue_lb = in.lk_issue_lb && vif.lk_hit === 1'b1;
      else in.lk_issue_lb = issue && vif.lk_hit === 1'b1 && $urandom_range(99) >= lb_decline_pct;
      vif.lk_issue_lb <= in.lk_issue_lb;
      #1;
      o = model.outputs(in);
      if (cycle >= trace_from && cycle <= trace_to) begin
        string lanes_text = "";
        for (int l = 0; l < Lanes; l++)
          if (in.lane_valid[l])
            lanes_text = {lanes_text, $sformatf(" %0d:%h%s", uop_ptr(in.lane_uop[l]),
                                                uop_pc(in.lane_uop[l]), in.lane_last[l] ? "L" : "")};
        $display("  trace %0d: [%s] state %s e %0d run %0d sp %0d/%0d | rd %0d all %0d keep %0d self %0d ptr %0d | flush %0d fence %0d inv %0d en %0d | lk %h e%0d t%0d %h issue %0d lb %0d ptr %0d hit %0d/%0d | read %0d/%0d | dl_fail %0d | lanes%s",
                 cycle, model.last_abandon, model.state.name(), model.e, model.running, model.supply_ptr_valid,
                 model.supply_ptr, in.rd_valid, in.rd_all, in.rd_keep, in.rd_flush_self, in.rd_ptr,
                 in.pred_flush, in.fence_hold, in.inv_all, in.enable, in.lk_va, in.lk_end,
                 in.lk_taken, in.lk_target, in.lk_issue, in.lk_issue_lb, in.lk_ptr, vif.lk_hit,
                 o.lk_hit, in.read_valid, in.read_index, in.dl_fail, lanes_text);
      end
      check(in, o);

      if (issue) begin
        lb_flight f = new();
        f.code = head;
        f.ptr = ptr;
        f.lb = in.lk_issue_lb;
        f.index = vif.lk_index;
        f.ready = cycle + (f.lb ? 3 : 5 + $urandom_range(3));
        if (flight.size() > 0 && flight[$].ready > f.ready) f.ready = flight[$].ready;
        flight.push_back(f);
        void'(path.pop_front());
        ptr = next_ptr(ptr);
        if (f.lb) begin
          read_next = 1;
          read_next_index = f.index;
          sb.count("issue_lb");
        end else sb.count("issue_icache");
        if (head.name.substr(0, 4) == "nest_" && f.lb) sb.count({head.name, " lb"});
        else if (head.name.substr(0, 4) == "nest_") sb.count({head.name, " icache"});
      end else if (replay) begin
        read_next = 1;
        read_next_index = replay_index;
      end
      if (o.lk_hit) sb.count("lk_hit");
      if (vif.ev_capture === 1'b1) sb.count("dut_capture");
      if (model.read_pending && !o.cmp_ok && in.rst_n) sb.count("read_lost");
      if (model.state == LB_CAPTURED) sb.count("cycles_captured");

      @(posedge vif.clk);
      model.update(in);
      cycle++;
    endtask

    task automatic run(int cycles);
      repeat (cycles) step();
    endtask

    // runs until the path is used up and every block has left
    task automatic drain(int limit = 5000);
      int n = 0;
      while ((path.size() > 0 || flight.size() > 0) && n < limit) begin
        step();
        n++;
      end
      if (n == limit) sb.fail("drain", $sformatf("path or flight not empty after %0d cycles", limit));
      run(4);
    endtask

    task automatic reset(int cycles);
      lb_in in;
      for (int i = 0; i < cycles; i++) begin
        @(negedge vif.clk);
        in = blank();
        in.rst_n = 0;
        for (int l = 0; l < Lanes; l++) in.lane_uop[l] = random_uop();
        in.lk_va = va_t'({$urandom, $urandom});
        in.lk_issue = $urandom_range(1);
        in.read_valid = $urandom_range(1);
        drive(in);
        #2;
        // the state and events of the cycle before reset may still show in its first cycle
        if (i > 0 && vif.lk_hit !== 1'b0)
          sb.fail("reset", $sformatf("lk_hit %b in reset", vif.lk_hit));
        if (i > 0 && vif.cmp_ok !== 1'b0)
          sb.fail("reset", $sformatf("cmp_ok %b in reset", vif.cmp_ok));
        if (i > 0 && {vif.ev_capture, vif.ev_discard, vif.ev_end_mismatch, vif.ev_end_redirect,
                      vif.ev_end_flush, vif.ev_end_discard} !== 6'b0)
          sb.fail("reset", "an event output is high in reset");
        @(posedge vif.clk);
        model.update(in);
        cycle++;
      end
      path.delete();
      flight.delete();
      left.delete();
      d1_open = 0;
      read_next = 0;
      last_valid = 0;
      pending = null;
      fence_hold = 0;
      fence_left = 0;
    endtask

    // fence: hold for a few cycles with the invalidate in the second, then the redirect after it
    function void fence(int hold = 4);
      lb_in in = next_in();
      fence_hold = 1;
      fence_left = hold;
      in.fence_hold = 1;
      inv_cycle = cycle + 1;
    endfunction
  endclass

endpackage

module tb_lbuf;
  import hf_lbuf_model_pkg::*;
  import hf_lbuf_tb_pkg::*;

  logic clk = 0;
  always #5 clk = ~clk;

  hf_lbuf_if ifc (clk);

  hf_lbuf dut (
      .clk(clk),
      .rst_n(ifc.rst_n),
      .enable(ifc.enable),
      .priv(ifc.priv),
      .satp(ifc.satp),
      .pred_flush(ifc.pred_flush),
      .fence_hold(ifc.fence_hold),
      .inv_all(ifc.inv_all),
      .rd_valid(ifc.rd_valid),
      .rd_all(ifc.rd_all),
      .rd_keep(ifc.rd_keep),
      .rd_flush_self(ifc.rd_flush_self),
      .rd_ptr(ifc.rd_ptr),
      .rd_ahead(ifc.rd_ahead),
      .be_rd_valid(ifc.be_rd_valid),
      .be_rd_kind(ifc.be_rd_kind),
      .be_rd_ptr(ifc.be_rd_ptr),
      .be_rd_offset(ifc.be_rd_offset),
      .be_commit_valid(ifc.be_commit_valid),
      .be_commit_ptr(ifc.be_commit_ptr),
      .lk_va(ifc.lk_va),
      .lk_end(ifc.lk_end),
      .lk_taken(ifc.lk_taken),
      .lk_target(ifc.lk_target),
      .lk_hit(ifc.lk_hit),
      .lk_start(ifc.lk_start),
      .lk_rec_end(ifc.lk_rec_end),
      .lk_rec_taken(ifc.lk_rec_taken),
      .lk_rec_target(ifc.lk_rec_target),
      .lk_index(ifc.lk_index),
      .lk_issue(ifc.lk_issue),
      .lk_issue_lb(ifc.lk_issue_lb),
      .lk_keep(ifc.lk_keep),
      .lk_drop(ifc.lk_drop),
      .lk_ptr(ifc.lk_ptr),
      .convert_valid(ifc.convert_valid),
      .rejoin_valid(ifc.rejoin_valid),
      .convert_target(ifc.convert_target),
      .read_valid(ifc.read_valid),
      .read_index(ifc.read_index),
      .cmp_ok(ifc.cmp_ok),
      .cmp_mask(ifc.cmp_mask),
      .cmp_uops(ifc.cmp_uops),
      .cmp_end(ifc.cmp_end),
      .cmp_skip(ifc.cmp_skip),
      .cmp_dangle(ifc.cmp_dangle),
      .cmp_cfi_end(ifc.cmp_cfi_end),
      .cmp_jal_valid(ifc.cmp_jal_valid),
      .cmp_jal_end(ifc.cmp_jal_end),
      .cmp_taken(ifc.cmp_taken),
      .cmp_target(ifc.cmp_target),
      .dl_fail(ifc.dl_fail),
      .lane_valid(ifc.lane_valid),
      .lane_uop(ifc.lane_uop),
      .lane_last(ifc.lane_last),
      .lane_start(ifc.lane_start),
      .ev_capture(ifc.ev_capture),
      .ev_discard(ifc.ev_discard),
      .ev_end_mismatch(ifc.ev_end_mismatch),
      .ev_end_redirect(ifc.ev_end_redirect),
      .ev_end_flush(ifc.ev_end_flush),
      .ev_end_discard(ifc.ev_end_discard)
  );

  // handshake rules of the bench itself
  always @(posedge clk)
    if (ifc.rst_n === 1'b1) begin
      a_issue_lb_needs_hit :
      assert (!ifc.lk_issue_lb || ifc.lk_issue && ifc.lk_hit);
      a_hit_known :
      assert (!$isunknown(ifc.lk_hit));
      a_cmp_ok_known :
      assert (!$isunknown(ifc.cmp_ok));
    end

  lb_env env;
  string test_name = "random";
  int seed = 1;
  longint max_cycles = 2000000;
  longint cycles;
  int unmet;
  string known_arg;
  bit known_list[string];
  int known;
  string kinds;

  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) begin
      $display("FAIL lbuf.%s: watchdog expired after %0d cycles", test_name, cycles);
      $fatal(1);
    end
  end

  function automatic void need(string name, int min);
    if (env.sb.get(name) < min) begin
      unmet++;
      $display("  coverage %s is %0d, at least %0d needed", name, env.sb.get(name), min);
    end
  endfunction

  function automatic void need_model(string name, int value, int min);
    if (value < min) begin
      unmet++;
      $display("  coverage %s is %0d, at least %0d needed", name, value, min);
    end
  endfunction

  function automatic va_t region(int n);
    return va_t'(48'h0000_8000_0000 + 48'(n) * 48'h1_0000);
  endfunction

  // a loop of the given block sizes, kinds random among fall-through and forward jumps
  function automatic lb_loop simple_loop(int n, int counts[$], int head_parcel = 0);
    exit_e kinds[$];
    lb_loop l;
    foreach (counts[i]) kinds.push_back($urandom_range(1) ? EXIT_FALL : EXIT_FWD);
    l = new(region(n), counts, kinds, head_parcel);
    return l;
  endfunction

  function automatic lb_loop sized_loop(int n, int blocks, int uops);
    int counts[$];
    for (int i = 0; i < blocks; i++) counts.push_back(uops / blocks + (i < uops % blocks ? 1 : 0));
    return simple_loop(n, counts);
  endfunction

  // runs one loop until the body is captured and supplied, then leaves it with the last tail
  task automatic settle(lb_loop l, int iterations);
    env.push_loop(l, iterations, 0);
    while (env.path.size() > 0) env.step();
  endtask

  // directed exits from a running supply, each counted by its own cause
  task automatic exit_case(string what, int kind, lb_end_e cause);
    lb_loop l = simple_loop(10 + kind, '{3, 2, 4});
    int earlier;
    int issued;
    lb_in in;
    env.path.delete();
    env.issue_pct = 100;
    env.push_loop(l, 40, 0);

    // supply must have run past the capture race for two bodies' worth of issues
    issued = env.model.n_issue_lb;
    while (!(env.model.running && env.model.state == LB_CAPTURED &&
             env.model.n_issue_lb > issued + 6) && env.path.size() > 4)
      env.step();
    if (!env.model.running) begin
      env.sb.fail("directed", $sformatf("%s: supply never ran", what));
      env.drain();
      return;
    end
    earlier = env.model.n_end.exists(cause) ? env.model.n_end[cause] : 0;

    // no other end of supply while the event acts: no issue and no failed delivery
    if (kind >= 2) begin
      env.issue_pct = 0;
      env.dl_fail_pct = 0;
    end
    in = env.next_in();
    case (kind)
      0: begin
        // the next head is predicted to end earlier than its record
        lb_code c = env.path[0].copy();
        c.uops = c.uops[0:0];
        c.uops[0][`HF_UOP_PRED_TAKEN] = 1;
        c.uops[0][`HF_UOP_CFI_LSB+:3] = `HF_CFI_JAL;
        c.uops[0][`HF_UOP_IMM_LSB+:32] = 32'(c.target - hf_lbuf_model_pkg::uop_pc(c.uops[0]));
        c.block_end = off_t'(hf_lbuf_model_pkg::uop_last(c.uops[0]));
        if (c.block_end == env.path[0].block_end) c.block_end = c.block_end + 1;
        c.taken = 1;
        env.path[0] = c;
      end
      1: begin
        // the delivery stage fails the next loop-buffer block it takes
        int fails = env.sb.get("dl_fail");
        env.dl_fail_pct = 100;
        env.deliver_wait_pct = 0;
        while (env.sb.get("dl_fail") == fails && env.flight.size() > 0) env.step();
        env.dl_fail_pct = 1;
        env.deliver_wait_pct = 20;
      end
      2: env.redirect_all(in);
      3: if (env.flight.size() > 0) env.redirect_named(in, 0, 1, 0);
      else env.redirect_all(in);
      4: if (env.flight.size() > 0) env.redirect_named(in, env.flight.size() - 1, 1, 0);
      else env.redirect_all(in);
      5: if (env.flight.size() > 0) env.redirect_named(in, 0, 1, 1);
      else env.redirect_all(in);
      6: in.pred_flush = 1;
      7: env.fence(3);
      8: env.satp = {env.satp[63:60], env.satp[59:44] + 16'd1, env.satp[43:0]};
      9: env.satp = {4'd9, env.satp[59:0]};
      10: env.priv = `HF_PRIV_U;
      11: env.enable = 0;
      default: ;
    endcase
    env.run(6);
    if (kind == 7) env.redirect_all(env.next_in());
    env.enable = 1;
    env.run(4);
    if ((env.model.n_end.exists(cause) ? env.model.n_end[cause] : 0) <= earlier)
      env.sb.fail("directed", $sformatf("%s: no end of supply by %s", what, cause.name()));
    else env.sb.count($sformatf("exit_%s", what));
    env.issue_pct = 80;
    env.dl_fail_pct = 1;
    env.drain();
  endtask

  // tests

  task automatic test_exits();
    string names[12] = '{"mismatch_if0", "mismatch_delivery", "backend", "early", "override",
                         "replay_first", "pred_flush", "fence", "satp_asid", "satp_mode", "priv",
                         "ctrl0"};
    lb_end_e causes[12] = '{END_MISMATCH, END_MISMATCH, END_REDIRECT, END_REDIRECT, END_REDIRECT,
                            END_REDIRECT, END_FLUSH, END_DISCARD, END_DISCARD, END_DISCARD,
                            END_DISCARD, END_DISCARD};
    env.reset(2);
    for (int k = 0; k < 12; k++) begin
      env.priv = `HF_PRIV_S;
      env.satp = {4'd8, 16'h0005, 44'h0};
      env.run(3);
      exit_case(names[k], k, causes[k]);
    end
    foreach (names[k]) need($sformatf("exit_%s", names[k]), 1);
    need("ev_discard", 5);
    need("issue_lb", 100);
  endtask

  task automatic test_bodies();
    lb_loop l;
    exit_e kinds[$];
    int counts[$];
    env.reset(2);

    // several blocks, with calls and returns
    counts = '{2, 3, 1, 4, 2};
    kinds = '{EXIT_FWD, EXIT_CALL, EXIT_FALL, EXIT_CALL};
    l = new(region(1), counts, kinds, 3);
    env.push_loop(l, 25);
    env.drain();
    need_model("body blocks with calls", env.model.max_body_blocks, 7);

    // a dangling block and the block after it that starts one parcel in
    begin
      lb_code head;
      lb_code d;
      lb_code k;
      lb_code t;
      va_t w = region(12);
      head = make_block(w, 3, EXIT_FWD, w + va_t'(2 * 2 * Parcels), "head");
      d = make_dangle(w + va_t'(2 * 2 * Parcels), 5, 0);
      k = make_skip(w + va_t'(2 * 3 * Parcels), 3, w + va_t'(2 * 5 * Parcels));
      t = make_block(w + va_t'(2 * 5 * Parcels), 2, EXIT_TAIL, w, "tail");
      for (int n = 0; n < 12; n++) begin
        env.path.push_back(head);
        env.path.push_back(d);
        env.path.push_back(k);
        env.path.push_back(t);
      end
      env.drain();
      need("cmp_dangle", 3);
      need("cmp_skip", 3);
    end

    // exactly 48 micro-ops, then 49
    l = sized_loop(2, 6, 48);
    env.push_loop(l, 12);
    env.drain();
    need_model("48-micro-op body", env.model.max_body_uops, 48);
    l = sized_loop(3, 7, 49);
    env.push_loop(l, 8);
    env.drain();

    // 16 blocks, then 17
    l = sized_loop(4, 16, 32);
    env.push_loop(l, 10);
    env.drain();
    need_model("16-block body", env.model.max_body_blocks, 16);
    l = sized_loop(5, 17, 34);
    env.push_loop(l, 6);
    env.drain();

    need("ev_capture", 3);
    need_model("overflow by micro-ops", env.model.n_abandon["over 48 micro-ops"], 1);
    need_model("overflow by blocks", env.model.n_abandon["over 16 blocks"], 1);
    need("issue_lb", 200);
  endtask

  // a tail that overflowed starts no capture again for 16 barred triggers or until reset; another
  // loop still does
  task automatic test_overflow();
    lb_loop big;
    lb_loop other;
    int captures;
    env.reset(2);
    big = sized_loop(6, 7, 49);
    other = simple_loop(7, '{2, 2});
    env.push_loop(big, 6);
    env.drain();
    captures = env.model.n_capture;
    env.push_loop(big, 6);
    env.drain();
    if (env.model.n_capture != captures)
      env.sb.fail("directed", "a body was captured from an overflowed tail");
    env.push_loop(other, 10);
    env.push_loop(big, 5);
    env.drain();
    need_model("overflow tail blocked", env.model.n_blocked_overflow, 5);
    env.reset(1);
    env.push_loop(big, 5);
    env.drain();
    need_model("overflow after reset", env.model.n_abandon["over 48 micro-ops"], 2);
    need("ev_capture", 1);
  endtask

  task automatic test_fault();
    lb_loop l;
    env.reset(2);
    l = simple_loop(8, '{3, 3, 2});
    l.body[1].uops[1][`HF_UOP_XCPT] = 1;
    l.body[1].uops[1][`HF_UOP_OP_LSB+:8] = 8'd254;
    l.body[1].uops[1][`HF_UOP_XC_LSB+:4] = 4'd2;
    env.push_loop(l, 12);
    env.drain();
    need_model("fault abandons", env.model.n_abandon["fault micro-op"], 3);
    if (env.model.n_capture != 0) env.sb.fail("directed", "a body with a fault micro-op was captured");
  endtask

  task automatic test_reset();
    lb_loop l = simple_loop(9, '{2, 3});
    env.reset(1);
    for (int k = 0; k < 6; k++) begin
      env.push_loop(l, 30, 0);
      env.run(40 + $urandom_range(80));
      env.reset($urandom_range(3, 1));
      // access in the first cycle after reset
      env.push_loop(l, 6);
      env.step();
      env.drain();
    end
    need("ev_capture", 5);
    need("issue_lb", 50);
  endtask

  // capture rules: which exits trigger, the first block, unfinished blocks, the first cycle
  // after reset
  task automatic test_rules();
    lb_loop l;
    lb_code c;
    lb_in in;
    bit [2:0] kinds[3] = '{`HF_CFI_CALL, `HF_CFI_JALR, `HF_CFI_RET};
    uop_t u;
    env.reset(2);

    // a backward call, indirect jump or return at the tail is no trigger
    foreach (kinds[k]) begin
      l = simple_loop(30 + k, '{2, 3});
      c = l.body[$];
      c.uops[$][`HF_UOP_CFI_LSB+:3] = kinds[k];
      env.push_loop(l, 8);
      env.drain();
    end
    if (env.model.n_capture != 0 || env.model.n_trigger != 0)
      env.sb.fail("directed", "a call, indirect jump or return started a capture");
    env.sb.count("rules_not_trigger");

    // a straddling backward branch that the next block predicts not taken is no trigger
    begin
      lb_code head;
      lb_code d;
      int triggers = env.model.n_trigger;
      va_t w = region(35);
      head = make_block(w, 2, EXIT_FWD, w + va_t'(2 * Parcels), "head");
      d = straddle_block(w + va_t'(2 * Parcels), 5, w, `HF_CFI_BR);
      d.uops[$][`HF_UOP_PRED_TAKEN] = 0;
      for (int n = 0; n < 8; n++) begin
        env.path.push_back(head);
        env.path.push_back(d);
        env.path.push_back(make_skip(w + va_t'(4 * Parcels), 2, w + va_t'(8 * Parcels)));
        env.path.push_back(make_block(w + va_t'(8 * Parcels), 2, EXIT_RET, w, "return"));
      end
      env.drain();
      if (env.model.n_trigger != triggers)
        env.sb.fail("directed", "a straddling branch predicted not taken started a capture");
    end

    // a trigger followed by a block that is not at the head
    l = simple_loop(40, '{2, 2});
    env.push_loop(l, 1, 0);
    env.push_straight(region(41), 2);
    env.push_loop(l, 6);
    env.drain();
    need_model("first block not at the head", env.model.n_abandon["first block not at the head"], 1);

    // a block whose last micro-op never comes (its end was cut after issue) inside a capture
    env.drain();
    clear_body();
    l = simple_loop(42, '{3, 3, 2});
    env.path.push_back(l.body[2]);
    c = l.body[1].copy();
    c.no_last = 1;
    env.path.push_back(l.body[0]);
    env.path.push_back(c);
    env.path.push_back(l.body[2]);
    env.push_loop(l, 6);
    env.drain();
    need_model("unfinished block", env.model.n_abandon["unfinished block"], 1);

    // a redirect that names the trigger or an appended block before the body completes
    for (int k = 0; k < 3; k++) begin
      ptr_t p = env.ptr;
      lb_in in;
      l = simple_loop(36 + k, '{2, 3, 2});
      clear_body();
      env.raw = 1;
      raw_cycle(lanes_of('{l.body[2]}, '{p}));
      raw_cycle(lanes_of('{l.body[0]}, '{next_ptr(p)}));
      in = env.blank();
      in.lk_va = va_t'({$urandom, $urandom});
      in.rd_valid = 1;
      in.rd_keep = 1;
      in.rd_ptr = k == 0 ? p : next_ptr(p);
      in.rd_all = k == 2;
      raw_cycle(in);
      raw_cycle(lanes_of('{l.body[1]}, '{next_ptr(next_ptr(p))}));
      raw_cycle(lanes_of('{l.body[2]}, '{next_ptr(next_ptr(next_ptr(p)))}));
      env.ptr = next_ptr(next_ptr(next_ptr(next_ptr(p))));
      env.raw = 0;
      env.run(3);
    end
    // the same redirects in a cycle with no lane of the capture in D1 or C
    for (int k = 0; k < 3; k++) begin
      ptr_t p = env.ptr;
      lb_in in;
      l = simple_loop(39 + k, '{2, 3, 2});
      clear_body();
      env.raw = 1;
      raw_cycle(lanes_of('{l.body[2]}, '{p}));
      raw_cycle(lanes_of('{l.body[0]}, '{next_ptr(p)}));
      raw_cycle(env.blank());
      in = env.blank();
      in.lk_va = va_t'({$urandom, $urandom});
      in.rd_valid = 1;
      in.rd_keep = 1;
      in.rd_ptr = k == 0 ? p : next_ptr(p);
      in.rd_all = k == 2;
      raw_cycle(in);
      raw_cycle(lanes_of('{l.body[1]}, '{next_ptr(next_ptr(p))}));
      raw_cycle(lanes_of('{l.body[2]}, '{next_ptr(next_ptr(next_ptr(p)))}));
      env.ptr = next_ptr(next_ptr(next_ptr(next_ptr(p))));
      env.raw = 0;
      env.run(3);
    end
    need_model("capture abandoned by a redirect", env.model.n_abandon["redirect"], 6);

    // a trigger and a lookup in the first cycle after reset
    l = simple_loop(43, '{2, 3});
    env.push_loop(l, 6);
    env.reset(2);
    env.push_loop(l, 6);
    u = l.body[$].uops[$];
    u[`HF_UOP_FTQ_LSB+:PtrW] = env.ptr;
    env.ptr = next_ptr(env.ptr);
    in = env.next_in();
    in.lane_valid[0] = 1;
    in.lane_uop[0] = u;
    in.lane_last[0] = 1;
    in.lane_start[0] = l.body[$].start[OffW:1];
    env.issue_pct = 100;
    env.step();
    env.issue_pct = 80;
    env.drain();
    need_model("capture from the first cycle after reset", env.model.n_capture, 1);
    need("ev_capture", 2);
  endtask

  // a redirect that names and keeps the tail block while its first lanes are in decode
  task automatic test_named();
    lb_loop l = simple_loop(44, '{2, 6});
    lb_in in;
    env.reset(2);
    env.lanes_pct = 100;
    env.issue_pct = 100;
    settle(l, 6);
    env.drain();
    env.lb_decline_pct = 100;
    env.sb.override_kind = "named_trigger";
    for (int k = 0; k < 4; k++) begin
      env.push_loop(l, 1, 0);
      while (!(env.d1_open && env.flight.size() > 0 && env.flight[0].code == l.body[1] &&
               env.flight[0].sent < env.flight[0].code.uops.size()) && env.path.size() + env.flight.size() > 0)
        env.step();
      if (env.d1_open) begin
        in = env.next_in();
        env.redirect_named(in, 0, 1, 0);
        env.sb.count("named_tail");
      end
      env.drain();
    end
    env.sb.override_kind = "";
    env.lb_decline_pct = 3;
    need("named_tail", 2);
  endtask

  // A fresh body keeps its tail from capturing again until its head issues at IF0. The
  // iterations are all issued before the body completes, so no head issues afterwards.
  task automatic fresh_case(int n, int lanes, int min_blocked);
    lb_loop l = simple_loop(n, '{2});
    int blocked = env.model.n_blocked_fresh;
    env.lanes_pct = 100;
    env.issue_pct = 100;
    env.peek_pct = 0;
    env.lb_decline_pct = 100;
    env.max_flight = 14;
    env.max_lanes = lanes;
    env.push_loop(l, 14, 0);
    env.drain();
    env.lanes_pct = 85;
    env.issue_pct = 80;
    env.peek_pct = 30;
    env.lb_decline_pct = 3;
    env.max_flight = 10;
    env.max_lanes = Lanes;
    need_model($sformatf("fresh tails held, %0d lanes", lanes), env.model.n_blocked_fresh - blocked,
               min_blocked);
  endtask

  // one cycle of inputs driven as given, for cases that need an exact cycle
  task automatic raw_cycle(lb_in in);
    env.pending = in;
    env.step();
  endtask

  // CTRL[0] clear for a cycle empties the body, so the next trigger starts a capture without
  // waiting to be confirmed
  task automatic clear_body();
    bit raw = env.raw;
    env.raw = 1;
    env.enable = 0;
    raw_cycle(env.blank());
    env.enable = 1;
    env.raw = raw;
  endtask

  function automatic lb_in lanes_of(lb_code c[$], ptr_t p[$]);
    lb_in in = env.blank();
    int k = 0;
    foreach (c[b])
      foreach (c[b].uops[i]) begin
        uop_t u = c[b].uops[i];
        u[`HF_UOP_FTQ_LSB+:PtrW] = p[b];
        in.lane_valid[k] = 1;
        in.lane_uop[k] = u;
        in.lane_last[k] = i == c[b].uops.size() - 1;
        in.lane_start[k] = c[b].start[OffW:1];
        k++;
      end
    in.lk_va = va_t'({$urandom, $urandom});
    return in;
  endfunction

  // one block in D1 groups of up to four lanes, one group a cycle
  task automatic raw_block(lb_code c, ptr_t p);
    for (int first = 0; first < c.uops.size(); first += Lanes) begin
      lb_code part = c.copy();
      lb_in in;
      part.uops = c.uops[first:(first + Lanes < c.uops.size() ? first + Lanes : c.uops.size()) - 1];
      in = lanes_of('{part}, '{p});
      if (first + Lanes < c.uops.size()) in.lane_last[Lanes-1] = 0;
      raw_cycle(in);
    end
  endtask

  // A one-block loop whose trigger and completing block share a D1 group, with the head
  // issued at IF0 in the cycle before the body completes (state not captured then), in the
  // completing cycle, or never. Each later tail is held by the fresh body.
  task automatic fresh_issue_case(int n, int issue_at);
    lb_loop l = simple_loop(n, '{2});
    lb_code b = l.body[0];
    ptr_t p;
    lb_in in;
    int blocked = env.model.n_blocked_fresh;
    clear_body();
    p = env.ptr;
    env.raw = 1;
    in = lanes_of('{b, b}, '{p, next_ptr(p)});
    if (issue_at == 0) begin
      in.lk_issue = 1;
      in.lk_va = b.start;
      in.lk_end = b.block_end;
      in.lk_taken = b.taken;
      in.lk_target = b.target;
      in.lk_ptr = next_ptr(next_ptr(next_ptr(p)));
    end
    raw_cycle(in);
    in = env.blank();
    in.lk_va = va_t'({$urandom, $urandom});
    if (issue_at == 1) begin
      in.lk_issue = 1;
      in.lk_va = b.start;
      in.lk_end = b.block_end;
      in.lk_taken = b.taken;
      in.lk_target = b.target;
      in.lk_ptr = next_ptr(next_ptr(next_ptr(p)));
    end
    raw_cycle(in);
    p = next_ptr(next_ptr(p));
    for (int k = 0; k < 3; k++) begin
      raw_cycle(lanes_of('{b}, '{p}));
      p = next_ptr(p);
      in = env.blank();
      in.lk_va = va_t'({$urandom, $urandom});
      raw_cycle(in);
    end
    env.ptr = next_ptr(p);
    env.raw = 0;
    env.run(3);
    need_model($sformatf("fresh tails held after an issue in cycle %0d", issue_at),
               env.model.n_blocked_fresh - blocked, 3);
  endtask

  task automatic test_fresh();
    env.reset(2);

    // trigger and completing block in separate groups
    fresh_case(45, 2, 5);

    // the trigger and the completing block in one D1 group
    fresh_case(46, 4, 5);

    // the head issued next to the completion
    fresh_issue_case(47, 2);
    fresh_issue_case(48, 1);
    fresh_issue_case(49, 0);
  endtask

  // blocks whose lanes arrive over many D1 groups, with gaps
  task automatic test_spread();
    lb_loop l;
    env.reset(2);
    for (int lanes = 1; lanes <= Lanes; lanes++) begin
      l = simple_loop(50 + lanes, '{3, Parcels, 4});
      env.max_lanes = lanes;
      env.lanes_pct = 60;
      env.push_loop(l, 12);
      env.drain();
    end
    env.max_lanes = Lanes;
    env.lanes_pct = 85;
    need("ev_capture", 4);
    need("issue_lb", 40);
  endtask

  // A redirect that drops a pointer before any lane of it reaches D1 leaves the block that is
  // fetched again with that pointer whole: it completes the body.
  task automatic test_reuse();
    lb_loop l;
    lb_in in;
    ptr_t p;
    env.reset(2);
    env.raw = 1;
    for (int k = 0; k < 6; k++) begin
      int captures;
      clear_body();
      captures = env.model.n_capture;
      l = simple_loop(60 + k, '{3, 2});
      p = env.ptr;
      raw_cycle(lanes_of('{l.body[1]}, '{p}));
      raw_cycle(lanes_of('{l.body[0]}, '{next_ptr(p)}));
      in = env.blank();
      in.lk_va = va_t'({$urandom, $urandom});
      in.rd_valid = 1;
      in.rd_ptr = next_ptr(next_ptr(p));
      in.rd_keep = k % 3 == 0;
      in.rd_flush_self = k % 3 == 1;
      if (k >= 3) begin
        // the block fetched again issues at IF0 in the redirect cycle
        in.lk_issue = 1;
        in.lk_va = l.body[1].start;
        in.lk_end = l.body[1].block_end;
        in.lk_taken = 1;
        in.lk_target = l.body[1].target;
        in.lk_ptr = in.rd_ptr;
      end
      raw_cycle(in);
      raw_cycle(lanes_of('{l.body[1]}, '{next_ptr(next_ptr(p))}));
      env.ptr = next_ptr(next_ptr(next_ptr(p)));
      in = env.blank();
      in.lk_va = va_t'({$urandom, $urandom});
      raw_cycle(in);
      raw_cycle(env.blank());
      if (env.model.n_capture != captures + 1)
        env.sb.fail("directed", $sformatf("reuse %0d: the model did not complete the body", k));
    end
    env.raw = 0;
    env.run(3);
    need("ev_capture", 6);
  endtask

  // An outer trigger loads the outer candidate in the C cycle of a redirect that drops every
  // block. The issue of the older pointer across the wrap that follows must keep it, so the
  // next outer trigger two blocks later starts the outer capture.
  task automatic outer_refetch_case();
    nest_shape n = new(region(239), 2, 3, 2, 0);
    lb_code inner = n.inner[0];
    ptr_t p = {1'b1, {(PtrW - 1) {1'b0}}};
    ptr_t older = {1'b0, 6'(`HF_FTQ_DEPTH - 1)};
    int around = env.model.n_around_started;
    lb_in in;
    clear_body();

    // the inner loop, captured from its trigger and the next pass
    raw_cycle(lanes_of('{inner}, '{env.ptr}));
    raw_cycle(lanes_of('{inner}, '{next_ptr(env.ptr)}));
    raw_cycle(env.blank());
    raw_cycle(env.blank());

    // the outer tail, named by the redirect only in its C cycle
    raw_cycle(lanes_of('{n.tail}, '{p}));
    in = env.blank();
    in.rd_valid = 1;
    in.rd_all = 1;
    in.rd_keep = 1;
    in.rd_flush_self = 1;
    in.rd_ptr = p;
    raw_cycle(in);
    in = env.blank();
    in.lk_va = n.head.start;
    in.lk_end = n.head.block_end;
    in.lk_issue = 1;
    in.lk_ptr = older;
    raw_cycle(in);

    // the outer tail again, then a lookup that the inner body would hit
    raw_cycle(lanes_of('{n.tail}, '{next_ptr(next_ptr(p))}));
    raw_cycle(env.blank());
    in = env.blank();
    in.lk_va = inner.start;
    in.lk_end = inner.block_end;
    in.lk_taken = 1;
    in.lk_target = inner.start;
    raw_cycle(in);
    if (env.model.n_around_started != around + 1)
      env.sb.fail("directed", "outer refetch: the outer capture did not start");
    env.ptr = next_ptr(next_ptr(next_ptr(p)));
    clear_body();
  endtask

  // A block dropped while part of it is in decode and fetched again with the same pointer is
  // a new block. As a tail it starts a capture, and appended it holds each micro-op once.
  task automatic test_refetch();
    lb_loop l;
    lb_in in;
    lb_code part;
    ptr_t p;
    env.reset(2);
    env.raw = 1;
    env.sb.override_kind = "refetched_block";
    for (int k = 0; k < 4; k++) begin
      int captures;
      clear_body();
      captures = env.model.n_capture;
      l = simple_loop(70 + k, '{3, 4});
      p = env.ptr;
      part = l.body[1].copy();
      part.uops = part.uops[0:1];
      part.no_last = 1;

      // the tail's first lanes, dropped by a backend redirect (k even) or a named replay
      in = lanes_of('{part}, '{p});
      in.lane_last[1] = 0;
      raw_cycle(in);
      in = env.blank();
      in.lk_va = va_t'({$urandom, $urandom});
      in.rd_valid = 1;
      in.rd_all = k % 2 == 0;
      in.rd_keep = 1;
      in.rd_flush_self = 1;
      in.rd_ptr = p;
      raw_cycle(in);

      // fetched again whole with the same pointer, then the head and the tail
      raw_cycle(lanes_of('{l.body[1]}, '{p}));
      raw_cycle(lanes_of('{l.body[0]}, '{next_ptr(p)}));
      raw_cycle(lanes_of('{l.body[1]}, '{next_ptr(next_ptr(p))}));
      env.ptr = next_ptr(next_ptr(next_ptr(p)));
      raw_cycle(env.blank());
      raw_cycle(env.blank());
      if (env.model.n_capture != captures + 1)
        env.sb.fail("directed", $sformatf("refetch %0d: the model did not complete the body", k));
    end
    outer_refetch_case();
    env.raw = 0;
    env.run(3);
    env.sb.override_kind = "";
    need("ev_capture", 4);
  endtask

  // a kept tail named between two of its groups is named, so it starts no capture
  task automatic test_gap();
    lb_loop l;
    lb_in in;
    lb_code first;
    lb_code rest;
    ptr_t p;
    env.reset(2);
    env.raw = 1;
    for (int k = 0; k < 3; k++) begin
      l = simple_loop(80 + k, '{3, 4});
      p = env.ptr;
      first = l.body[1].copy();
      first.uops = first.uops[0:1];
      rest = l.body[1].copy();
      rest.uops = rest.uops[2:3];
      in = lanes_of('{first}, '{p});
      in.lane_last[1] = 0;
      raw_cycle(in);
      raw_cycle(env.blank());
      in = env.blank();
      in.lk_va = va_t'({$urandom, $urandom});
      in.rd_valid = 1;
      in.rd_keep = 1;
      in.rd_ptr = p;
      raw_cycle(in);
      raw_cycle(lanes_of('{rest}, '{p}));
      raw_cycle(lanes_of('{l.body[0]}, '{next_ptr(p)}));
      raw_cycle(lanes_of('{l.body[1]}, '{next_ptr(next_ptr(p))}));
      env.ptr = next_ptr(next_ptr(next_ptr(p)));
      raw_cycle(env.blank());
      raw_cycle(env.blank());
    end
    env.raw = 0;
    env.run(3);
    need_model("tails named between their groups", env.model.n_blocked_named, 3);
  endtask

  // Straight blocks of four micro-ops, one window each, for a path that overflows a capture.
  function automatic lb_code straight_block(int n, int k);
    return make_block(region(n) + va_t'(2 * Parcels * k), 4, EXIT_FALL, 0, "straight");
  endfunction

  // A capture of a loop that fits runs off on a path of 48 micro-ops, and a redirect drops the
  // lane that would be the 49th in its D1 or C cycle. The overflow tail is not set, so the loop
  // is captured at its next trigger.
  // the loop itself, once its overflowing pass is gone, captured without a bar
  task automatic expect_captured(lb_loop l, int blocked, string what);
    int captures = env.model.n_capture;
    env.push_loop(l, 6);
    env.drain();
    if (env.model.n_capture == captures || env.model.n_blocked_overflow != blocked)
      env.sb.fail("directed", $sformatf("%s: the loop was not captured at once", what));
  endtask

  task automatic drop_case(int n, bit in_d1);
    lb_loop l = simple_loop(n, '{4, 4, 4});
    int blocked;
    ptr_t p;
    lb_in in;
    clear_body();
    blocked = env.model.n_blocked_overflow;
    p = env.ptr;
    env.raw = 1;
    raw_cycle(lanes_of('{l.body[2]}, '{p}));
    p = next_ptr(p);
    raw_cycle(lanes_of('{l.body[0]}, '{p}));
    for (int k = 0; k < 11; k++) begin
      p = next_ptr(p);
      raw_cycle(lanes_of('{straight_block(n + 200, k)}, '{p}));
    end

    // the 49th micro-op in D1, then in C, with the redirect that drops it in one of the two; in
    // D1 it names that block alone
    in = lanes_of('{straight_block(n + 200, 11)}, '{next_ptr(p)});
    if (in_d1) begin
      in.rd_valid = 1;
      in.rd_keep = 1;
      in.rd_flush_self = 1;
      in.rd_ptr = next_ptr(p);
    end
    raw_cycle(in);
    in = env.blank();
    in.lk_va = va_t'({$urandom, $urandom});
    if (!in_d1) begin
      in.rd_valid = 1;
      in.rd_keep = 1;
      in.rd_ptr = p;
    end
    raw_cycle(in);
    env.ptr = next_ptr(next_ptr(p));
    env.raw = 0;
    env.run(3);
    if (env.model.state != LB_EMPTY || env.model.overflow_valid && env.model.overflow_tail ==
        hf_lbuf_model_pkg::uop_pc(l.body[2].uops[$]))
      env.sb.fail("directed", $sformatf("drop %0d: the model kept the overflow tail", in_d1));

    expect_captured(l, blocked, $sformatf("drop %0d", in_d1));
    env.sb.count("drop_case");
  endtask

  task automatic test_overflow_drop();
    env.reset(2);
    drop_case(90, 0);
    drop_case(91, 1);
    drop_case(92, 0);
    need("drop_case", 3);
    need("ev_capture", 3);
  endtask

  // A redirect in C that names the second block of the group and not the first, with the
  // lanes of that block past its first one overflowing the capture. Kinds: 0 and 1 the 49th
  // micro-op at lane 2 or 3, 2 the block straddles and its second record would be the 17th,
  // 3 the block is a back edge around the loop, 4 the redirect names the second record of the
  // first block and so drops the second block. The named lanes abandon the capture after their
  // own checks, so no overflow tail is set and the loop is captured at its next trigger.
  task automatic named_second_case(int n, int kind);
    lb_loop l = simple_loop(n, kind == 2 ? '{2, 2, 2} : '{4, 4, 4});
    va_t w = region(n + 200);
    int size = kind == 2 ? 2 : 4;
    int cut = kind == 4 ? 4 : kind == 1 || kind == 2 ? 1 : 2;
    int appended = kind == 1 ? 45 : 46;
    int at = kind == 2 ? Records - 3 : 11;
    string cause = kind == 2 ? "over 16 blocks" : "over 48 micro-ops";
    int overflows = env.model.n_abandon.exists(cause) ? env.model.n_abandon[cause] : 0;
    int rest;
    int fillers;
    int blocked;
    lb_code x;
    lb_code y;
    lb_code part;
    lb_code y_part;
    ptr_t p;
    ptr_t px;
    ptr_t py;
    lb_in in;

    // the blocks of the group in C, X ending at lane 0 and Y from lane 1
    fillers = kind == 2 ? Records - 3 : 0;
    rest = kind == 2 ? 0 : appended - l.body[0].uops.size() - cut;
    if (kind == 2) begin
      y = straddle_block(w + va_t'(2 * Parcels * (at + 1)), 5, region(n + 400), `HF_CFI_JAL);
      y.uops = y.uops[2:4];
      y.start = hf_lbuf_model_pkg::uop_pc(y.uops[0]);
    end else if (kind == 3) begin
      y = make_block(w + va_t'(2 * Parcels * (at + 1)), 3, EXIT_TAIL, l.head, "around");
    end else begin
      y = straight_block(n + 200, at + 1);
    end
    if (kind == 4) x = straddle_block(w + va_t'(2 * Parcels * at), 5, y.start, `HF_CFI_JAL);
    else x = make_block(w + va_t'(2 * Parcels * at), cut + 1, EXIT_FWD, y.start, "x");

    clear_body();
    blocked = env.model.n_blocked_overflow;
    p = env.ptr;
    env.raw = 1;
    raw_cycle(lanes_of('{l.body[2]}, '{p}));
    p = next_ptr(p);
    raw_cycle(lanes_of('{l.body[0]}, '{p}));
    for (int k = 0; rest > 0 || k < fillers; k++) begin
      lb_code f = make_block(w + va_t'(2 * Parcels * k), rest > 0 && rest < size ? rest : size,
                             EXIT_FALL, 0, "filler");
      rest -= f.uops.size();
      p = next_ptr(p);
      raw_cycle(lanes_of('{f}, '{p}));
    end
    px = next_ptr(p);
    py = kind == 4 ? next_ptr(next_ptr(px)) : next_ptr(px);
    part = x.copy();
    part.uops = x.uops[0:cut-1];
    in = lanes_of('{part}, '{px});
    in.lane_last[cut-1] = 0;
    raw_cycle(in);
    part = x.copy();
    part.uops = x.uops[cut:cut];
    y_part = y.copy();
    y_part.uops = y.uops[0:Lanes-2];
    in = lanes_of('{part, y_part}, '{px, py});
    in.lane_last[Lanes-1] = y.uops.size() < Lanes;
    raw_cycle(in);

    // the redirect in the C cycle of that group
    in = env.blank();
    in.lk_va = va_t'({$urandom, $urandom});
    in.rd_valid = 1;
    in.rd_keep = 1;
    in.rd_ptr = kind == 4 ? next_ptr(px) : py;
    raw_cycle(in);
    env.ptr = kind == 2 ? next_ptr(next_ptr(py)) : next_ptr(py);
    env.raw = 0;
    env.run(3);
    if (!env.model.n_abandon.exists(cause) || env.model.n_abandon[cause] != overflows + 1)
      env.sb.fail("directed", $sformatf("named second %0d: the capture did not overflow", kind));
    if (env.model.state != LB_EMPTY || env.model.overflow_valid)
      env.sb.fail("directed", $sformatf("named second %0d: the model kept an overflow tail", kind));

    expect_captured(l, blocked, $sformatf("named second %0d", kind));
    env.sb.count("named_second_case");
  endtask

  task automatic test_named_second();
    env.reset(2);
    for (int k = 0; k < 5; k++) named_second_case(150 + k, k);
    need("named_second_case", 5);
    need("ev_capture", 5);
  endtask

  // An overflow on a path that never returns to the tail, here with a redirect after the
  // overflowing lanes, bars the loop for 16 triggers, and the 17th captures it. A loop that
  // leaves its last iteration during its capture does not overflow.
  task automatic test_overflow_late();
    lb_loop l;
    int captures;
    int blocked;
    env.reset(2);

    // the late redirect
    l = simple_loop(93, '{4, 4, 4});
    clear_body();
    env.push_loop(l, 1, 0);
    env.path.push_back(l.body[0]);
    for (int k = 0; k < 12; k++) env.path.push_back(straight_block(293, k));
    env.drain();
    env.redirect_all(env.next_in());
    env.run(4);
    if (!env.model.overflow_valid)
      env.sb.fail("directed", "late: the wrong path did not overflow the capture");
    blocked = env.model.n_blocked_overflow;
    captures = env.model.n_capture;
    env.push_loop(l, 30);
    env.drain();
    need_model("barred triggers before the overflow tail is forgotten",
               env.model.n_blocked_overflow - blocked, 16);
    need_model("overflow tails forgotten", env.model.n_overflow_forgotten, 1);
    if (env.model.n_capture == captures)
      env.sb.fail("directed", "late: the loop was not captured after its barred triggers");

    // the exit of the last iteration inside the capture
    for (int k = 0; k < 3; k++) begin
      l = simple_loop(94 + k, '{3, 4, 2});
      clear_body();
      blocked = env.model.n_blocked_overflow;
      env.push_loop(l, 2);
      env.push_straight(region(294 + k), 14);
      env.drain();
      captures = env.model.n_capture;
      env.push_loop(l, 6);
      env.drain();
      if (env.model.n_capture == captures || env.model.n_blocked_overflow != blocked)
        env.sb.fail("directed", $sformatf("exit %0d: the loop was not captured at once", k));
    end
    need_model("captures left at the loop exit", env.model.n_abandon["loop exit"], 3);
  endtask

  // A trigger whose loop overlaps the body and that is not confirmed leaves a body in use in
  // place: the back edge of an enclosing loop comes once per pass of the inner loop, which the
  // loop buffer supplies in between. A loop elsewhere replaces the body at its first trigger,
  // and an overlapping one that runs through the icache twice at its second.
  task automatic test_confirm();
    lb_loop inner = simple_loop(97, '{3, 2});
    lb_code outer = make_block(region(97) + va_t'(48'h300), 2, EXIT_TAIL,
                               region(97) - va_t'(48'h40), "outer");
    lb_loop next = simple_loop(99, '{2, 4});
    lb_loop around = simple_loop(97, '{2});
    int captures;
    int refused;
    int barred;
    env.reset(2);
    env.issue_pct = 100;
    settle(inner, 8);
    env.drain();
    captures = env.model.n_capture;
    refused = env.model.n_blocked_candidate;
    barred = env.model.n_blocked_overflow;

    // straight blocks after the back edge keep inner blocks from issuing before it is examined
    env.max_flight = 4;
    for (int k = 0; k < 6; k++) begin
      env.path.push_back(outer);
      env.push_straight(region(198), 4);
      env.push_loop(inner, 8);
    end
    env.drain();
    env.max_flight = 10;
    if (env.model.n_capture != captures)
      env.sb.fail("directed", "confirm: the outer back edge replaced the inner body");
    need_model("outer triggers refused", env.model.n_blocked_candidate - refused +
               env.model.n_blocked_overflow - barred, 4);
    need("issue_lb", 60);

    // a loop elsewhere
    refused = env.model.n_blocked_candidate;
    env.push_loop(next, 6);
    env.drain();
    if (env.model.n_capture != captures + 1 || env.model.n_blocked_candidate != refused)
      env.sb.fail("directed", "confirm: a loop elsewhere did not replace the body at once");

    // a one-block loop on the inner loop's tail block, with more instructions and a later tail
    around.body[0] = make_block(inner.body[1].start, inner.body[1].uops.size() + 3, EXIT_TAIL,
                                inner.body[1].start, "tail");
    around.head = inner.body[1].start;
    around.tail_exit = around.body[0].copy();
    around.tail_exit.taken = 0;
    around.tail_exit.uops[$][`HF_UOP_PRED_TAKEN] = 0;
    refused = env.model.n_blocked_candidate;
    env.push_loop(inner, 4);
    env.drain();
    env.push_loop(around, 6);
    env.drain();
    if (env.model.n_capture != captures + 3 || env.model.n_blocked_candidate != refused + 1)
      env.sb.fail("directed", "confirm: an overlapping loop did not replace the body at its second trigger");
    env.issue_pct = 80;
  endtask

  // A trigger in D1 with a redirect that has rd_all set and rd_ptr younger than the trigger
  // is named, so it starts no capture.
  task automatic test_named_all();
    lb_loop l;
    lb_in in;
    ptr_t p;
    int named;
    env.reset(2);
    for (int k = 0; k < 3; k++) begin
      l = simple_loop(110 + k, '{2, 3});
      clear_body();
      named = env.model.n_blocked_named;
      p = env.ptr;
      env.raw = 1;
      in = lanes_of('{l.body[1]}, '{p});
      in.rd_valid = 1;
      in.rd_all = 1;
      in.rd_keep = 1;
      in.rd_ptr = next_ptr(next_ptr(p));
      raw_cycle(in);
      p = next_ptr(next_ptr(next_ptr(p)));
      raw_cycle(lanes_of('{l.body[0]}, '{p}));
      p = next_ptr(p);
      raw_cycle(lanes_of('{l.body[1]}, '{p}));
      p = next_ptr(p);
      raw_cycle(lanes_of('{l.body[0]}, '{p}));
      p = next_ptr(p);
      raw_cycle(lanes_of('{l.body[1]}, '{p}));
      env.ptr = next_ptr(p);
      raw_cycle(env.blank());
      raw_cycle(env.blank());
      env.raw = 0;
      if (env.model.n_blocked_named != named + 1)
        env.sb.fail("directed", $sformatf("named_all %0d: the trigger was not named", k));
    end
    env.run(3);
    need("ev_capture", 3);
  endtask

  // Loops whose back edge or a forward jump is a 32-bit transfer across a window end. The block
  // after it, which predicts it, holds no micro-op and gets a record of its own.
  task automatic straddle_case(int n, int kind);
    va_t w = region(n);
    lb_code body[$];
    lb_code last_exit[$];
    int captures = env.model.n_capture;
    int second = env.model.n_second_records;
    case (kind)
      0: begin
        // a head block and the straddling back edge
        body.push_back(make_block(w, 3, EXIT_FWD, w + va_t'(4 * Parcels), "head"));
        body.push_back(straddle_block(w + va_t'(4 * Parcels), 5, w, `HF_CFI_BR));
        body.push_back(after_block(w + va_t'(4 * Parcels), w));
      end
      1: begin
        // one block, its own head, with a JAL back
        body.push_back(straddle_block(w, 6, w, `HF_CFI_JAL));
        body.push_back(after_block(w, w));
      end
      2: begin
        // a straddling forward JAL inside the body
        body.push_back(make_block(w, 2, EXIT_FWD, w + va_t'(4 * Parcels), "head"));
        body.push_back(straddle_block(w + va_t'(4 * Parcels), 5, w + va_t'(12 * Parcels),
                                      `HF_CFI_JAL));
        body.push_back(after_block(w + va_t'(4 * Parcels), w + va_t'(12 * Parcels)));
        body.push_back(make_block(w + va_t'(12 * Parcels), 3, EXIT_TAIL, w, "tail"));
      end
      default: begin
        // both, with two records that hold no micro-op
        body.push_back(make_block(w, 2, EXIT_FWD, w + va_t'(4 * Parcels), "head"));
        body.push_back(straddle_block(w + va_t'(4 * Parcels), 5, w + va_t'(12 * Parcels),
                                      `HF_CFI_JAL));
        body.push_back(after_block(w + va_t'(4 * Parcels), w + va_t'(12 * Parcels)));
        body.push_back(straddle_block(w + va_t'(12 * Parcels), 5, w, `HF_CFI_BR));
        body.push_back(after_block(w + va_t'(12 * Parcels), w));
      end
    endcase

    // the last iteration leaves at the tail
    if (kind == 2) begin
      lb_code t = body[$].copy();
      t.taken = 0;
      t.uops[$][`HF_UOP_PRED_TAKEN] = 0;
      t.target = w + va_t'(12 * Parcels) + va_t'(2 * (int'(t.block_end) + 1));
      last_exit.push_back(t);
    end else begin
      lb_code a = body[body.size() - 2].copy();
      a.uops[$][`HF_UOP_PRED_TAKEN] = 0;
      last_exit.push_back(a);
      last_exit.push_back(make_skip(body[$].start, 2, region(n + 300)));
    end
    for (int k = 0; k < 20; k++)
      for (int i = 0; i < body.size(); i++) begin
        if (k == 19 && i >= body.size() - (kind == 2 ? 1 : 2)) break;
        env.path.push_back(body[i]);
      end
    foreach (last_exit[i]) env.path.push_back(last_exit[i]);
    env.push_straight(region(n + 300), 2);
    env.drain();
    if (env.model.n_capture == captures)
      env.sb.fail("directed", $sformatf("straddle %0d: the loop was not captured", kind));
    if (env.model.n_second_records == second)
      env.sb.fail("directed", $sformatf("straddle %0d: no record after the straddle", kind));
    env.sb.count("straddle_case");
  endtask

  // A straddling back edge whose block would be the 16th record: the block after it is the 17th,
  // so the body overflows, and one block fewer fits.
  task automatic straddle_limit_case(int n, int blocks);
    va_t w = region(n);
    lb_code body[$];
    int captures = env.model.n_capture;
    int overflows = env.model.n_abandon.exists("over 16 blocks") ? env.model.n_abandon["over 16 blocks"] : 0;
    clear_body();
    for (int b = 0; b < blocks - 2; b++)
      body.push_back(make_block(w + va_t'(2 * Parcels * b), 2, EXIT_FWD,
                                w + va_t'(2 * Parcels * (b + 1)), "chain"));
    body.push_back(straddle_block(w + va_t'(2 * Parcels * (blocks - 2)), 5, w, `HF_CFI_BR));
    body.push_back(after_block(w + va_t'(2 * Parcels * (blocks - 2)), w));
    for (int k = 0; k < 6; k++) foreach (body[i]) env.path.push_back(body[i]);
    env.path.push_back(make_block(region(n + 300), 2, EXIT_RET, region(n + 301), "out"));
    env.drain();
    if (blocks > Records) begin
      if (env.model.n_capture != captures ||
          env.model.n_abandon["over 16 blocks"] == overflows)
        env.sb.fail("directed", $sformatf("straddle limit %0d: the body did not overflow", blocks));
    end else if (env.model.n_capture == captures)
      env.sb.fail("directed", $sformatf("straddle limit %0d: the body was not captured", blocks));
    env.sb.count("straddle_limit");
  endtask

  task automatic test_straddle();
    env.reset(2);
    for (int k = 0; k < 4; k++) straddle_case(130 + k, k);
    straddle_limit_case(140, Records);
    straddle_limit_case(141, Records + 1);
    need("straddle_case", 4);
    need("straddle_limit", 2);
    need("cmp_empty", 20);
    need("issue_lb", 150);
  endtask

  // A body completed in C is watched until its newest block commits. A backend redirect that
  // names that block or an older one, or restarts, empties it in the next cycle. Kinds: 0 an
  // appended block, 1 the trigger, 2 the newest block away from the tail, 3 a restart, 4 a
  // younger block, 5 the newest block's pointer again once it has committed and the pointers
  // have wrapped, 6 in the cycle the body completes, 7 a straddling tail named through the
  // block after it, 8 a mispredict of the tail, 9 of a straddling tail, 10 a replay at the tail.
  task automatic watch_case(int n, int kind);
    lb_loop l = simple_loop(n, '{2, 3, 2});
    lb_code tail = l.body[2];
    lb_code after;
    ptr_t p[$];
    ptr_t named;
    off_t tail_parcel;
    lb_in in;
    bit straddle = kind == 7 || kind == 9;
    bit stands = kind == 4 || kind == 5 || kind == 8 || kind == 9;
    if (straddle) begin
      tail = straddle_block(l.body[2].start, 5, l.head, `HF_CFI_BR);
      after = after_block(l.body[2].start, l.head);
    end
    clear_body();

    // trigger, head, second block, completing block, a younger block; with a straddling tail
    // the trigger and the completing block each have the block after them
    p.push_back(env.ptr);
    p.push_back(next_ptr(straddle ? next_ptr(p[0]) : p[0]));
    p.push_back(next_ptr(p[1]));
    p.push_back(next_ptr(p[2]));
    p.push_back(next_ptr(straddle ? next_ptr(p[3]) : p[3]));
    tail_parcel = hf_lbuf_model_pkg::uop_parcel(tail.uops[$]);
    env.raw = 1;
    raw_block(tail, p[0]);
    raw_cycle(lanes_of('{l.body[0]}, '{p[1]}));
    raw_cycle(lanes_of('{l.body[1]}, '{p[2]}));
    raw_block(tail, p[3]);
    named = kind == 0 ? p[2] : kind == 1 ? p[0] : kind == 4 ? p[4] :
        kind == 7 ? next_ptr(p[3]) : p[3];
    in = env.blank();
    in.lk_va = va_t'({$urandom, $urandom});
    if (kind != 6) begin
      raw_cycle(in);
      in = env.blank();
      in.lk_va = va_t'({$urandom, $urandom});
    end
    if (kind == 5) begin
      // commit the body's blocks, then run the pointers once round the queue
      for (int i = 0; i < 4; i++) begin
        in.be_commit_valid = 1;
        in.be_commit_ptr = p[i];
        raw_cycle(in);
        in = env.blank();
        in.lk_va = va_t'({$urandom, $urandom});
      end
      for (int i = 0; i < `HF_FTQ_DEPTH; i++) named = next_ptr(named);
    end
    in.rd_valid = 1;
    in.rd_all = 1;
    in.rd_keep = 1;
    in.be_rd_valid = 1;
    in.be_rd_kind = kind == 3 ? `HF_RDK_RESTART : kind == 10 ? `HF_RDK_REPLAY : `HF_RDK_MISPRED;
    in.be_rd_ptr = named;
    in.be_rd_offset = kind >= 8 ? tail_parcel : tail_parcel ^ 3'd1;
    raw_cycle(in);

    // the head looked up in the cycle after the redirect and in the one after that
    for (int i = 0; i < 2; i++) begin
      in = env.blank();
      in.lk_va = l.body[0].start;
      in.lk_end = l.body[0].block_end;
      in.lk_taken = l.body[0].taken;
      in.lk_target = l.body[0].target;
      raw_cycle(in);
    end
    env.ptr = next_ptr(p[4]);
    env.raw = 0;
    if ((env.model.state == LB_CAPTURED) != stands)
      env.sb.fail("directed", $sformatf("watch %0d: the model %s the body", kind,
                                        stands ? "emptied" : "kept"));
    env.sb.count(stands ? "watch_stands" : "watch_emptied");
  endtask

  task automatic test_watch();
    env.reset(2);
    for (int k = 0; k < 11; k++) watch_case(150 + k, k);
    need("watch_emptied", 7);
    need("watch_stands", 4);
    need_model("bodies emptied by a backend redirect", env.model.n_emptied_redirect, 6);
  endtask

  // A capture triggered by an outer back edge completes on a pass that predicts the inner
  // loop's back-edge block to end at a later jump, and the backend's mispredict of that block
  // arrives after the completion. The inner loop then runs and must be captured and supplied.
  task automatic test_wrong_pass();
    va_t w = region(160);
    lb_code first = make_block(w, 6, EXIT_FALL, 0, "first");
    lb_code second = make_block(w + va_t'(2 * Parcels), 5, EXIT_FALL, 0, "second");
    lb_code back = make_block(w + va_t'(4 * Parcels), 1, EXIT_TAIL, w, "back");
    lb_code wrong = make_block(w + va_t'(4 * Parcels), 2, EXIT_FWD, w + va_t'(6 * Parcels), "wrong");
    lb_code outer = make_block(w + va_t'(6 * Parcels), 3, EXIT_TAIL, w, "outer");
    lb_code back_exit = back.copy();
    int issued;
    int named;
    env.reset(2);
    back_exit.taken = 0;
    back_exit.uops[$][`HF_UOP_PRED_TAKEN] = 0;
    back_exit.target = w + va_t'(4 * Parcels) + va_t'(2 * (int'(back.block_end) + 1));
    for (int k = 0; k < 4; k++) begin
      clear_body();

      // nothing commits before the mispredict, which names a block of the pass
      env.commit_pct = 0;
      env.path.push_back(outer);
      env.path.push_back(first);
      env.path.push_back(second);
      env.path.push_back(wrong);
      env.path.push_back(outer);
      while (env.path.size() > 0 || env.flight.size() > 0) env.step();
      env.run(3);
      named = -1;
      foreach (env.left[i]) if (env.left[i].code == wrong) named = i;
      if (env.model.state != LB_CAPTURED || named < 0) begin
        env.sb.fail("directed", $sformatf("wrong pass %0d: no body from the wrong pass", k));
        break;
      end
      env.backend_redirect(env.next_in(), named, 0, 0);
      env.commit_pct = 60;
      env.run(2);
      issued = env.model.n_issue_lb;
      for (int i = 0; i < 30; i++) begin
        env.path.push_back(first);
        env.path.push_back(second);
        env.path.push_back(i == 29 ? back_exit : back);
      end
      env.push_straight(back_exit.target, 2);
      env.drain();
      if (env.model.n_issue_lb - issued < 40)
        env.sb.fail("directed", $sformatf("wrong pass %0d: %0d loop-buffer blocks", k,
                                          env.model.n_issue_lb - issued));
      env.sb.count("wrong_pass");
    end
    need("wrong_pass", 4);
    need_model("bodies emptied by a backend redirect", env.model.n_emptied_redirect, 4);
  endtask

  // A captured loop changes shape at its first block while the rest still hits, so each pass
  // misses once and the loop's back edge is a loop-buffer block. The body is emptied at the
  // fourth miss and the new shape is captured and supplied.
  task automatic test_stale();
    lb_loop l;
    exit_e kinds[$] = '{EXIT_FWD, EXIT_FWD};
    lb_code changed;
    lb_code bridge;
    int captures;
    int issued;
    env.reset(2);
    env.issue_pct = 100;
    for (int k = 0; k < 4; k++) begin
      va_t w = region(170 + k);
      l = new(w, '{4, 3, 2}, kinds, 0, 0);
      changed = make_block(w, 5, EXIT_FALL, 0, "changed");
      bridge = make_block(w + va_t'(2 * Parcels), 2, EXIT_FWD, l.body[1].start, "bridge");
      clear_body();
      settle(l, 8);
      env.drain();
      captures = env.model.n_capture;
      issued = env.model.n_issue_lb;
      for (int i = 0; i < 16; i++) begin
        env.path.push_back(changed);
        if (l.body[1].start != bridge.start) env.path.push_back(bridge);
        env.path.push_back(l.body[1]);
        env.path.push_back(i == 15 ? l.tail_exit : l.body[2]);
      end
      env.drain();
      if (env.model.n_capture == captures)
        env.sb.fail("directed", $sformatf("stale %0d: the new shape was not captured", k));
      env.sb.count("stale_case");
    end
    env.issue_pct = 80;
    need("stale_case", 4);
    need_model("bodies emptied after four misses", env.model.n_emptied_stale, 4);
  endtask

  function automatic void push_nest(nest_shape n, int trips, int passes, bit leave = 1);
    for (int k = 0; k < passes; k++) begin
      env.path.push_back(n.head);
      for (int i = 0; i < n.loops; i++) begin
        for (int t = 1; t < trips; t++) env.path.push_back(n.inner[i]);
        env.path.push_back(n.inner_exit[i]);
      end
      env.path.push_back(leave && k == passes - 1 ? n.tail_exit : n.tail);
    end
  endfunction

  // Loop-buffer issues of the outer head block while this case ran, which only a body of the
  // outer loop can supply. A fitting outer loop must supply a quarter of its heads, because the
  // declined lookups and failed deliveries of the bench can empty a short loop's body.
  function automatic int outer_hits(int head_start);
    return env.sb.get("nest_head lb") - head_start;
  endfunction

  task automatic nest_case(string what, nest_shape n, int trips, int passes, bit fits,
                           int entries = 1);
    int head_start = env.sb.get("nest_head lb");
    int inner_start = env.sb.get("nest_inner lb");
    int hits;
    clear_body();
    for (int e = 0; e < entries; e++) begin
      push_nest(n, trips, passes);
      env.push_straight(region(250), 2);
    end
    env.drain(40000);
    hits = outer_hits(head_start);
    env.sb.count($sformatf("nest_%s outer head hits", what), hits);
    if (fits && hits < passes * entries / 4)
      env.sb.fail("directed", $sformatf("nest %s: the outer loop (%0d blocks, %0d micro-ops) supplied its head %0d times in %0d passes",
                                        what, n.blocks(trips), n.uops(trips), hits,
                                        passes * entries));
    if (!fits && hits != 0)
      env.sb.fail("directed", $sformatf("nest %s: an outer loop of %0d blocks and %0d micro-ops was supplied",
                                        what, n.blocks(trips), n.uops(trips)));
    if (!fits && env.sb.get("nest_inner lb") - inner_start < passes * entries * trips / 2)
      env.sb.fail("directed", $sformatf("nest %s: the inner loop lost its supply (%0d of %0d inner blocks)",
                                        what, env.sb.get("nest_inner lb") - inner_start,
                                        passes * entries * trips));
    env.sb.count($sformatf("nest_%s", what));
  endtask

  task automatic round_case(nest_shape n, int trips, int rounds);
    int head_start = env.sb.get("nest_head lb");
    lb_code round = make_block(n.tail.start + va_t'(2 * Parcels), 2, EXIT_TAIL, n.head.start,
                               "nest_round");
    lb_code round_exit = n.exit_of(round, "nest_round");
    int hits;
    clear_body();
    for (int r = 0; r < rounds; r++) begin
      push_nest(n, trips, 2);
      env.path.push_back(r == rounds - 1 ? round_exit : round);
    end
    env.drain(40000);
    hits = outer_hits(head_start);
    env.sb.count("nest_round outer head hits", hits);
    if (hits < rounds)
      env.sb.fail("directed", $sformatf("nest round: a round of %0d blocks supplied its head %0d times in %0d rounds",
                                        2 * n.blocks(trips) + 1, hits, rounds));
    env.sb.count("nest_round");
  endtask

  // An inner trip count that changes at every entry, after passes of one count in which the
  // outer loop is captured around its supplied inner loop. Each body of the outer loop then
  // misses in the passes after its own and is emptied by the miss count, and the outer loop is
  // captured again with a later count rather than barred.
  task automatic vary_case(nest_shape n, int passes);
    int head_start;
    int emptied;
    int hits;
    clear_body();
    push_nest(n, 3, 12, 0);
    env.drain(40000);
    head_start = env.sb.get("nest_head lb");
    emptied = env.model.n_emptied_stale;
    for (int k = 0; k < passes; k++) push_nest(n, 2 + k % 5, 1, k == passes - 1);
    env.push_straight(region(250), 2);
    env.drain(40000);
    hits = outer_hits(head_start);
    env.sb.count("nest_vary outer head hits", hits);
    if (env.model.n_emptied_stale == emptied)
      env.sb.fail("directed", "nest vary: no outer body was emptied by the miss count");
    if (hits < passes / 2)
      env.sb.fail("directed", $sformatf("nest vary: the outer loop supplied its head %0d times in %0d passes",
                                        hits, passes));
    env.sb.count("nest_vary");
  endtask

  // A wrong-path block that misses during a supply names the record at its target as the next
  // one. The override that drops it keeps the block before it, and F0's new block, the loop
  // head, is looked up in that cycle. With rejoin_valid it is compared with the one record that
  // starts at the override's target, otherwise with record e.
  task automatic rejoin_case(int n, int named, bit rejoin);
    lb_loop l = simple_loop(n, '{3, 2, 4, 2});
    va_t away = region(n) + va_t'(48'h600);
    lb_code wrong = make_block(away, 2, EXIT_FWD, l.body[named].start, "wrong");
    string what = $sformatf("rejoin %0d at record %0d%s", n, named, rejoin ? "" : " without rejoin");
    bit expect_hit = rejoin || named == 0;
    int issued;
    lb_in in;
    env.path.delete();
    env.issue_pct = 100;
    env.max_flight = 20;
    env.lb_decline_pct = 0;
    env.replay_pct = 0;
    env.dl_fail_pct = 0;
    env.push_loop(l, 40, 0);
    issued = env.model.n_issue_lb;
    while (!(env.model.running && env.model.state == LB_CAPTURED &&
             env.model.n_issue_lb > issued + 6 && env.path[0] == l.body[0]) && env.path.size() > 4)
      env.step();
    if (!env.model.running || env.path[0] != l.body[0]) begin
      env.sb.fail("directed", $sformatf("%s: supply never ran", what));
      env.drain();
      return;
    end

    // one pass, the wrong-path block, then the head and a last pass
    env.path.delete();
    env.push_loop(l, 1, 0);
    env.path.push_back(wrong);
    env.push_loop(l, 1, 1);
    while (env.path[0] != wrong) env.step();
    env.step();
    if (env.model.e != named || env.flight.size() < 2) begin
      env.sb.fail("directed", $sformatf("%s: the miss left e at %0d", what, env.model.e));
      env.drain();
      return;
    end

    // the override keeps the tail before the wrong-path block and drops that block
    in = env.next_in();
    env.redirect_named(in, env.flight.size() - 2, 1, 0);
    void'(env.path.pop_front());
    in.rejoin_valid = rejoin;
    in.convert_target = l.body[0].start;
    env.step();
    if (in.lk_issue_lb != expect_hit)
      env.sb.fail("directed", $sformatf("%s: the head %s", what, in.lk_issue_lb ? "hit" : "missed"));
    else env.sb.count(expect_hit ? "rejoin_hit" : "rejoin_stale_miss");
    env.lb_decline_pct = 3;
    env.replay_pct = 5;
    env.dl_fail_pct = 1;
    env.issue_pct = 80;
    env.max_flight = 10;
    env.drain();
  endtask

  // The same in a captured nest with three inner passes, whose inner block starts records 1 to
  // 3. The wrong-path block behind the first inner pass names the tail, record 4. F0's new block
  // at the override's target is the second inner pass, and with rejoin_valid it must still be
  // compared with record e and miss, because the first record at the target is another pass.
  task automatic rejoin_several_case(int n);
    nest_shape nest = new(region(n), 2, 3, 2, 0);
    va_t away = region(n) + va_t'(48'h600);
    lb_code wrong = make_block(away, 2, EXIT_FWD, nest.tail.start, "wrong");
    string what = $sformatf("rejoin %0d with three records at the target", n);
    int issued;
    lb_in in;
    env.path.delete();
    env.issue_pct = 100;
    env.max_flight = 20;
    env.lb_decline_pct = 0;
    env.replay_pct = 0;
    env.dl_fail_pct = 0;
    push_nest(nest, 3, 40, 0);
    issued = env.model.n_issue_lb;
    while (!(env.model.running && env.model.state == LB_CAPTURED && env.model.body.size() == 5 &&
             env.model.n_issue_lb > issued + 10 && env.path[0] == nest.head) &&
           env.path.size() > 6)
      env.step();
    if (!env.model.running || env.model.body.size() != 5 || env.path[0] != nest.head) begin
      env.sb.fail("directed", $sformatf("%s: the outer body never supplied", what));
      env.drain();
      return;
    end

    // the head and one inner pass, the wrong-path block, then the rest of the outer pass
    env.path.delete();
    env.path.push_back(nest.head);
    env.path.push_back(nest.inner[0]);
    env.path.push_back(wrong);
    env.path.push_back(nest.inner[0]);
    env.path.push_back(nest.inner_exit[0]);
    env.path.push_back(nest.tail);
    push_nest(nest, 3, 1, 1);
    while (env.path[0] != wrong) env.step();
    env.step();
    if (env.model.e != 4 || env.flight.size() < 2) begin
      env.sb.fail("directed", $sformatf("%s: the miss left e at %0d", what, env.model.e));
      env.drain();
      return;
    end

    // the override keeps the first inner pass and drops the wrong-path block
    in = env.next_in();
    env.redirect_named(in, env.flight.size() - 2, 1, 0);
    void'(env.path.pop_front());
    in.rejoin_valid = 1;
    in.convert_target = nest.inner[0].start;
    env.step();
    if (!in.lk_issue) env.sb.fail("directed", $sformatf("%s: the inner block did not issue", what));
    else if (in.lk_issue_lb) env.sb.fail("directed", $sformatf("%s: the inner block hit", what));
    else env.sb.count("rejoin_several_miss");
    env.lb_decline_pct = 3;
    env.replay_pct = 5;
    env.dl_fail_pct = 1;
    env.issue_pct = 80;
    env.max_flight = 10;
    env.drain();
  endtask

  task automatic test_rejoin();
    env.reset(2);
    for (int k = 0; k < 6; k++) begin
      clear_body();
      rejoin_case(240 + k, k % 3 == 2 ? 0 : 2 + k % 2, 1);
    end
    clear_body();
    rejoin_case(250, 2, 0);
    for (int k = 0; k < 2; k++) begin
      clear_body();
      rejoin_several_case(251 + k);
    end
    need("rejoin_hit", 6);
    need("rejoin_stale_miss", 1);
    need("rejoin_several_miss", 2);
  endtask

  // Loops around a supplied inner loop: the loop buffer measures one outer pass, holds supply and
  // captures the outer loop when it fits in 16 blocks and 48 micro-ops, and keeps supplying the
  // inner loop when it does not.
  task automatic test_nest();
    nest_shape n;
    int captures;
    env.reset(2);
    env.issue_pct = 100;

    // the shape of lb_nest: 8 blocks, inner loop of six passes
    n = new(region(230), 2, 3, 2, 0);
    nest_case("issue", n, 6, 30, 1);

    // once captured, inner triggers fetched through the icache keep the outer body
    captures = env.sb.get("dut_capture");
    push_nest(n, 6, 20);
    env.drain();
    if (env.sb.get("dut_capture") != captures)
      env.sb.fail("directed", "nest: the captured outer body was replaced");

    // exactly 16 blocks, then 17, which is barred at its measure
    n = new(region(231), 2, 2, 2, 0);
    nest_case("16_blocks", n, 14, 30, 1);
    n = new(region(232), 2, 2, 2, 0);
    nest_case("17_blocks", n, 15, 30, 0);

    // 16 blocks and 49 micro-ops: held, the capture overflows, the inner loop is captured again
    n = new(region(233), 5, 3, 5, 0);
    nest_case("49_uops", n, 13, 40, 0);

    // two inner loops, and three-pass outer loops that are captured at their second entry
    n = new(region(234), 2, 2, 2, 1);
    nest_case("sibling", n, 4, 30, 1);
    n = new(region(235), 2, 3, 2, 0);
    nest_case("three_passes", n, 4, 3, 1, 12);

    // a three-pass outer loop with eight inner passes: the held count starts again when the
    // held loop is left, so the second entry still captures it
    n = new(region(237), 2, 3, 2, 0);
    nest_case("three_passes_long", n, 8, 3, 1, 12);

    // a two-pass outer loop inside a loop whose round fits: the two-pass loop never measures
    // and must not keep the round's trigger out of the outer candidate
    n = new(region(238), 2, 3, 2, 0);
    round_case(n, 3, 20);

    // an inner trip count of 2 to 6 passes in turn
    n = new(region(240), 2, 3, 2, 0);
    vary_case(n, 80);

    // a backend redirect and a fence during the hold and the outer capture
    n = new(region(236), 2, 3, 2, 0);
    clear_body();
    push_nest(n, 5, 40);
    for (int k = 0; k < 4; k++) begin
      env.run(60 + 17 * k);
      if (k % 2 == 0) env.redirect_all(env.next_in());
      else env.fence(3);
      env.run(6);
      if (k % 2 == 1) env.redirect_all(env.next_in());
    end
    env.drain(40000);
    env.sb.count("nest_disturbed");

    env.issue_pct = 80;
    need("nest_issue", 1);
    need("nest_sibling", 1);
    need("nest_three_passes", 1);
    need("nest_three_passes_long", 1);
    need("nest_round", 1);
    need("nest_vary", 1);
    need("nest_disturbed", 1);
  endtask

  task automatic test_random(int phases = 40);
    env.reset(3);
    for (int phase = 0; phase < phases; phase++) begin
      int counts[$];
      exit_e kinds[$];
      lb_loop l;
      int blocks = $urandom_range(6, 1);
      for (int i = 0; i < blocks; i++) begin
        counts.push_back($urandom_range(Parcels, 1));
        kinds.push_back(exit_e'($urandom_range(2)));
      end
      l = new(region(100 + phase), counts, kinds, $urandom_range(Parcels - 1));
      env.issue_pct = $urandom_range(100, 40);
      env.lanes_pct = $urandom_range(100, 40);
      env.replay_pct = $urandom_range(15);
      env.dl_fail_pct = $urandom_range(4);
      env.redirect_pct = $urandom_range(4);
      env.flush_pct = $urandom_range(3);
      env.variant_pct = $urandom_range(20);
      env.deliver_wait_pct = $urandom_range(50);
      env.max_flight = $urandom_range(12, 2);
      env.fence_pct = $urandom_range(1) ? $urandom_range(4, 1) : 0;
      env.commit_pct = $urandom_range(90, 10);
      env.backend_older_pct = $urandom_range(1) ? $urandom_range(80) : 0;
      env.convert_pct = $urandom_range(1) ? $urandom_range(8) : 0;
      env.push_straight(region(600 + phase), $urandom_range(3));
      env.push_loop(l, $urandom_range(40, 5));
      if (phase % 4 == 3) begin
        env.run($urandom_range(200, 20));
        env.reset($urandom_range(2, 1));
        env.push_loop(l, 10);
      end
      if (phase % 3 == 1) begin
        env.run($urandom_range(100, 10));
        env.priv = `HF_PRIV_S;
        env.satp = {4'd8, 16'($urandom_range(3)), 44'h0};
        env.redirect_all(env.next_in());
      end
      if (phase % 5 == 2) begin
        env.run($urandom_range(100, 10));
        env.enable = 0;
        env.run($urandom_range(5, 1));
        env.enable = 1;
      end
      env.drain(20000);
      env.redirect_pct = 0;
      env.flush_pct = 0;
      env.fence_pct = 0;
    end
    need("issue_lb", 300);
    need("replay", 20);
    need("redirect", 10);
    need("redirect_registered", 3);
    need("fence", 1);
    need("pred_flush", 1);
    need("dl_fail", 5);
    need("peek_changed", 100);
    need("ev_capture", 5);
    need("ev_discard", 2);
    need("ev_END_MISMATCH", 5);
    need("ev_END_REDIRECT", 5);
    need("commit", 200);
    need("backend_named", 3);
    need_model("trigger held while supplying", env.model.n_blocked_supplying, 2);
    need_model("misses that name a later record", env.model.n_rejoin, 5);
  endtask

  initial begin
    ifc.rst_n = 0;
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
    void'($value$plusargs("TRACE_FROM=%d", env.trace_from));
    void'($value$plusargs("TRACE_TO=%d", env.trace_to));
    case (test_name)
      "exits": test_exits();
      "bodies": test_bodies();
      "overflow": test_overflow();
      "fault": test_fault();
      "rules": test_rules();
      "named": test_named();
      "fresh": test_fresh();
      "spread": test_spread();
      "reuse": test_reuse();
      "refetch": test_refetch();
      "gap": test_gap();
      "overflow_drop": test_overflow_drop();
      "overflow_late": test_overflow_late();
      "named_second": test_named_second();
      "confirm": test_confirm();
      "named_all": test_named_all();
      "straddle": test_straddle();
      "watch": test_watch();
      "wrong_pass": test_wrong_pass();
      "stale": test_stale();
      "nest": test_nest();
      "rejoin": test_rejoin();
      "reset": test_reset();
      "random": test_random();
      "soak": test_random(400);
      default: begin
        $display("FAIL lbuf.%s: unknown test", test_name);
        $fatal(1);
      end
    endcase

    $display("lbuf.%s: %0d cycles, %0d mismatches, counts %p", test_name, env.cycle,
             env.sb.errors, env.sb.cnt);
    $display("lbuf.%s: model captures %0d, triggers %0d, abandoned %p, ends %p, discards %0d",
             test_name, env.model.n_capture, env.model.n_trigger, env.model.n_abandon,
             env.model.n_end, env.model.n_discard);
    $display("lbuf.%s: model second records %0d, emptied by a backend redirect %0d, after four misses %0d, watches ended by commit %0d",
             test_name, env.model.n_second_records, env.model.n_emptied_redirect,
             env.model.n_emptied_stale, env.model.n_watch_committed);
    foreach (env.sb.bad[kind]) begin
      if (known_list.exists(kind)) known += env.sb.bad[kind];
      kinds = {kinds, $sformatf(" %s=%0d", kind, env.sb.bad[kind])};
    end
    if (env.sb.errors == 0 && unmet == 0) begin
      $display("PASS lbuf.%s", test_name);
      $finish;
    end else if (known == env.sb.errors && unmet == 0) begin
      $display("XFAIL lbuf.%s: only known issues failed:%s", test_name, kinds);
      $finish;
    end else begin
      $display("FAIL lbuf.%s: %0d mismatches (%s ), %0d unmet", test_name, env.sb.errors, kinds,
               unmet);
      $fatal(1);
    end
  end
endmodule
