`include "hf_defs.vh"

package hf_lbuf_model_pkg;

  localparam int VaW = `HF_VA_W;
  localparam int OffW = `HF_OFF_W;
  localparam int Parcels = `HF_PARCELS;
  localparam int Lanes = `HF_DEC_W;
  localparam int UopW = `HF_UOP_W;
  localparam int SlotW = `HF_UC_SLOT_W;
  localparam int BlockUops = `HF_UC_BLOCK_UOPS;
  localparam int BodyUops = `HF_LB_UOPS;
  localparam int Records = `HF_LB_RECORDS;
  localparam int RecW = `HF_LB_REC_W;
  localparam int PtrW = `HF_FTQ_PTR_W;

  typedef bit [VaW-1:0] va_t;
  typedef bit [PtrW-1:0] ptr_t;
  typedef bit [UopW-1:0] uop_t;
  typedef bit [SlotW-1:0] slot_t;
  typedef bit [OffW-1:0] off_t;

  typedef enum int {
    LB_EMPTY,
    LB_CAPTURING,
    LB_CAPTURED
  } lb_state_e;

  typedef enum int {
    END_NONE,
    END_MISMATCH,
    END_REDIRECT,
    END_FLUSH,
    END_DISCARD
  } lb_end_e;

  function automatic bit younger(ptr_t a, ptr_t b);
    return a[PtrW-1] != b[PtrW-1] ? a[PtrW-2:0] < b[PtrW-2:0] : a[PtrW-2:0] > b[PtrW-2:0];
  endfunction

  function automatic ptr_t ptr_after(ptr_t p);
    if (p[PtrW-2:0] == `HF_FTQ_DEPTH - 1) return {~p[PtrW-1], {(PtrW - 1) {1'b0}}};
    return p + 1;
  endfunction

  // FTQ entries from a to b within one lap, negative when b is older than a
  function automatic int ptr_distance(ptr_t a, ptr_t b);
    int d = int'(b[PtrW-2:0]) - int'(a[PtrW-2:0]);
    if (a[PtrW-1] != b[PtrW-1]) d += `HF_FTQ_DEPTH;
    return d;
  endfunction

  // heads and tails compare as addresses, bits 47:1
  function automatic bit addr_le(bit [`HF_VA_W-1:0] a, bit [`HF_VA_W-1:0] b);
    return a[`HF_VA_W-1:1] <= b[`HF_VA_W-1:1];
  endfunction

  function automatic bit addr_eq(bit [`HF_VA_W-1:0] a, bit [`HF_VA_W-1:0] b);
    return a[`HF_VA_W-1:1] == b[`HF_VA_W-1:1];
  endfunction

  // micro-op fields
  function automatic va_t uop_pc(uop_t u);
    return u[`HF_UOP_PC_LSB+:`HF_UOP_PC_W];
  endfunction

  function automatic ptr_t uop_ptr(uop_t u);
    return u[`HF_UOP_FTQ_LSB+:PtrW];
  endfunction

  function automatic bit [2:0] uop_cfi(uop_t u);
    return u[`HF_UOP_CFI_LSB+:3];
  endfunction

  function automatic bit uop_rvc(uop_t u);
    return u[`HF_UOP_RVC];
  endfunction

  function automatic bit uop_taken(uop_t u);
    return u[`HF_UOP_PRED_TAKEN];
  endfunction

  function automatic bit uop_fault(uop_t u);
    return u[`HF_UOP_XCPT];
  endfunction

  function automatic off_t uop_parcel(uop_t u);
    return u[OffW:1];
  endfunction

  // last parcel of the instruction, one past the window for a 32-bit one in the last parcel
  function automatic int uop_last(uop_t u);
    return int'(uop_parcel(u)) + (uop_rvc(u) ? 0 : 1);
  endfunction

  function automatic va_t uop_target(uop_t u);
    bit [63:0] imm = {{32{u[`HF_UOP_IMM_LSB+31]}}, u[`HF_UOP_IMM_LSB+:32]};
    return va_t'(64'(uop_pc(u)) + imm);
  endfunction

  function automatic slot_t slot_of(uop_t u);
    return {u[UopW-1:`HF_UOP_PRED_TAKEN+1], u[`HF_UOP_PRED_TAKEN-1:`HF_UOP_OP_LSB], uop_parcel(u)};
  endfunction

  function automatic bit uop_dangles(uop_t u);
    return uop_last(u) >= Parcels;
  endfunction

  function automatic bit signed [31:0] uop_imm(uop_t u);
    return u[`HF_UOP_IMM_LSB+:32];
  endfunction

  function automatic bit [21:0] context_of(bit [1:0] priv, bit [63:0] satp);
    if (priv == `HF_PRIV_M || satp[63:60] == `HF_SATP_BARE) return {16'h0, priv, 4'h0};
    return {satp[59:44], priv, satp[63:60]};
  endfunction

  class lb_record;
    va_t start;
    bit skip;
    off_t block_end;
    bit taken;
    va_t target;
    bit dangle;
    bit [Parcels-1:0] cfi_end;
    bit jal_valid;
    off_t jal_end;
    slot_t slots[$];

    function string show();
      return $sformatf("start %h skip %0d end %0d taken %0d target %h dangle %0d uops %0d", start,
                       skip, block_end, taken, target, dangle, slots.size());
    endfunction
  endclass

  // one cycle of inputs
  class lb_in;
    bit rst_n;
    bit enable;
    bit [1:0] priv;
    bit [63:0] satp;
    bit pred_flush;
    bit fence_hold;
    bit inv_all;
    bit rd_valid;
    bit rd_all;
    bit rd_keep;
    bit rd_flush_self;
    ptr_t rd_ptr;
    bit rd_ahead;
    bit be_rd_valid;
    bit [1:0] be_rd_kind;
    ptr_t be_rd_ptr;
    off_t be_rd_offset;
    bit be_commit_valid;
    ptr_t be_commit_ptr;
    va_t lk_va;
    off_t lk_end;
    bit lk_taken;
    va_t lk_target;
    bit lk_issue;
    bit lk_issue_lb;
    bit lk_keep;
    bit lk_drop;
    ptr_t lk_ptr;
    bit convert_valid;
    bit rejoin_valid;
    va_t convert_target;
    bit read_valid;
    bit [RecW-1:0] read_index;
    bit dl_fail;
    bit lane_valid[Lanes];
    uop_t lane_uop[Lanes];
    bit lane_last[Lanes];
    off_t lane_start[Lanes];

    function new();
      rst_n = 1;
      enable = 1;
      priv = `HF_PRIV_M;
    endfunction

    function bit names(ptr_t p);
      return rd_valid && (rd_all || p == rd_ptr || younger(p, rd_ptr));
    endfunction

    function bit drops(ptr_t p);
      return rd_valid && (rd_all || younger(p, rd_ptr) || (p == rd_ptr && (rd_flush_self || !rd_keep)));
    endfunction
  endclass

  // outputs expected in the cycle; the compare outputs matter only with cmp_ok
  class lb_out;
    bit lk_hit;
    bit lk_start;
    bit [RecW-1:0] lk_index;
    bit cmp_ok;
    int cmp_index;
    lb_record cmp;
    bit ev_capture;
    bit ev_discard;
    bit ev_end[lb_end_e];
  endclass

  // block being appended in C
  class lb_open;
    ptr_t ptr;
    va_t start;
    bit skip;
    bit named;
    bit refetched;
    uop_t uops[$];
  endclass

  class lb_model;
    lb_state_e state;
    lb_record records[$];
    lb_record body[$];
    int e;
    bit [21:0] context_reg;
    bit [21:0] body_context;

    // capture
    va_t head;
    va_t tail;
    bit first_pending;
    int body_uops;
    ptr_t capture_youngest;
    ptr_t completing_youngest;
    bit overflow_valid;
    va_t overflow_head;
    va_t overflow_tail;
    int overflow_barred;
    bit candidate_valid;
    va_t candidate_tail;
    lb_open open;

    // loop around the body: outer candidate, hold, and the flag of a capture or body started
    // by such a loop
    bit enclosing_valid;
    va_t enclosing_head;
    va_t enclosing_tail;
    ptr_t enclosing_ptr;
    bit enclosing_committed;
    bit enclosing_loaded;
    bit enclosing_left;
    bit pending_bar;
    va_t pending_head;
    va_t pending_tail;
    bit hold;
    va_t hold_head;
    va_t hold_tail;
    int hold_count;
    bit hold_left;
    bit hold_set;
    bit around;

    // watch of a completed body until its newest block commits, backend port registered
    bit watch;
    bit be_valid_reg;
    bit [1:0] be_kind_reg;
    ptr_t be_ptr_reg;
    off_t be_offset_reg;
    ptr_t tail_block_ptr;
    bit commit_valid_reg;
    ptr_t commit_ptr_reg;

    // misses of a supplying body since its last clean pass, a miss counted in this pass, and a
    // pass that has issued record 0
    int misses;
    bit missed;
    bit stale_reg;
    bit from_head;

    // lanes registered at the end of D1, with a mark for a redirect that named them there
    bit c_valid[Lanes];
    uop_t c_uop[Lanes];
    bit c_last[Lanes];
    off_t c_start[Lanes];
    bit c_named[Lanes];
    bit c_dropped[Lanes];

    // supplying pointer
    bit supply_ptr_valid;
    ptr_t supply_ptr;
    bit running;
    bit fresh;
    bit fresh_one_group;
    int fresh_suspect;
    int refetch_suspect;
    bit dropped_open[ptr_t];

    // IF1 read, and slots appended in C that reach the banks in the next cycle
    bit appended;
    bit written_reg;
    bit read_pending;
    int read_index_reg;
    lb_record read_record;

    // events of the previous cycle
    bit ev_capture_reg;
    bit ev_capture_replaced_reg;
    bit ev_discard_reg;
    lb_end_e ev_end_reg;

    // statistics
    string last_abandon;
    int n_trigger;
    int n_capture;
    int n_abandon[string];
    int n_hit;
    int n_issue_lb;
    int n_end[lb_end_e];
    int n_discard;
    int n_blocked_supplying;
    int n_blocked_overflow;
    int n_blocked_fresh;
    int n_blocked_issue;
    int n_blocked_named;
    int n_blocked_candidate;
    int n_blocked_inside;
    int n_enclosing;
    int n_enclosing_busy;
    int n_hold_left;
    int n_enclosing_barred;
    int n_holds;
    int n_hold_waiting;
    int n_hold_counted;
    int n_hold_released;
    int n_around_started;
    int n_around_bars;
    int n_enclosing_exit;
    int n_enclosing_redirect;
    int n_enclosing_far;
    int n_enclosing_kept_committed;
    int n_enclosing_kept_loaded;
    int n_misses_skipped;
    int n_overflow_forgotten;
    int n_rejoin;
    int n_overflows;
    int n_overflow_dropped;
    int n_second_records;
    int n_emptied_redirect;
    int n_emptied_stale;
    int n_misses;
    int n_watch_committed;
    int n_read_skipped;
    int max_body_uops;
    int max_body_blocks;

    function new();
      reset();
    endfunction

    function void reset();
      state = LB_EMPTY;
      records.delete();
      body.delete();
      e = 0;
      context_reg = 0;
      body_context = 0;
      overflow_valid = 0;
      overflow_barred = 0;
      candidate_valid = 0;
      enclosing_valid = 0;
      hold = 0;
      hold_count = 0;
      hold_left = 0;
      around = 0;
      open = null;
      watch = 0;
      be_valid_reg = 0;
      commit_valid_reg = 0;
      misses = 0;
      missed = 0;
      stale_reg = 0;
      from_head = 0;
      foreach (c_valid[i]) c_valid[i] = 0;
      supply_ptr_valid = 0;
      running = 0;
      fresh = 0;
      fresh_suspect = 0;
      refetch_suspect = 0;
      dropped_open.delete();
      read_pending = 0;
      appended = 0;
      written_reg = 0;
      ev_capture_reg = 0;
      ev_discard_reg = 0;
      ev_end_reg = END_NONE;
    endfunction

    function bit record_matches(lb_record r, lb_in in);
      if (r.start[VaW-1:1] != in.lk_va[VaW-1:1]) return 0;
      if (r.block_end != in.lk_end || r.taken != in.lk_taken) return 0;
      if (r.taken && r.target[VaW-1:1] != in.lk_target[VaW-1:1]) return 0;
      return 1;
    endfunction

    // behind a block converted in IF1, and for F0's new block in the cycle of another override
    // that changes a shape when at most one record starts at the target, the first record that
    // starts at the override's target
    function int lookup(lb_in in);
      int at_target = 0;
      if (state != LB_CAPTURED) return e;
      foreach (body[k]) if (body[k].start[VaW-1:1] == in.convert_target[VaW-1:1]) at_target++;
      if (!in.convert_valid && !(in.rejoin_valid && at_target < 2)) return e;
      foreach (body[k])
        if (body[k].start[VaW-1:1] == in.convert_target[VaW-1:1]) return k;
      return 0;
    endfunction

    function bit hit(lb_in in);
      return in.enable && state == LB_CAPTURED && !hold && context_reg == body_context &&
          !emptying() && record_matches(body[lookup(in)], in);
    endfunction

    // the block starts where the record it is compared with starts; fetch may issue it on trial
    function bit starts(lb_in in);
      return in.enable && state == LB_CAPTURED && !hold && context_reg == body_context &&
          !emptying() && body[lookup(in)].start[VaW-1:1] == in.lk_va[VaW-1:1];
    endfunction

    // a registered backend redirect that names the newest block of a watched body or an older
    // one, or a registered fourth miss, empties the body at the end of this cycle
    function bit watch_named();
      bit tail_exit = be_kind_reg == `HF_RDK_MISPRED && be_ptr_reg == tail_block_ptr &&
          be_offset_reg == tail[OffW:1];
      return state == LB_CAPTURED && watch && be_valid_reg && !tail_exit &&
          (be_kind_reg == `HF_RDK_RESTART || !younger(be_ptr_reg, capture_youngest));
    endfunction

    function bit emptying();
      return watch_named() || state == LB_CAPTURED && stale_reg;
    endfunction

    // outputs of the cycle, from the state at its start and the inputs
    function lb_out outputs(lb_in in);
      lb_out o = new();
      o.lk_hit = hit(in);
      o.lk_start = starts(in);
      o.lk_index = RecW'(lookup(in));
      o.cmp_ok = read_pending && state == LB_CAPTURED;
      o.cmp_index = read_index_reg;
      o.cmp = read_record;
      o.ev_capture = in.rst_n && ev_capture_reg;
      o.ev_discard = in.rst_n && ev_discard_reg;
      for (lb_end_e c = END_MISMATCH; c <= END_DISCARD; c = lb_end_e'(int'(c) + 1))
        o.ev_end[c] = in.rst_n && ev_end_reg == c;
      return o;
    endfunction

    function void bar(va_t loop_head, va_t loop_tail);
      overflow_valid = 1;
      overflow_head = loop_head;
      overflow_tail = loop_tail;
      overflow_barred = 0;
    endfunction

    // the bars of a failed capture or body of a loop around the body come after every trigger
    function void bar_later(va_t loop_head, va_t loop_tail);
      pending_bar = 1;
      pending_head = loop_head;
      pending_tail = loop_tail;
      n_around_bars++;
    endfunction

    // a capture of a loop around the body that fails bars that loop, unless it overflowed
    function void abandon(string why, bit overflow = 0);
      if (state != LB_CAPTURING) return;
      n_abandon[why]++;
      last_abandon = why;
      if (overflow) begin
        overflow_valid = 1;
        overflow_head = head;
        overflow_tail = tail;
        overflow_barred = 0;
        n_overflows++;
      end else if (around) begin
        bar_later(head, tail);
      end
      state = LB_EMPTY;
      records.delete();
    endfunction

    function void start_capture(uop_t u, ptr_t p, bit around_body, bit completed);
      va_t loop_head = uop_target(u);
      va_t loop_tail = uop_pc(u);
      n_trigger++;
      if (around_body) n_around_started++;
      candidate_valid = 0;
      hold = 0;
      if (!(addr_le(enclosing_head, loop_head) && addr_le(loop_tail, enclosing_tail)))
        enclosing_valid = 0;
      around = around_body;
      if (completed) ev_capture_replaced_reg = 1;
      state = LB_CAPTURING;
      records.delete();
      head = loop_head;
      tail = loop_tail;
      first_pending = 1;
      body_uops = 0;
      capture_youngest = straddles_taken(u) ? ptr_after(p) : p;
      body_context = context_reg;
    endfunction

    // trigger rules in order, the first that applies decides; returns 1 when a capture starts
    function bit examine_trigger(lb_in in, uop_t u, ptr_t p, bit completed);
      va_t h = uop_target(u);
      va_t t = uop_pc(u);
      ptr_t last_ptr = straddles_taken(u) ? ptr_after(p) : p;
      bit captured = state == LB_CAPTURED;
      bit behind_supply = supply_ptr_valid && younger(supply_ptr, p);
      bit refused = behind_supply || in.lk_issue && in.lk_issue_lb;
      bit held = hold;
      bit within_hold = hold && addr_le(hold_head, h) && addr_le(t, hold_tail);
      bit around_body = captured && addr_le(h, head) && !addr_le(t, tail);
      bit inside_body = captured && addr_le(head, h) && !addr_le(tail, t);
      bit overlaps = captured && addr_le(h, tail) && addr_le(head, t);
      bit started = 0;
      bit set_hold = 0;

      if (open.named) begin
        n_blocked_named++;
        return 0;
      end

      if (fresh && captured && addr_eq(tail, t)) begin
        n_blocked_fresh++;
        if (fresh_one_group) fresh_suspect = 2000;
        return 0;
      end

      if (overflow_valid && addr_le(h, overflow_head) && addr_le(overflow_tail, t)) begin
        n_blocked_overflow++;
        overflow_barred++;
        if (overflow_barred == 16) begin
          overflow_valid = 0;
          n_overflow_forgotten++;
        end
      end else if (around_body && (!hold || within_hold)) begin
        if (hold && addr_eq(t, hold_tail)) begin
          if (refused) n_hold_waiting++;
          else started = 1;
        end else if (enclosing_valid && addr_eq(enclosing_tail, t)) begin
          enclosing_valid = 0;
          if (ptr_distance(enclosing_ptr, last_ptr) < 0 ||
              ptr_distance(enclosing_ptr, last_ptr) > Records) begin
            bar(h, t);
            n_enclosing_barred++;
          end else if (refused) set_hold = 1;
          else started = 1;
        end else if (!enclosing_valid) begin
          enclosing_valid = 1;
          enclosing_head = h;
          enclosing_tail = t;
          enclosing_ptr = last_ptr;
          enclosing_committed = 0;
          enclosing_loaded = 1;
          n_enclosing++;
        end else begin
          n_enclosing_busy++;
        end
        if (started) start_capture(u, p, 1, completed);
      end else if (inside_body || hold && (overlaps || within_hold)) begin
        n_blocked_inside++;
      end else if (behind_supply) begin
        n_blocked_supplying++;
      end else if (in.lk_issue && in.lk_issue_lb) begin
        n_blocked_issue++;
      end else if (overlaps && !(candidate_valid && addr_eq(candidate_tail, t))) begin
        n_blocked_candidate++;
        candidate_valid = 1;
        candidate_tail = t;
      end else begin
        start_capture(u, p, 0, completed);
        started = 1;
      end

      // the 16th other trigger of a held pass means a pass of at least 17 blocks
      if (held && hold && !started && !set_hold && !addr_eq(t, hold_tail)) begin
        n_hold_counted++;
        hold_count++;
        if (hold_count == 16) begin
          hold = 0;
          n_hold_released++;
          if (!hold_left) bar(hold_head, hold_tail);
        end
      end

      if (set_hold) begin
        hold = 1;
        hold_head = h;
        hold_tail = t;
        hold_count = 0;
        hold_left = 0;
        hold_set = 1;
        n_holds++;
      end
      return started;
    endfunction

    function bit is_trigger(uop_t u);
      bit [2:0] cfi = uop_cfi(u);
      return uop_taken(u) && (cfi == `HF_CFI_BR || cfi == `HF_CFI_JAL) && uop_imm(u) <= 0;
    endfunction

    // a straddling transfer that the next block predicts taken
    function bit straddles_taken(uop_t u);
      return uop_taken(u) && uop_dangles(u);
    endfunction

    // the block after a straddling transfer, as the FTQ holds it: no micro-op, end 0, taken
    function lb_record second_record(uop_t last);
      lb_record r = new();
      r.start = {uop_pc(last)[VaW-1:OffW+1] + 1'b1, {(OffW + 1) {1'b0}}};
      r.skip = 1;
      r.block_end = 0;
      r.taken = 1;
      r.dangle = 0;
      r.cfi_end = 0;
      r.jal_valid = 0;
      r.jal_end = 0;
      return r;
    endfunction

    function lb_record close_record(lb_open b);
      lb_record r = new();
      uop_t last = b.uops[$];
      r.start = b.start;
      r.skip = b.skip;
      r.dangle = uop_dangles(last);
      r.block_end = r.dangle ? off_t'(Parcels - 1) : off_t'(uop_last(last));
      r.taken = uop_taken(last) && !r.dangle;
      r.cfi_end = 0;
      r.jal_valid = 0;
      r.jal_end = 0;
      foreach (b.uops[i]) begin
        bit [2:0] cfi = uop_cfi(b.uops[i]);
        if (cfi != `HF_CFI_NONE && uop_last(b.uops[i]) < Parcels) r.cfi_end[uop_last(b.uops[i])] = 1;
        if (!r.jal_valid && (cfi == `HF_CFI_JAL || cfi == `HF_CFI_CALL) && !uop_dangles(b.uops[i])) begin
          r.jal_valid = 1;
          r.jal_end = off_t'(uop_last(b.uops[i]));
        end
        r.slots.push_back(slot_of(b.uops[i]));
      end
      return r;
    endfunction

    // C: the lanes registered in the cycle before
    function void append_lanes(lb_in in, bit start_enclosing_valid, va_t start_enclosing_tail,
                               output bit completed, output bit started);
      bit last_here[ptr_t];
      bit ovf_valid_before = overflow_valid;
      va_t ovf_head_before = overflow_head;
      va_t ovf_tail_before = overflow_tail;
      int ovf_barred_before = overflow_barred;
      int overflows_before = n_overflows;
      ptr_t ovf_ptr;
      bit ovf_found = 0;

      // A redirect in C comes too late to steer the lanes: they are appended and examined as
      // without it, and the capture is abandoned at the end of the cycle. A lane it names counts
      // as abandoned after its own checks for the overflow tail of the lanes after it.
      bit stopped = 0;
      completed = 0;
      started = 0;
      for (int i = 0; i < Lanes; i++) if (c_valid[i] && c_last[i]) last_here[uop_ptr(c_uop[i])] = 1;
      for (int i = 0; i < Lanes; i++) begin
        uop_t u;
        ptr_t p;
        bit named;
        bit new_block;
        if (!c_valid[i]) continue;
        u = c_uop[i];
        p = uop_ptr(u);
        named = c_named[i] || in.names(p);

        // a new block
        new_block = open == null || open.ptr != p;
        if (new_block) begin
          if (open != null && state == LB_CAPTURING) abandon("unfinished block");
          open = new();
          open.ptr = p;
          if (dropped_open.exists(p)) begin
            open.refetched = 1;
            dropped_open.delete(p);
          end
          open.start = {uop_pc(u)[VaW-1:OffW+1], c_start[i], 1'b0};
          open.skip = uop_parcel(u) != c_start[i];
          if (state == LB_CAPTURING) begin
            if (first_pending && open.start != head) abandon("first block not at the head");
            first_pending = 0;
          end
        end
        // named in D1, or in C before the cycle of its last lane
        open.named |= c_named[i] || in.names(p) && !last_here.exists(p);
        open.uops.push_back(u);

        // the loop around the body, or the held loop, was left at its tail
        if (start_enclosing_valid && addr_eq(uop_pc(u), start_enclosing_tail) && !uop_taken(u))
          enclosing_left = 1;
        if (hold && !hold_set && addr_eq(uop_pc(u), hold_tail) && !uop_taken(u)) begin
          hold_left = 1;
          hold_count = 0;
          n_hold_left++;
        end

        // a lane dropped in D1 and a tail that is not taken abandon before the lane's own checks
        if (state == LB_CAPTURING) begin
          appended = 1;
          capture_youngest = p;
          if (c_dropped[i]) abandon("redirect");
          else if (uop_pc(u) == tail && !uop_taken(u)) abandon("loop exit");
        end
        if (state == LB_CAPTURING) begin
          if (new_block && records.size() == Records) abandon("over 16 blocks", !stopped);
          else if (body_uops == BodyUops) abandon("over 48 micro-ops", !stopped);
          else body_uops++;
          if (uop_fault(u)) abandon("fault micro-op");
          if (c_named[i]) abandon("redirect");
          if (named) stopped = 1;
        end

        if (open.refetched && (state == LB_CAPTURING || c_last[i] && is_trigger(u)))
          refetch_suspect = 2000;
        if (c_last[i]) begin
          bit completes = 0;
          if (state == LB_CAPTURING) begin
            records.push_back(close_record(open));

            // the block after a straddling transfer, found after the lane's own checks
            if (straddles_taken(u)) begin
              if (records.size() == Records) abandon("over 16 blocks", !stopped);
              else begin
                records.push_back(second_record(u));
                capture_youngest = ptr_after(p);
                n_second_records++;
              end
            end
            if (state == LB_CAPTURING && uop_pc(u) == tail && uop_taken(u)) completes = 1;
          end
          if (completes) begin
            state = LB_CAPTURED;
            tail_block_ptr = p;
            completing_youngest = capture_youngest;
            body = records;
            records = {};
            foreach (body[k]) body[k].target = body[(k + 1) % body.size()].start;
            completed = 1;
            fresh = 1;
            fresh_one_group = started;
            n_capture++;
            if (body_uops > max_body_uops) max_body_uops = body_uops;
            if (body.size() > max_body_blocks) max_body_blocks = body.size();
          end else if (state != LB_CAPTURING && is_trigger(u)) begin
            if (examine_trigger(in, u, p, completed)) started = 1;
          end
          open = null;
        end
        if (!ovf_found && n_overflows != overflows_before) begin
          ovf_found = 1;
          ovf_ptr = p;
        end
      end

      // A redirect in C that drops the overflowing lane comes too late to steer the lanes, and
      // leaves the overflow loop and its count as they were before the cycle.
      if (ovf_found && in.drops(ovf_ptr)) begin
        overflow_valid = ovf_valid_before;
        overflow_head = ovf_head_before;
        overflow_tail = ovf_tail_before;
        overflow_barred = ovf_barred_before;
        n_overflow_dropped++;
      end
    endfunction

    // end of the cycle
    function void update(lb_in in);
      bit discard;
      bit end_event;
      bit rd_end;
      bit completed = 0;
      bit capture_named = 0;
      bit started = 0;
      bit captured_before = state == LB_CAPTURED;
      int looked_up = lookup(in);
      lb_record body_before[$] = body;
      va_t head_start = captured_before ? body[0].start : '0;
      lb_end_e cause;
      bit empty_now;
      bit empty_named;
      bit emptied = 0;
      bit commit_hit;
      bit miss;
      bit pass;
      bit far_issue;
      bit head_issue;
      bit start_enclosing_valid = enclosing_valid;
      va_t start_enclosing_tail = enclosing_tail;
      bit enclosing_named;
      bit enclosing_done;
      bit stale_next;

      if (!in.rst_n) begin
        reset();
        context_reg = context_of(in.priv, in.satp);
        return;
      end

      discard = in.fence_hold || in.inv_all || !in.enable ||
          (state != LB_EMPTY && context_reg != body_context);
      // a redirect that keeps a block fetch has not taken drops nothing fetch holds, the
      // override of a converted block leaves the record at its target expected, and the
      // override that keeps the newest block, issued on trial, drops nothing either
      rd_end = in.rd_valid && !(in.rd_keep && !in.rd_all &&
                                (in.rd_ahead || in.convert_valid || in.lk_keep));
      end_event = rd_end || in.pred_flush || in.dl_fail || (in.lk_issue && !in.lk_issue_lb) ||
          in.lk_drop;

      // from the state at the start of the cycle; one miss a pass counts, a pass starts at
      // every issue at the head, and a redirect does not keep a pass from being clean
      empty_now = emptying();
      empty_named = watch_named();
      commit_hit = watch && commit_valid_reg && commit_ptr_reg == capture_youngest;
      head_issue = captured_before && in.lk_issue && in.lk_va[VaW-1:1] == head_start[VaW-1:1];
      miss = (in.lk_issue && !in.lk_issue_lb && !hit(in) || in.lk_drop) && running && !hold &&
          !rd_end && !in.pred_flush && !in.dl_fail && !in.convert_valid;
      if (miss && missed && !head_issue) begin
        miss = 0;
        n_misses_skipped++;
      end
      pass = captured_before && in.lk_issue && in.lk_issue_lb &&
          looked_up == body_before.size() - 1 && (from_head || looked_up == 0) &&
          !in.pred_flush && !in.dl_fail;
      // an older block was fetched again after a redirect and is not far
      far_issue = enclosing_valid && in.lk_issue && younger(in.lk_ptr, enclosing_ptr) &&
          ptr_distance(enclosing_ptr, in.lk_ptr) > 32;
      enclosing_done = enclosing_valid && commit_valid_reg && commit_ptr_reg == enclosing_ptr;
      enclosing_named = enclosing_valid && !enclosing_committed && in.names(enclosing_ptr);
      enclosing_loaded = 0;
      enclosing_left = 0;
      pending_bar = 0;
      hold_set = 0;

      // IF1 read, presented in the next cycle; no read is made while appended slots are written
      read_pending = in.read_valid && state == LB_CAPTURED && !written_reg;
      if (in.read_valid && state == LB_CAPTURED && written_reg) n_read_skipped++;
      // a read past the last record has no model record, and the monitor reports it
      if (read_pending) begin
        read_index_reg = int'(in.read_index);
        read_record = read_index_reg < body.size() ? body[read_index_reg] : null;
      end
      if (in.lk_issue && in.lk_issue_lb) n_issue_lb++;
      if (hit(in)) n_hit++;

      // capture
      ev_capture_replaced_reg = 0;
      appended = 0;
      if (!discard) begin
        append_lanes(in, start_enclosing_valid, start_enclosing_tail, completed, started);
        if (in.rd_valid && (state == LB_CAPTURING || completed) &&
            (in.rd_all || capture_youngest == in.rd_ptr || younger(capture_youngest, in.rd_ptr))) begin
          if (state == LB_CAPTURED) begin
            state = LB_EMPTY;
            body.delete();
            capture_named = 1;
            n_capture--;
            n_abandon["redirect"]++;
            if (around) bar_later(head, tail);
          end
          abandon("redirect");
        end

        // a body completed and replaced within the group is counted only when its own block is
        // not named
        if (completed && !capture_named && state != LB_CAPTURED && in.names(completing_youngest)) begin
          capture_named = 1;
          n_capture--;
        end

        // a watched body named by the backend, or one that missed four times, unless replaced;
        // only the first bars a loop around the body
        if (empty_now && !started) begin
          if (empty_named) n_emptied_redirect++;
          else n_emptied_stale++;
          state = LB_EMPTY;
          body.delete();
          emptied = 1;
          enclosing_valid = 0;
          hold = 0;
          if (around && empty_named) bar_later(head, tail);
        end
        if (pending_bar) bar(pending_head, pending_tail);

        // an open block is named between its groups as well
        if (open != null && in.names(open.ptr)) open.named = 1;

        // the lanes of a dropped block that come later belong to a new instance of it
        if (open != null && in.drops(open.ptr)) begin
          dropped_open[open.ptr] = 1;
          open = null;
        end
      end else begin
        if (state != LB_EMPTY) n_discard++;
        state = LB_EMPTY;
        records.delete();
        body.delete();
        open = null;
        enclosing_valid = 0;
        hold = 0;
      end

      // ends of supply and their cause; a capture start replaces the body, and the hold stops hits
      if (discard || started || emptied || hold_set) cause = END_DISCARD;
      else if (in.pred_flush) cause = END_FLUSH;
      else if (rd_end) cause = END_REDIRECT;
      else if (end_event) cause = END_MISMATCH;
      else cause = END_NONE;
      ev_end_reg = running ? cause : END_NONE;
      if (running && cause != END_NONE) n_end[cause]++;
      if (cause != END_NONE) running = 0;
      else if (in.lk_issue && in.lk_issue_lb) running = 1;

      // pass flag, cleared with priority and not by a redirect
      if (captured_before && in.lk_issue && in.lk_issue_lb && looked_up == 0) from_head = 1;
      if (in.lk_issue && !in.lk_issue_lb || in.dl_fail || in.lk_drop || in.pred_flush || discard ||
          started || completed || emptied || hold_set)
        from_head = 0;

      // a body is fresh from its completion, within the group too, until the head issues at IF0
      if (!completed && head_issue) fresh = 0;
      if (state != LB_CAPTURED) fresh = 0;

      // After a known divergence the two sides agree again only from a discard on.
      if (discard) begin
        if (fresh_suspect > 2) fresh_suspect = 2;
        if (refetch_suspect > 2) refetch_suspect = 2;
      end
      if (fresh_suspect > 0) fresh_suspect--;
      if (refetch_suspect > 0) refetch_suspect--;
      written_reg = appended;
      ev_capture_reg = completed && !capture_named;
      ev_discard_reg = discard && captured_before;

      // the watch runs from completion until the newest block commits
      if (discard || started || emptied) watch = 0;
      else if (commit_hit) begin
        watch = 0;
        n_watch_committed++;
      end
      if (completed) watch = 1;

      // the fourth miss while supplying without a clean pass empties the body
      if (miss) n_misses++;
      stale_next = miss && misses == 3 && !discard && !started;
      if (miss && misses < 3) misses++;
      if (miss) missed = 1;
      else if (head_issue) missed = 0;
      if (pass || discard || started || completed || emptied || hold_set) begin
        misses = 0;
        missed = 0;
      end
      stale_reg = stale_next;
      be_valid_reg = in.be_rd_valid;
      be_kind_reg = in.be_rd_kind;
      be_ptr_reg = in.be_rd_ptr;
      be_offset_reg = in.be_rd_offset;
      commit_valid_reg = in.be_commit_valid;
      commit_ptr_reg = in.be_commit_ptr;

      // The supply rule refuses every trigger of an lk_issue_lb cycle before the candidate rule,
      // so its clear comes last.
      if (discard || in.lk_issue && in.lk_issue_lb) candidate_valid = 0;

      // The lane, far and redirect clears act on the candidate as it stood at the start of the
      // cycle, and a candidate loaded in the cycle is kept.
      if (enclosing_loaded && in.names(enclosing_ptr)) n_enclosing_kept_loaded++;
      if (!enclosing_loaded && enclosing_valid && enclosing_committed && in.names(enclosing_ptr))
        n_enclosing_kept_committed++;
      if (!enclosing_loaded && enclosing_valid) begin
        if (enclosing_left) n_enclosing_exit++;
        else if (far_issue) n_enclosing_far++;
        else if (enclosing_named) n_enclosing_redirect++;
        if (enclosing_left || far_issue || enclosing_named) enclosing_valid = 0;
        if (enclosing_done) enclosing_committed = 1;
      end
      if (state == LB_EMPTY) enclosing_valid = 0;
      if (state != LB_CAPTURED) hold = 0;

      // expected record; the state row reads the state at the start of the cycle, and a block
      // that misses names the first record that starts at its FTQ target
      if (discard || completed || !captured_before || hold_set) e = 0;
      else if (in.lk_issue && in.lk_issue_lb) e = (looked_up + 1) % body_before.size();
      else if (in.lk_issue) begin
        e = 0;
        foreach (body_before[k])
          if (body_before[k].start[VaW-1:1] == in.lk_target[VaW-1:1]) begin
            e = k;
            if (k != 0) n_rejoin++;
            break;
          end
      end else if (end_event) e = 0;
      else if (in.convert_valid) e = looked_up;

      // supplying pointer: redirect and lanes first, then the issue, then the clears
      if (supply_ptr_valid && in.drops(supply_ptr)) supply_ptr = in.rd_ptr;
      for (int i = 0; i < Lanes; i++)
        if (c_valid[i] && (uop_ptr(c_uop[i]) == supply_ptr || younger(uop_ptr(c_uop[i]), supply_ptr)))
          supply_ptr_valid = 0;
      if (in.lk_issue && in.lk_issue_lb) begin
        supply_ptr_valid = 1;
        supply_ptr = in.lk_ptr;
      end
      if (in.rd_valid && in.rd_all || in.fence_hold) supply_ptr_valid = 0;

      // D1 lanes into C
      for (int i = 0; i < Lanes; i++) begin
        c_valid[i] = in.lane_valid[i];
        c_uop[i] = in.lane_uop[i];
        c_last[i] = in.lane_last[i];
        c_start[i] = in.lane_start[i];
        c_named[i] = in.lane_valid[i] && in.names(uop_ptr(in.lane_uop[i]));
        c_dropped[i] = in.lane_valid[i] && in.drops(uop_ptr(in.lane_uop[i]));
      end

      context_reg = context_of(in.priv, in.satp);
    endfunction
  endclass

endpackage
