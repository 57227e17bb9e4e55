`include "hf_defs.vh"

package hf_tb_lbuf_pkg;

  int unsigned checks;
  int unsigned mismatches;

  // events expected by the model since the last reset, by counter
  longint unsigned expected[int];

  // the events the unit itself raised, for the report
  longint unsigned raised[int];

  // lookups that hit and blocks issued from the body
  longint unsigned hits;
  longint unsigned issued_lb;

  // records presented at IF2, those that end in the next window, and delivery-stage failures,
  // also those whose last presented record ended in the next window
  longint unsigned reads;
  longint unsigned dangle_reads;
  longint unsigned fails;
  longint unsigned fails_after_dangle;

  // captures abandoned at the 49th micro-op or the 17th block, those in a cycle whose redirect
  // names a lane in C, and triggers refused because their tail overflowed before
  int unsigned overflows;
  int unsigned overflows_named;
  int unsigned barred_overflow;

  // captures whose 49th micro-op or 17th block is the oldest lane in C that a redirect names,
  // counted from the lanes whatever the rule of that case
  int unsigned limit_at_named;

  // a block issues from the body, or a capture appends lanes, in this cycle
  bit issuing;
  bit appending;

  // time of the latest lookup issue of each FTQ pointer and whether the body supplied it, and
  // time of the latest delivery-stage failure
  longint unsigned issue_time[int unsigned];
  bit issue_from_lb[int unsigned];
  longint unsigned fail_time;

  localparam int Counters[6] = '{16, 17, 24, 25, 26, 27};

  function automatic void clear();
    foreach (Counters[i]) begin
      expected[Counters[i]] = 0;
      raised[Counters[i]] = 0;
    end
    hits = 0;
    issued_lb = 0;
    overflows = 0;
    overflows_named = 0;
    limit_at_named = 0;
    barred_overflow = 0;
    reads = 0;
    dangle_reads = 0;
    fails = 0;
    fails_after_dangle = 0;
    issue_time.delete();
    issue_from_lb.delete();
    fail_time = 0;
  endfunction

endpackage

module hf_tb_lbuf_mon
  import hf_lbuf_model_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [1:0] priv,
    input logic [63:0] satp,
    input logic pred_flush,
    input logic fence_hold,
    input logic inv_all,
    input logic rd_valid,
    input logic rd_all,
    input logic rd_keep,
    input logic rd_flush_self,
    input logic [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input logic rd_ahead,
    input logic be_rd_valid,
    input logic [1:0] be_rd_kind,
    input logic [`HF_FTQ_PTR_W-1:0] be_rd_ptr,
    input logic [`HF_OFF_W-1:0] be_rd_offset,
    input logic be_commit_valid,
    input logic [`HF_FTQ_PTR_W-1:0] be_commit_ptr,
    input logic [`HF_VA_W-1:0] lk_va,
    input logic [`HF_OFF_W-1:0] lk_end,
    input logic lk_taken,
    input logic [`HF_VA_W-1:0] lk_target,
    input logic lk_hit,
    input logic lk_start,
    input logic [`HF_LB_REC_W-1:0] lk_index,
    input logic lk_issue,
    input logic lk_issue_lb,
    input logic lk_keep,
    input logic lk_drop,
    input logic [`HF_FTQ_PTR_W-1:0] lk_ptr,
    input logic convert_valid,
    input logic rejoin_valid,
    input logic [`HF_VA_W-1:0] convert_target,
    input logic read_valid,
    input logic [`HF_LB_REC_W-1:0] read_index,
    input logic cmp_ok,
    input logic [`HF_UC_BLOCK_UOPS-1:0] cmp_mask,
    input logic [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] cmp_uops,
    input logic [`HF_OFF_W-1:0] cmp_end,
    input logic cmp_skip,
    input logic cmp_dangle,
    input logic [`HF_PARCELS-1:0] cmp_cfi_end,
    input logic cmp_jal_valid,
    input logic [`HF_OFF_W-1:0] cmp_jal_end,
    input logic cmp_taken,
    input logic [`HF_VA_W-1:0] cmp_target,
    input logic dl_fail,
    input logic [`HF_DEC_W-1:0] lane_valid,
    input logic [`HF_DEC_W*`HF_UOP_W-1:0] lane_uop,
    input logic [`HF_DEC_W-1:0] lane_last,
    input logic [`HF_DEC_W*`HF_OFF_W-1:0] lane_start,
    input logic ev_capture,
    input logic ev_discard,
    input logic ev_end_mismatch,
    input logic ev_end_redirect,
    input logic ev_end_flush,
    input logic ev_end_discard
);

  lb_model model;
  int unsigned printed;
  int overflows;
  int captures;
  int bodies[string];
  bit named;
  bit last_dangle;

  // inputs and model state in every cycle between two times in ns (+lb_trace=A:B)
  longint trace_from = -1;
  longint trace_to = -1;
  initial begin
    string range;
    if ($value$plusargs("lb_trace=%s", range)) void'($sscanf(range, "%d:%d", trace_from, trace_to));
  end

  function automatic void trace(lb_in in);
    string lanes = "";
    for (int l = 0; l < Lanes; l++)
      if (in.lane_valid[l])
        lanes = {lanes, $sformatf(" %0d:%h%s", uop_ptr(in.lane_uop[l]), uop_pc(in.lane_uop[l]),
                                  in.lane_last[l] ? "L" : "")};
    $display("LBTRACE %0t: state %s e %0d run %0d sp %0d/%0d miss %0d/%0d pass %0d | outer %0d/%h/%0d/%0d hold %0d/%h/%0d/%0d | rd %0d all %0d keep %0d self %0d ptr %0d | flush %0d fence %0d inv %0d | lk %h e%0d t%0d issue %0d lb %0d ptr %0d hit %0d | read %0d/%0d | fail %0d | lanes%s",
             $time, model.state.name(), model.e, model.running, model.supply_ptr_valid,
             model.supply_ptr, model.misses, model.missed, model.from_head,
             model.enclosing_valid, model.enclosing_tail, model.enclosing_ptr,
             model.enclosing_committed, model.hold, model.hold_tail, model.hold_count,
             model.hold_left, in.rd_valid, in.rd_all, in.rd_keep, in.rd_flush_self, in.rd_ptr,
             in.pred_flush, in.fence_hold, in.inv_all, in.lk_va, in.lk_end, in.lk_taken,
             in.lk_issue, in.lk_issue_lb, in.lk_ptr, lk_hit, in.read_valid, in.read_index,
             in.dl_fail, lanes);
  endfunction

  initial begin
    model = new();
    hf_tb_lbuf_pkg::clear();
    printed = 0;
  end

  function automatic void mismatch(string what);
    hf_tb_lbuf_pkg::mismatches++;
    if (printed < 20) $display("[%0t] ERROR loop buffer %s", $time, what);
    printed++;
  endfunction

  function automatic lb_in sample();
    lb_in in = new();
    in.rst_n = rst_n === 1'b1;
    in.enable = enable === 1'b1;
    in.priv = priv;
    in.satp = satp;
    in.pred_flush = pred_flush === 1'b1;
    in.fence_hold = fence_hold === 1'b1;
    in.inv_all = inv_all === 1'b1;
    in.rd_valid = rd_valid === 1'b1;
    in.rd_all = rd_all === 1'b1;
    in.rd_keep = rd_keep === 1'b1;
    in.rd_flush_self = rd_flush_self === 1'b1;
    in.rd_ptr = rd_ptr;
    in.rd_ahead = rd_ahead === 1'b1;
    in.be_rd_valid = be_rd_valid === 1'b1;
    in.be_rd_kind = be_rd_kind;
    in.be_rd_ptr = be_rd_ptr;
    in.be_rd_offset = be_rd_offset;
    in.be_commit_valid = be_commit_valid === 1'b1;
    in.be_commit_ptr = be_commit_ptr;
    in.lk_va = lk_va;
    in.lk_end = lk_end;
    in.lk_taken = lk_taken === 1'b1;
    in.lk_target = lk_target;
    in.lk_issue = lk_issue === 1'b1;
    in.lk_issue_lb = lk_issue_lb === 1'b1;
    in.lk_keep = lk_keep === 1'b1;
    in.lk_drop = lk_drop === 1'b1;
    in.lk_ptr = lk_ptr;
    in.convert_valid = convert_valid === 1'b1;
    in.rejoin_valid = rejoin_valid === 1'b1;
    in.convert_target = convert_target;
    in.read_valid = read_valid === 1'b1;
    in.read_index = read_index;
    in.dl_fail = dl_fail === 1'b1;
    for (int i = 0; i < Lanes; i++) begin
      in.lane_valid[i] = lane_valid[i] === 1'b1;
      in.lane_uop[i] = lane_uop[i*UopW+:UopW];
      in.lane_last[i] = lane_last[i] === 1'b1;
      in.lane_start[i] = lane_start[i*OffW+:OffW];
    end
    return in;
  endfunction

  function automatic void compare(lb_in in, lb_out o);
    string at;
    string suspect;
    at = $sformatf("at %0t", $time);
    suspect = model.fresh_suspect > 0 ? " (model: body completed within one group)" :
        model.refetch_suspect > 0 ? " (model: block refetched with a dropped pointer)" : "";
    hf_tb_lbuf_pkg::checks++;
    if (lk_hit !== o.lk_hit)
      mismatch($sformatf("%s: lk_hit %b, model %b at %h end %0d taken %b%s", at, lk_hit, o.lk_hit,
                         in.lk_va, in.lk_end, in.lk_taken, suspect));
    if (lk_start !== o.lk_start)
      mismatch($sformatf("%s: lk_start %b, model %b at %h%s", at, lk_start, o.lk_start, in.lk_va,
                         suspect));
    if (in.rst_n && lk_index !== o.lk_index)
      mismatch($sformatf("%s: lk_index %0d, model %0d%s", at, lk_index, o.lk_index, suspect));
    if (cmp_ok !== o.cmp_ok)
      mismatch($sformatf("%s: cmp_ok %b, model %b%s", at, cmp_ok, o.cmp_ok, suspect));
    if (o.cmp_ok && cmp_ok === 1'b1 && o.cmp == null)
      mismatch($sformatf("%s: record %0d read, past the model's body of %0d records%s", at,
                         o.cmp_index, model.body.size(), suspect));
    else if (o.cmp_ok && cmp_ok === 1'b1) begin
      lb_record r = o.cmp;
      bit [BlockUops-1:0] mask = BlockUops'((1 << r.slots.size()) - 1);
      bit slots_ok = 1;
      foreach (r.slots[j]) if (cmp_uops[j*SlotW+:SlotW] !== r.slots[j]) slots_ok = 0;
      if (cmp_mask !== mask || cmp_end !== r.block_end || cmp_skip !== r.skip ||
          cmp_dangle !== r.dangle || cmp_cfi_end !== r.cfi_end || cmp_jal_valid !== r.jal_valid ||
          (r.jal_valid && cmp_jal_end !== r.jal_end) || cmp_taken !== r.taken ||
          (r.taken && cmp_target[VaW-1:1] !== r.target[VaW-1:1]) || !slots_ok)
        mismatch($sformatf("%s: record read differs from the model's %s%s", at, r.show(), suspect));
    end
    if (ev_capture !== o.ev_capture || ev_discard !== o.ev_discard ||
        ev_end_mismatch !== o.ev_end[END_MISMATCH] || ev_end_redirect !== o.ev_end[END_REDIRECT] ||
        ev_end_flush !== o.ev_end[END_FLUSH] || ev_end_discard !== o.ev_end[END_DISCARD])
      mismatch($sformatf("%s: events %b%b %b%b%b%b, model %b%b %b%b%b%b%s", at, ev_capture,
                         ev_discard, ev_end_mismatch, ev_end_redirect, ev_end_flush, ev_end_discard,
                         o.ev_capture, o.ev_discard, o.ev_end[END_MISMATCH],
                         o.ev_end[END_REDIRECT], o.ev_end[END_FLUSH], o.ev_end[END_DISCARD],
                         suspect));
  endfunction

  // counters are cleared by reset, and an event is counted in the cycle after it is raised
  always @(posedge clk) begin
    lb_in in;
    lb_out o;
    in = sample();
    if ($time >= trace_from && $time <= trace_to) trace(in);
    o = model.outputs(in);
    if (!in.rst_n) hf_tb_lbuf_pkg::clear();
    else begin
      compare(in, o);
      hf_tb_lbuf_pkg::expected[16] += o.ev_capture;
      hf_tb_lbuf_pkg::expected[17] += o.ev_discard;
      hf_tb_lbuf_pkg::expected[24] += o.ev_end[END_MISMATCH];
      hf_tb_lbuf_pkg::expected[25] += o.ev_end[END_REDIRECT];
      hf_tb_lbuf_pkg::expected[26] += o.ev_end[END_FLUSH];
      hf_tb_lbuf_pkg::expected[27] += o.ev_end[END_DISCARD];
      hf_tb_lbuf_pkg::raised[16] += ev_capture === 1'b1;
      hf_tb_lbuf_pkg::raised[17] += ev_discard === 1'b1;
      hf_tb_lbuf_pkg::raised[24] += ev_end_mismatch === 1'b1;
      hf_tb_lbuf_pkg::raised[25] += ev_end_redirect === 1'b1;
      hf_tb_lbuf_pkg::raised[26] += ev_end_flush === 1'b1;
      hf_tb_lbuf_pkg::raised[27] += ev_end_discard === 1'b1;
      if (ev_capture === 1'b1 && $test$plusargs("lb_poll"))
        $display("EVENT [%0t] ev_capture, %0d raised", $time, hf_tb_lbuf_pkg::raised[16]);
      if (cmp_ok === 1'b1) begin
        hf_tb_lbuf_pkg::reads++;
        hf_tb_lbuf_pkg::dangle_reads += cmp_dangle === 1'b1;
        last_dangle = cmp_dangle === 1'b1;
      end
      if (dl_fail === 1'b1) begin
        hf_tb_lbuf_pkg::fails++;
        hf_tb_lbuf_pkg::fails_after_dangle += last_dangle;
        hf_tb_lbuf_pkg::fail_time = $time;
      end
      if (in.lk_issue) begin
        hf_tb_lbuf_pkg::issue_time[in.lk_ptr] = $time;
        hf_tb_lbuf_pkg::issue_from_lb[in.lk_ptr] = in.lk_issue_lb;
      end
      if (o.lk_hit) hf_tb_lbuf_pkg::hits++;
      if (in.lk_issue && in.lk_issue_lb) hf_tb_lbuf_pkg::issued_lb++;
    end
    hf_tb_lbuf_pkg::issuing = in.rst_n && in.lk_issue && in.lk_issue_lb;
    // the model appends nothing in a cycle with enable low, which discards the capture
    hf_tb_lbuf_pkg::appending = in.rst_n && in.enable && model.state == LB_CAPTURING &&
        lanes_in_c();
    named = in.rd_valid && named_in_c(in);
    overflows = overflow_count();
    captures = model.n_capture;
    if (in.rst_n && model.state == LB_CAPTURING && limit_at_named_lane(in))
      hf_tb_lbuf_pkg::limit_at_named++;
    model.update(in);
    if (in.rst_n && model.n_capture > captures) begin
      string body;
      body = $sformatf("head %h tail %h, %0d records, %0d micro-ops", model.head, model.tail,
                       model.body.size(), model.body_uops);
      if (model.n_capture <= 16) $display("NOTE loop-buffer capture at %0t, %s", $time, body);
      if (bodies.exists(body)) bodies[body]++;
      else bodies[body] = 1;
    end
    if (in.rst_n && overflow_count() > overflows) begin
      hf_tb_lbuf_pkg::overflows++;
      hf_tb_lbuf_pkg::overflows_named += named;
      if (hf_tb_lbuf_pkg::overflows <= 64)
        $display("NOTE loop-buffer overflow at %0t, tail %h%s", $time, model.overflow_tail,
                 named ? ", a redirect names a lane in C" : "");
    end
    if (in.rst_n) hf_tb_lbuf_pkg::barred_overflow = model.n_blocked_overflow;
  end

  final begin
    $display("NOTE loop-buffer model: %0d records after a straddling transfer, %0d bodies emptied by a backend redirect, %0d emptied after four misses",
             model.n_second_records, model.n_emptied_redirect, model.n_emptied_stale);
    $display("NOTE loop-buffer model: %0d captures started, triggers refused %0d while supplying, %0d in an issue cycle, %0d as fresh, %0d for the overflow tail, %0d as unconfirmed overlapping loops, %0d as named",
             model.n_trigger, model.n_blocked_supplying, model.n_blocked_issue,
             model.n_blocked_fresh, model.n_blocked_overflow, model.n_blocked_candidate,
             model.n_blocked_named);
    $display("NOTE loop-buffer model: triggers %0d kept inside the body, around the body %0d loaded the outer candidate and %0d found it taken, %0d barred at the measure, %0d set the hold, %0d started a capture, %0d waited for supply to end; %0d bars of outer captures and bodies",
             model.n_blocked_inside, model.n_enclosing, model.n_enclosing_busy,
             model.n_enclosing_barred, model.n_holds, model.n_around_started, model.n_hold_waiting,
             model.n_around_bars);
    $display("NOTE loop-buffer model: %0d triggers counted while held, %0d holds left at their tail, %0d released, outer candidates cleared %0d at an exit, %0d by a redirect, %0d by a far issue, kept against a redirect %0d as committed and %0d as loaded in its cycle, %0d misses counted, %0d more in a pass not counted",
             model.n_hold_counted, model.n_hold_left, model.n_hold_released, model.n_enclosing_exit,
             model.n_enclosing_redirect, model.n_enclosing_far, model.n_enclosing_kept_committed,
             model.n_enclosing_kept_loaded, model.n_misses, model.n_misses_skipped);
    foreach (bodies[body]) $display("NOTE loop-buffer bodies captured: %0d of %s", bodies[body], body);
  end

  function automatic int overflow_count();
    return (model.n_abandon.exists("over 48 micro-ops") ? model.n_abandon["over 48 micro-ops"] : 0) +
        (model.n_abandon.exists("over 16 blocks") ? model.n_abandon["over 16 blocks"] : 0);
  endfunction

  function automatic bit lanes_in_c();
    foreach (model.c_valid[i]) if (model.c_valid[i]) return 1;
    return 0;
  endfunction

  function automatic bit limit_at_named_lane(lb_in in);
    int uops = model.body_uops;
    int blocks = model.records.size();
    bit open_valid = model.open != null;
    ptr_t open_ptr = open_valid ? model.open.ptr : '0;
    foreach (model.c_valid[i]) begin
      ptr_t p;
      bit limit;
      bit lane_named;
      if (!model.c_valid[i]) continue;
      p = uop_ptr(model.c_uop[i]);
      limit = uops == BodyUops || (!open_valid || open_ptr != p) && blocks == Records;
      lane_named = model.c_named[i] || in.names(p);
      if (limit || lane_named) return limit && lane_named;
      open_valid = 1;
      open_ptr = p;
      uops++;
      if (model.c_last[i]) blocks++;
    end
    return 0;
  endfunction

  function automatic bit named_in_c(lb_in in);
    foreach (model.c_valid[i])
      if (model.c_valid[i] && (model.c_named[i] || in.names(uop_ptr(model.c_uop[i])))) return 1;
    return 0;
  endfunction

endmodule

bind hf_lbuf hf_tb_lbuf_mon u_tb_lbuf_mon (.*);
