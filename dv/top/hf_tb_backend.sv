`include "hf_defs.vh"

interface hf_tb_backend_if (
    input logic clk
);
  logic rst_n;
  logic [`HF_DEC_W-1:0] uop_valid;
  logic uop_ready;
  logic [`HF_DEC_W*`HF_UOP_W-1:0] uop_data;
  logic redirect_valid;
  logic [`HF_RDK_W-1:0] redirect_kind;
  logic [`HF_FTQ_PTR_W-1:0] redirect_ptr;
  logic [`HF_OFF_W-1:0] redirect_offset;
  logic redirect_rvc;
  logic redirect_first;
  logic [`HF_CFI_W-1:0] redirect_cfi;
  logic redirect_taken;
  logic [63:0] redirect_target;
  logic commit_valid;
  logic [`HF_FTQ_PTR_W-1:0] commit_ptr;
  logic fence_valid;
  logic fence_ready;
  logic fence_kind;
  logic fence_addr_valid;
  logic [63:0] fence_addr;
  logic fence_asid_valid;
  logic [`HF_ASID_W-1:0] fence_asid;
  int axi_outstanding;
  int ptw_outstanding;
  // last R beat of a refill, and an icache compare of a demand read, with its outcome
  logic refill_last;
  logic ic_compare;
  logic ic_hit;
  logic [63:0] satp;
  logic [1:0] priv;
endinterface

class hf_tb_backend;

  typedef bit [`HF_UOP_W-1:0] uop_t;
  typedef bit [`HF_FTQ_PTR_W-1:0] ptr_t;

  typedef struct {
    int unsigned idx;
    bit [63:0] pc;
    ptr_t ftq;
    bit first;
    bit rvc;
    bit [2:0] cfi;
    longint unsigned due;
  } record_t;

  typedef struct {
    ptr_t ptr;
    int unsigned first_idx;
    int unsigned delivered;
    int unsigned retired;
    bit closed;
  } block_t;

  virtual hf_tb_backend_if vif;
  hf_tb_scoreboard sb;
  hf_tb_refdec refdec;

  bit [63:0] trace_pc[$];
  bit [31:0] trace_insn[$];

  // settings
  int ready_pct;
  // Rename stalls. With stall_permille set, a stall of stall_min to stall_max cycles starts
  // with that chance in 1,000 in a ready cycle, beside the random ready of ready_pct. Otherwise,
  // with stall_max set, rename is held in stalls of stall_min to stall_max cycles, as often as
  // leaves it ready in ready_pct of cycles. Those stalls come from a stream of their own, drawn
  // once a cycle from a seed taken before the backend starts, so two runs of one seed see the
  // same stalls in the same cycles whatever the front end does.
  int stall_permille;
  int stall_min;
  int stall_max;
  int stall_left;
  bit [31:0] stall_state;
  int retire_min;
  int retire_max;
  // cycles from the first wrong-path micro-op at rename to the redirect that resolves it
  int resolve_min;
  int resolve_max;
  int inject_period;
  int fence_period;
  int fence_count;
  bit fence_vma;
  // each fence a fence.i or an sfence.vma at random
  bit fence_mix;
  bit [`HF_ASID_W-1:0] asid;
  int lat_mode;
  int lat_gap;
  bit restart_on_reset;
  bit [63:0] start_pc;
  bit bad_target_mode;
  // the invalid address is reset_pc itself, so no restart is sent in the first cycle
  bit bad_reset;
  bit [63:0] bad_target;
  bit [3:0] bad_cause;
  int unsigned watchdog_limit;
  bit uop_log;
  int fault_stop;
  // cycles after a fetch fault in which no micro-op may arrive, and the end of that window
  int quiet_after_fault;
  longint unsigned quiet_until;
  bit [3:0] fault_page_cause[bit [63:0]];
  int ooo_pct;
  int ooo_gap_min;

  // a second redirect in the cycle after an injected one or a mispredict, naming an older
  // micro-op; and a restart in the cycle after a predictor-flush redirect
  int burst_pct;
  bit burst_armed;
  bit pflush_restart;
  bit pflush_restart_due;
  int unsigned pflush_idx;
  longint unsigned last_redirect_cycle;
  ptr_t last_redirect_ptr;
  bit last_redirect_named;
  int unsigned back_to_back;
  int unsigned back_to_back_same_block;
  int unsigned ooo_next_cycle;
  int unsigned pflush_restarts;
  int unsigned mispredict_commits;
  int unsigned refetch_commits;

  // fetch running into an invalid address: the trace ends one parcel before it, and the fault
  // micro-op at runoff_pc is expected next, then silence until the restart
  bit runoff_mode;
  bit [63:0] runoff_pc;
  bit [3:0] runoff_cause;
  int runoff_rounds;
  int unsigned runoff_restart_idx;
  int runoff_done;
  bit runoff_seen;
  longint unsigned runoff_due;

  // satp written with a restart when delivery reaches satp_switch_idx
  bit satp_switch_pending;
  int unsigned satp_switch_idx;
  bit [63:0] satp_switch_value;
  int satp_switches;

  // address-space switches with a flush, each to a new ASID, preferably with a walk in flight
  int asid_switch_max;
  int asid_switches;
  int asid_switches_with_walks;
  longint unsigned next_switch_cycle;
  // set by a switch until the walks it found in flight have answered
  bit switch_drain;

  // privilege or translation-mode switches, each with a flush redirect, ctx_period cycles apart
  int ctx_kind;
  int ctx_switch_max;
  int ctx_switches;
  int ctx_period;
  longint unsigned next_ctx_cycle;

  // progress
  longint unsigned cycle;
  int unsigned exp_idx;
  record_t pending[$];
  block_t blocks[$];
  bit tail_valid;
  ptr_t tail_ptr;
  bit have_last_good;
  record_t last_good;
  bit wrong_pending;
  record_t wrong_uop;
  longint unsigned wrong_due;
  bit fault_pending;
  longint unsigned fault_due;
  bit redirect_now;
  bit in_reset;
  longint unsigned last_retire_cycle;
  bit trace_done;
  longint unsigned trace_done_cycle;
  // The measured span runs from the cycle in which trace entry span_from reaches rename, counted
  // from 1 (the first entry when 0), to the cycle of entry span_from + span_count, or of the last
  // entry when span_count is 0.
  int unsigned span_from;
  int unsigned span_count;
  bit span_started;
  bit span_ended;
  longint unsigned span_start_cycle;
  longint unsigned span_end_cycle;
  bit done;
  bit hold;
  bit failed;
  string fail_reason;

  // fences and predictor flush
  bit fence_busy;
  bit fence_wait_redirect;
  longint unsigned fence_start_cycle;
  longint unsigned fence_due;
  longint unsigned fence_ready_cycle;
  longint unsigned next_fence_cycle;
  int fences_done;
  int fences_with_misses;
  int fences_in_stall;
  bit pflush_request;
  bit pflush_sent;
  // set from the CMD[0] write or the CTRL write before the context_switch pulse until the
  // backend's own flush redirect, so that no other flush redirect takes the request
  bit pflush_quiet;
  bit pflush_check;
  longint unsigned pflush_cycle;
  int pflushes_done;

  // younger wrong-path branches resolved ahead of the older mispredict
  bit have_last_any;
  ptr_t last_any_ftq;
  record_t wrong_branch;
  bit wrong_branch_valid;
  bit wrong_branch_pred_taken;
  bit [63:0] wrong_branch_target;
  bit ooo_sent;
  int unsigned ooo_pairs;
  int unsigned ooo_candidates;

  // control transfers repaired by a mispredict, by trace entry
  bit mispredicted[int unsigned];

  // mispredicts whose rewrite still holds. A later replay, flush or restart that delivers the
  // instruction again cuts or discards the rewritten block, so the entry is removed there.
  bit repair_holds[int unsigned];

  // invalid redirect target
  bit bad_active;
  bit bad_seen;
  longint unsigned bad_until;

  // redirect latency
  bit lat_pending;
  longint unsigned lat_cycle;
  longint unsigned lat_time;
  // latency redirects to the loop head whose first block the loop buffer did not supply
  int lat_other_samples;
  int lat_other_max;
  bit lat_straddle;
  longint unsigned next_lat_cycle;
  int lat_samples;
  int lat_max;
  int lat_straddle_samples;
  int lat_straddle_max;
  longint lat_sum;
  int unsigned hot_start[bit [63:0]];
  // retirement held before each latency redirect until delivery has stopped for 20 cycles, which
  // with rename ready means the FTQ is full
  bit lat_full;
  bit retire_hold;
  longint unsigned hold_start;
  longint unsigned last_uop_cycle;
  int lat_full_samples;
  // retirement held for lat_hold cycles before each latency redirect instead, and a redirect
  // that names a later instruction of the youngest block delivered
  int lat_hold;
  bit lat_youngest;
  int lat_youngest_samples;
  // latency redirects whose first two commits came in the cycle after and the one after that
  int lat_commit_watch;
  int lat_commit_pattern;
  // A latency sample counts as an icache hit when the first two demand compares after the
  // redirect, those of N and N+1, both hit. Hits are also sorted by a refill's last R beat in
  // cycle 1 or 2, which would install in cycle 2 or 3, on the IF1 read of N or N+1.
  bit lat_refill;
  int lat_compares;
  bit lat_ic_miss;
  bit [2:0] lat_refill_at;
  int lat_hit_samples;
  int lat_hit_max;
  int lat_miss_samples;
  int lat_miss_max;
  int lat_near_samples;
  int lat_near_max;
  int lat_near1_samples;
  int lat_near2_samples;

  // the empty block after a straddling transfer with pred_taken is committed right after the
  // transfer's block, not when the next block's first micro-op arrives. Only a direct transfer
  // that the trace takes qualifies, because the transfer's block must not commit ahead of the
  // mispredict that would name it.
  bit prompt_empty_commit;
  longint unsigned first_uop_cycle;

  // block rate window
  bit in_window;
  longint unsigned window_cycles;
  longint unsigned window_blocks;

  // statistics, cleared by reset like the counters
  int unsigned commits;
  int unsigned br_mispredicts;
  int unsigned mispredicts;
  // every redirect presented since reset
  int unsigned redirects_sent;
  int unsigned replays;
  int unsigned flushes;
  int unsigned restarts;
  int unsigned injections;
  int unsigned faults_seen;
  longint unsigned retired_total;
  int unsigned same_cycle_commits;

  function new(virtual hf_tb_backend_if vif, hf_tb_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    refdec = sb.refdec;
    ready_pct = 100;
    stall_permille = 0;
    stall_min = 0;
    stall_max = 0;
    stall_left = 0;
    retire_min = 1;
    retire_max = 8;
    resolve_min = 0;
    resolve_max = 6;
    inject_period = 0;
    fence_period = 0;
    fence_count = 0;
    fence_vma = 0;
    fence_mix = 0;
    asid = 0;
    lat_mode = 0;
    lat_gap = 48;
    restart_on_reset = 0;
    start_pc = 64'h8000_0000;
    bad_target_mode = 0;
    bad_reset = 0;
    bad_target = 0;
    bad_cause = 0;
    watchdog_limit = 20000;
    uop_log = $test$plusargs("uop_log");
    fault_stop = 2;
    quiet_after_fault = 0;
    quiet_until = 0;
    ooo_pct = 0;
    ooo_gap_min = 2;
    burst_pct = 0;
    burst_armed = 0;
    pflush_restart = 0;
    pflush_restart_due = 0;
    last_redirect_cycle = 0;
    back_to_back = 0;
    back_to_back_same_block = 0;
    last_redirect_named = 0;
    last_redirect_ptr = 0;
    ooo_next_cycle = 0;
    pflush_restarts = 0;
    mispredict_commits = 0;
    refetch_commits = 0;
    overwritten_branches = 0;
    loop_exit_blocks = 0;
    program_fences = 0;
    machine_mode = 0;
    invalid_faults = 0;
    remap_page = 0;
    remap_alt = 0;
    remaps_done = 0;
    program_fences_done = 0;
    fences_i_with_misses = 0;
    runoff_mode = 0;
    runoff_rounds = 0;
    runoff_restart_idx = 0;
    runoff_done = 0;
    satp_switch_pending = 0;
    satp_switches = 0;
    asid_switch_max = 0;
    asid_switches = 0;
    asid_switches_with_walks = 0;
    next_switch_cycle = 0;
    switch_drain = 0;
    ctx_kind = 0;
    ctx_switch_max = 0;
    ctx_switches = 0;
    ctx_period = 1500;
    next_ctx_cycle = 0;
    ooo_pairs = 0;
    ooo_candidates = 0;
    cycle = 0;
    in_reset = 1;
    done = 0;
    hold = 0;
    failed = 0;
    fail_reason = "";
    pflush_request = 0;
    pflush_quiet = 0;
    fences_done = 0;
    fences_with_misses = 0;
    fences_in_stall = 0;
    pflushes_done = 0;
    lat_samples = 0;
    lat_max = 0;
    lat_other_samples = 0;
    lat_other_max = 0;
    lat_straddle_samples = 0;
    lat_straddle_max = 0;
    lat_sum = 0;
    lat_full = 0;
    retire_hold = 0;
    hold_start = 0;
    last_uop_cycle = 0;
    lat_full_samples = 0;
    lat_hold = 0;
    lat_youngest = 0;
    lat_youngest_samples = 0;
    lat_commit_watch = 0;
    lat_commit_pattern = 0;
    lat_refill = 0;
    lat_hit_samples = 0;
    lat_hit_max = 0;
    lat_miss_samples = 0;
    lat_miss_max = 0;
    lat_near_samples = 0;
    lat_near_max = 0;
    lat_near1_samples = 0;
    lat_near2_samples = 0;
    prompt_empty_commit = 0;
    first_uop_cycle = 0;
    span_from = 0;
    span_count = 0;
    window_cycles = 0;
    window_blocks = 0;
    next_fence_cycle = 0;
    clear_state();
  endfunction

  // a failure that stops the run, by class
  function void fail(string kind, string reason);
    if (!failed) fail_reason = reason;
    failed = 1;
    hf_tb_pkg::failure(kind, reason, 1);
  endfunction

  // micro-ops at invalid fetch addresses: one fault, then nothing until the next redirect
  bit machine_mode;
  bit invalid_fault_seen;
  int invalid_faults;

  // page whose stores are held back; the walker maps it to remap_alt when sfence.vma retires
  bit [63:0] remap_page;
  bit [63:0] remap_alt;
  int remaps_done;

  // committed stores by trace entry, as bytes for the memory model
  hf_tb_pkg::hf_tb_store_t stores[int unsigned][$];
  bit program_fences;
  bit fence_shadow;
  bit program_fence_waiting;
  bit program_fence_vma;
  longint unsigned program_fence_deadline;
  int program_fences_done;
  int fences_i_with_misses;

  function bit load_stores(string path);
    int fd;
    int unsigned index;
    bit [63:0] addr;
    int size;
    bit [63:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fscanf(fd, "%d %h %d %h\n", index, addr, size, data) == 4)
    for (int k = 0; k < size; k++) begin
      hf_tb_pkg::hf_tb_store_t store;
      if (remap_page != 0 && ((addr + k) >> 12) == (remap_page >> 12)) continue;
      store.addr = addr + k;
      store.data = data[8*k+:8];
      stores[index].push_back(store);
    end
    $fclose(fd);
    return 1;
  endfunction

  function bit fetch_address_valid(bit [63:0] address);
    if (machine_mode || vif.satp[63:60] == `HF_SATP_BARE) return address[63:44] == 0;
    if (vif.satp[63:60] == `HF_SATP_SV39) return address[63:38] == '0 || address[63:38] == '1;
    return address[63:47] == '0 || address[63:47] == '1;
  endfunction

  // only a fault micro-op can show an address outside the mode's range, so under Sv48 a wrong
  // fetch of a wrapped address is found by the stream comparison instead
  function void check_fetch_address(uop_t u);
    bit [47:0] pc;
    bit [3:0] cause;
    pc = hf_tb_scoreboard::pc_of(u);
    cause = machine_mode || vif.satp[63:60] == `HF_SATP_BARE ? `HF_XC_IAF : `HF_XC_IPF;
    if (invalid_fault_seen) begin
      sb.error($sformatf("micro-op at pc %h after the fault at an invalid fetch address", pc));
      return;
    end
    if (fetch_address_valid(hf_tb_scoreboard::address_of(u))) return;
    invalid_fault_seen = 1;
    invalid_faults++;
    if (!u[`HF_UOP_XCPT] || u[`HF_UOP_XC_LSB+:`HF_XC_W] != cause)
      sb.error($sformatf("micro-op at invalid fetch address %h is not a fault with cause %0d: %s", pc,
                         cause, hf_tb_scoreboard::fmt_uop(u)));
  endfunction

  // trace entries of a position-independent page moved to another page
  function void relocate(bit [63:0] from, bit [63:0] to);
    foreach (trace_pc[i]) if ((trace_pc[i] >> 12) == (from >> 12)) trace_pc[i] = trace_pc[i] - from + to;
  endfunction

  static function bit is_fence_i(bit [31:0] insn);
    return (insn & 32'h0000_707f) == 32'h0000_100f;
  endfunction

  static function bit is_sfence_vma(bit [31:0] insn);
    return (insn & 32'hfe00_7fff) == 32'h1200_0073;
  endfunction

  // one hex field of a trace line from position at, which moves past it
  static function bit hex_field(string line, ref int at, output bit [63:0] value);
    int digits;
    byte c;
    value  = 0;
    digits = 0;
    while (at < line.len() && (line[at] == " " || line[at] == "\t")) at++;
    while (at < line.len()) begin
      c = line[at];
      if (c >= "0" && c <= "9") value = {value[59:0], 4'(c - "0")};
      else if (c >= "a" && c <= "f") value = {value[59:0], 4'(c - "a" + 10)};
      else if (c >= "A" && c <= "F") value = {value[59:0], 4'(c - "A" + 10)};
      else break;
      digits++;
      at++;
    end
    return digits > 0;
  endfunction

  // Lines are read with $fgets and parsed here, because $fscanf took several seconds for
  // the traces of the branch kernels.
  function bit load_trace(string path);
    int fd;
    int at;
    string line;
    bit [63:0] pc;
    bit [63:0] insn;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() <= 1) continue;
      at = 0;
      if (!hex_field(line, at, pc) || !hex_field(line, at, insn)) break;
      trace_pc.push_back(pc);
      trace_insn.push_back(insn[31:0]);
    end
    $fclose(fd);
    return trace_pc.size() > 0;
  endfunction

  function void clear_state();
    exp_idx = 0;
    quiet_until = 0;
    pending.delete();
    blocks.delete();
    have_last_good = 0;
    wrong_pending = 0;
    fault_pending = 0;
    redirect_now = 0;
    runoff_seen = 0;
    invalid_fault_seen = 0;
    fence_shadow = 0;
    program_fence_waiting = 0;
    have_last_any = 0;
    wrong_branch_valid = 0;
    ooo_sent = 0;
    trace_done = 0;
    span_started = 0;
    span_ended = 0;
    fence_busy = 0;
    fence_wait_redirect = 0;
    pflush_sent = 0;
    pflush_check = 0;
    pflush_quiet = 0;
    bad_active = 0;
    bad_seen = 0;
    lat_pending = 0;
    next_lat_cycle = cycle + 200;
    in_window = 0;
    commits = 0;
    br_mispredicts = 0;
    mispredicts = 0;
    redirects_sent = 0;
    replays = 0;
    flushes = 0;
    restarts = 0;
    injections = 0;
    faults_seen = 0;
    retired_total = 0;
    same_cycle_commits = 0;
    last_retire_cycle = cycle;
    sb.redirected(start_pc, 0, 0);
  endfunction

  // output defaults for the coming clock edge
  function void drive_idle();
    vif.uop_ready = 1'b0;
    vif.redirect_valid = 1'b0;
    vif.redirect_kind = '0;
    vif.redirect_ptr = '0;
    vif.redirect_offset = '0;
    vif.redirect_rvc = 1'b0;
    vif.redirect_first = 1'b0;
    vif.redirect_cfi = '0;
    vif.redirect_taken = 1'b0;
    vif.redirect_target = '0;
    vif.commit_valid = 1'b0;
    vif.commit_ptr = '0;
    if (!fence_busy) begin
      vif.fence_valid = 1'b0;
      vif.fence_kind = 1'b0;
      vif.fence_addr_valid = 1'b0;
      vif.fence_addr = '0;
      vif.fence_asid_valid = 1'b0;
      vif.fence_asid = '0;
    end
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        fence_busy = 0;
        drive_idle();
        if (!in_reset) clear_state();
        in_reset = 1;
        continue;
      end
      cycle++;
      step(in_reset);
      in_reset = 0;
      #1;
      observe();
    end
  endtask

  // expected fetch fault of trace entry idx
  function bit [3:0] fault_of(int unsigned idx, output bit second);
    bit [63:0] pc;
    second = 0;
    pc = trace_pc[idx];
    if (fault_page_cause.exists(pc >> 12)) return fault_page_cause[pc>>12];
    if (trace_insn[idx][1:0] == 2'b11 && ((pc + 2) >> 12) != (pc >> 12) && fault_page_cause.exists(
            (pc + 2) >> 12
        )) begin
      second = 1;
      return fault_page_cause[(pc+2)>>12];
    end
    return 0;
  endfunction

  static function bit [2:0] cfi_of_uop(uop_t u);
    return u[`HF_UOP_CFI_LSB+:`HF_CFI_W];
  endfunction

  function int unsigned insn_len(bit [31:0] insn);
    return hf_tb_refdec::insn_bytes(insn);
  endfunction

  function int find_block(ptr_t ptr);
    for (int i = blocks.size() - 1; i >= 0; i--) if (blocks[i].ptr == ptr) return i;
    return -1;
  endfunction

  function void present(bit [1:0] kind, ptr_t ptr, bit [`HF_OFF_W-1:0] offset, bit rvc, bit first,
                        bit [2:0] cfi, bit taken, bit [63:0] target, bit ptr_known, ptr_t next_ptr);
    if (uop_log)
      $display(
          "RDR %0d kind=%0d ptr=%0d.%0d off=%0d rvc=%b first=%b cfi=%0d taken=%b target=%h",
          cycle,
          kind,
          ptr[6],
          ptr[5:0],
          offset,
          rvc,
          first,
          cfi,
          taken,
          target
      );
    if (cycle == last_redirect_cycle + 1) begin
      back_to_back++;
      if (last_redirect_named && kind != `HF_RDK_RESTART && ptr == last_redirect_ptr)
        back_to_back_same_block++;
    end
    last_redirect_cycle = cycle;
    last_redirect_named = kind != `HF_RDK_RESTART;
    last_redirect_ptr = ptr;
    tail_valid = ptr_known && next_ptr != ptr;
    tail_ptr = ptr;
    redirects_sent++;
    vif.redirect_valid = 1'b1;
    vif.redirect_kind = kind;
    vif.redirect_ptr = ptr;
    vif.redirect_offset = offset;
    vif.redirect_rvc = rvc;
    vif.redirect_first = first;
    vif.redirect_cfi = cfi;
    vif.redirect_taken = taken;
    vif.redirect_target = target;
    redirect_now = 1;
    wrong_pending = 0;
    have_last_good = 0;
    have_last_any = 0;
    invalid_fault_seen = 0;
    fence_shadow = 0;
    wrong_branch_valid = 0;
    ooo_sent = 0;
    sb.redirected(target, ptr_known, next_ptr);
    lat_pending = 0;
    if (fence_wait_redirect) begin
      fence_wait_redirect = 0;
      next_fence_cycle = cycle + $urandom_range(2, fence_period);
    end
  endfunction

  function void send_restart(bit [63:0] target, int unsigned idx);
    present(`HF_RDK_RESTART, 0, 0, 0, 0, 0, 0, target, 0, 0);
    pending.delete();
    blocks.delete();
    exp_idx = idx;
    trace_done = 0;
    fault_pending = 0;
    restarts++;
  endfunction

  // replay or flush naming a delivered, unretired micro-op, which squashes it and every younger one
  function void send_refetch(bit [1:0] kind, int position);
    record_t r;
    int b;
    int removed;
    r = pending[position];
    removed = 0;
    for (int i = position; i < pending.size(); i++) if (pending[i].ftq == r.ftq) removed++;
    while (pending.size() > position) void'(pending.pop_back());
    b = find_block(r.ftq);
    if (b < 0) begin
      fail("scoreboard", $sformatf("backend lost the block of pc %h", r.pc));
      return;
    end
    while (blocks.size() > b + 1) void'(blocks.pop_back());
    if (r.first) void'(blocks.pop_back());
    else begin
      blocks[b].delivered -= removed;
      blocks[b].closed = 1;
    end
    present(kind, r.ftq, hf_tb_scoreboard::parcel_of(r.pc), r.rvc, r.first, 0, 0, r.pc, 1,
            r.first ? r.ftq : hf_tb_scoreboard::ptr_next(r.ftq));
    exp_idx = r.idx;
    trace_done = 0;
    if (kind == `HF_RDK_FLUSH) flushes++;
    else replays++;
  endfunction

  // a younger wrong-path branch resolves first, against its prediction; the older mispredict
  // that follows must repair from its own block
  function void resolve_younger();
    bit taken;
    bit [63:0] target;
    record_t saved_good;
    record_t saved_wrong;
    taken = !wrong_branch_pred_taken;
    target = taken ? wrong_branch_target : wrong_branch.pc + (wrong_branch.rvc ? 2 : 4);
    saved_good = last_good;
    saved_wrong = wrong_uop;
    // a straddling branch is rewritten into the block after it, so fetch resumes two blocks on
    present(`HF_RDK_MISPRED, wrong_branch.ftq, hf_tb_scoreboard::parcel_of(wrong_branch.pc), wrong_branch.rvc,
            wrong_branch.first, `HF_CFI_BR, taken, target, 1,
            hf_tb_scoreboard::last_parcel(wrong_branch.pc) && !wrong_branch.rvc ?
            hf_tb_scoreboard::ptr_next(hf_tb_scoreboard::ptr_next(wrong_branch.ftq)) :
            hf_tb_scoreboard::ptr_next(wrong_branch.ftq));
    last_good = saved_good;
    have_last_good = 1;
    wrong_uop = saved_wrong;
    wrong_pending = 1;
    ooo_sent = 1;
    wrong_due = cycle + $urandom_range(ooo_gap_min, 12);
    // the next-cycle order comes once in twelve pairs, so a run without it by its eighth pair takes it
    if (ooo_gap_min == 1 && ooo_next_cycle == 0 && ooo_pairs >= 7) wrong_due = cycle + 1;
    mispredicts++;
    br_mispredicts++;
    ooo_pairs++;
  endfunction

  // resolution of a detected wrong path
  function void resolve();
    bit [63:0] target;
    int b;
    bit ooo_follow;
    ooo_follow = ooo_sent && cycle == last_redirect_cycle + 1;
    target = trace_pc[exp_idx];
    if (!have_last_good) begin
      send_restart(target, exp_idx);
      return;
    end
    b = find_block(last_good.ftq);
    if (b >= 0) begin
      while (blocks.size() > b + 1) void'(blocks.pop_back());
      blocks[b].closed = 1;
    end
    if (last_good.cfi != `HF_CFI_NONE) begin
      bit taken;
      // a jump is taken even when its target is its own fall-through address
      taken = last_good.cfi != `HF_CFI_BR || target != last_good.pc + (last_good.rvc ? 2 : 4);
      present(`HF_RDK_MISPRED, last_good.ftq, hf_tb_scoreboard::parcel_of(last_good.pc), last_good.rvc, last_good.first,
              last_good.cfi, taken, target, 1,
              hf_tb_scoreboard::last_parcel(last_good.pc) && !last_good.rvc ?
              hf_tb_scoreboard::ptr_next(hf_tb_scoreboard::ptr_next(last_good.ftq)) :
              hf_tb_scoreboard::ptr_next(last_good.ftq));
      if (ooo_follow) ooo_next_cycle++;
      mispredicts++;
      if (last_good.cfi == `HF_CFI_BR) br_mispredicts++;
      mispredicted[last_good.idx] = 1;
      repair_holds[last_good.idx] = 1;
      burst_armed = $urandom_range(0, 99) < burst_pct;
    end else begin
      present(`HF_RDK_REPLAY, wrong_uop.ftq, hf_tb_scoreboard::parcel_of(wrong_uop.pc), wrong_uop.rvc, wrong_uop.first, 0,
              0, target, 1, wrong_uop.first ? wrong_uop.ftq : hf_tb_scoreboard::ptr_next(
              wrong_uop.ftq));
      replays++;
    end
  endfunction

  // The loop-buffer latency test samples a redirect only when the block of its first micro-op
  // was looked up and issued from the loop buffer after the redirect, with no delivery-stage
  // failure since that issue. A redirect that empties the body, or a failure that sends the
  // block through the icache, is counted apart and not held to the loop-buffer bound.
  function bit lat_supplied(uop_t u);
`ifdef HF_BUILD_E
    int unsigned ptr;
    if (lat_mode != 4) return 1;
    ptr = hf_tb_scoreboard::ftq_of(u);
    return hf_tb_lbuf_pkg::issue_from_lb.exists(ptr) && hf_tb_lbuf_pkg::issue_from_lb[ptr] &&
        hf_tb_lbuf_pkg::issue_time[ptr] > lat_time &&
        hf_tb_lbuf_pkg::fail_time < hf_tb_lbuf_pkg::issue_time[ptr];
`else
    return 1;
`endif
  endfunction

  // oldest unretired micro-op, when every older block is committed
  function bit flush_candidate();
    return pending.size() > 0 && blocks.size() > 0 && pending[0].ftq == blocks[0].ptr;
  endfunction

  function int pick_latency_candidate();
    int picks[$];
    if (lat_mode == 1) begin
      foreach (pending[i]) if (!pending[i].rvc && hf_tb_scoreboard::last_parcel(pending[i].pc)) picks.push_back(i);
      if (picks.size() == 0 || $urandom_range(0, 3) == 0) foreach (pending[i]) picks.push_back(i);
    end else if (lat_mode == 3) begin
      // a block start or window-end 32-bit instruction whose icache set has since delivered
      // another line, which leaves the set's way entry pointing at the other line's way; the
      // first tenth of the trace trains the predictors
      if (exp_idx < trace_pc.size() / 10) return -1;
      foreach (pending[i]) begin
        bit stale;
        if (!pending[i].first && !(!pending[i].rvc && hf_tb_scoreboard::last_parcel(pending[i].pc))) continue;
        stale = 0;
        for (int j = i + 1; j < pending.size(); j++) begin
          if (pending[j].pc[63:6] == pending[i].pc[63:6]) stale = 0;
          else if (pending[j].pc[6+:$clog2(`HF_IC_SETS)] == pending[i].pc[6+:$clog2(`HF_IC_SETS)])
            stale = 1;
        end
        if (stale) picks.push_back(i);
      end
    end else if (lat_youngest) begin
      // a later instruction of the youngest block delivered, so the redirect keeps that block
      // and frees only the entries after it
      foreach (pending[i])
      if (!pending[i].first && blocks.size() > 0 && pending[i].ftq == blocks[$].ptr) picks.push_back(i);
    end else if (lat_mode == 4) begin
      // the loop head, the block that a captured body starts with
      foreach (pending[i])
      if (pending[i].first && pending[i].pc == trace_pc[0] && hot_start.exists(pending[i].pc) &&
          hot_start[pending[i].pc] >= 8)
        picks.push_back(i);
    end else begin
      foreach (pending[i])
      if (pending[i].first && hot_start.exists(pending[i].pc) && hot_start[pending[i].pc] >= 4)
        picks.push_back(i);
    end
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(0, picks.size()-1)];
  endfunction

  // A fence holds retirement, so the flush after it has an instruction to name. A predictor
  // flush request holds it too, because commits trail a loop that runs a block a cycle and would
  // otherwise never reach the block of the oldest micro-op.
  function void retire();
    if (fence_busy || fence_wait_redirect || program_fence_waiting || retire_hold || pflush_request)
      return;
    while (pending.size() > 0 && pending[0].due <= cycle) begin
      record_t r;
      int b;
      r = pending.pop_front();
      b = find_block(r.ftq);
      if (b < 0) fail("scoreboard", $sformatf("retired micro-op at pc %h has no block", r.pc));
      else blocks[b].retired++;
      retired_total++;
      last_retire_cycle = cycle;
      if (stores.exists(r.idx)) foreach (stores[r.idx][k]) hf_tb_pkg::store_queue.push_back(stores[r.idx][k]);

      // the program's own fence.i and sfence.vma go to the front end when they retire
      if (program_fences && (is_fence_i(trace_insn[r.idx]) || is_sfence_vma(trace_insn[r.idx]))) begin
        if (is_sfence_vma(trace_insn[r.idx]) && remap_page != 0) begin
          hf_tb_pkg::remap_queue.push_back({36'(remap_page >> 12), 36'(remap_alt >> 12)});
          remaps_done++;
        end
        // the fence waits up to 300 cycles for a burst to be outstanding, as a backend may
        program_fence_waiting = 1;
        program_fence_vma = is_sfence_vma(trace_insn[r.idx]);
        program_fence_deadline = cycle + 300;
        break;
      end
    end
  endfunction

  // pred_taken of every correct-path micro-op as delivered, by trace entry
  bit delivered_taken[int unsigned];

  // design-review scenarios seen in the commit stream
  bit [2:0] committed_cfi[bit [63:0]];
  bit committed_taken[bit [63:0]];
  int taken_exit_parcel[bit [63:0]];
  int unsigned overwritten_branches;
  int unsigned loop_exit_blocks;

  function void note_scenarios(hf_tlm_pkg::hf_commit_block record);
    bit [63:0] start;
    if (record.insns.size() == 0) return;
    start = 64'(record.insns[0].pc);
    foreach (record.insns[i]) begin
      hf_tlm_pkg::hf_commit_insn insn;
      bit [63:0] pc;
      bit taken;
      insn = record.insns[i];
      pc = 64'(insn.pc);
      taken = insn.cfi != `HF_CFI_NONE && insn.next_pc != insn.pc + (insn.rvc ? 2 : 4);
      // a taken branch that the program has since overwritten with a non-branch
      if (committed_cfi.exists(pc) && committed_cfi[pc] == `HF_CFI_BR && committed_taken[pc] &&
          insn.cfi == `HF_CFI_NONE)
        overwritten_branches++;
      // the exit iteration of a block that ended at its taken branch before
      if (taken_exit_parcel.exists(start) && taken_exit_parcel[start] == int'(hf_tb_scoreboard::parcel_of(insn.pc)) &&
          insn.cfi == `HF_CFI_BR && !taken && i + 1 < record.insns.size())
        loop_exit_blocks++;
      committed_cfi[pc] = insn.cfi;
      committed_taken[pc] = taken;
    end
    if (record.insns[$].cfi == `HF_CFI_BR && record.next_known &&
        record.insns[$].next_pc != record.insns[$].pc + (record.insns[$].rvc ? 2 : 4))
      taken_exit_parcel[start] = hf_tb_scoreboard::parcel_of(record.insns[$].pc);
  endfunction

  // the block's instructions as the predictor models train on them
  function hf_tlm_pkg::hf_commit_block commit_record(block_t b);
    hf_tlm_pkg::hf_commit_block record = new();
    record.ptr = b.ptr;
    record.next_known = b.first_idx + b.delivered < trace_pc.size();
    if (b.first_idx > 0 && trace_insn[b.first_idx-1][1:0] == 2'b11 &&
        hf_tb_scoreboard::last_parcel(trace_pc[b.first_idx-1]) && refdec.cfi_of(trace_insn[b.first_idx-1]) != `HF_CFI_NONE) begin
      hf_tlm_pkg::hf_commit_insn s = new();
      uop_t u;
      int unsigned i = b.first_idx - 1;
      s.pc = trace_pc[i][`HF_VA_W-1:0] + 2;
      s.rvc = 1;
      s.cfi = refdec.cfi_of(trace_insn[i]);
      s.target = '0;
      if (s.cfi == `HF_CFI_BR || s.cfi == `HF_CFI_JAL || s.cfi == `HF_CFI_CALL) begin
        u = refdec.decode(trace_pc[i], trace_insn[i]);
        s.target = trace_pc[i][`HF_VA_W-1:0] + `HF_VA_W'(signed'(u[`HF_UOP_IMM_LSB+:`HF_UOP_IMM_W]));
      end
      s.next_pc = b.first_idx < trace_pc.size() ? trace_pc[b.first_idx][`HF_VA_W-1:0] : '0;
      s.self_taken = repair_holds.exists(i) || (delivered_taken.exists(i) && delivered_taken[i]);
      record.straddle = s;
    end
    for (int unsigned i = b.first_idx; i < b.first_idx + b.delivered; i++) begin
      hf_tlm_pkg::hf_commit_insn insn = new();
      uop_t u;
      insn.pc = trace_pc[i][`HF_VA_W-1:0];
      insn.rvc = trace_insn[i][1:0] != 2'b11;
      insn.cfi = refdec.cfi_of(trace_insn[i]);
      insn.target = '0;
      if (insn.cfi == `HF_CFI_BR || insn.cfi == `HF_CFI_JAL || insn.cfi == `HF_CFI_CALL) begin
        u = refdec.decode(trace_pc[i], trace_insn[i]);
        insn.target = insn.pc + `HF_VA_W'(signed'(u[`HF_UOP_IMM_LSB+:`HF_UOP_IMM_W]));
      end
      insn.next_pc = i + 1 < trace_pc.size() ? trace_pc[i+1][`HF_VA_W-1:0] : '0;
      // a jump to its own fall-through needs no repair, so its block keeps the direction it was
      // predicted with unless a mispredict named it
      insn.self_taken = repair_holds.exists(i) || (delivered_taken.exists(i) && delivered_taken[i]);
      record.insns.push_back(insn);
    end
    return record;
  endfunction

  function void commit();
    if (blocks.size() == 0) return;
    if (!blocks[0].closed || blocks[0].retired != blocks[0].delivered) return;
    vif.commit_valid = 1'b1;
    vif.commit_ptr   = blocks[0].ptr;
    if (hf_tlm_pkg::commit_stream_on) begin
      hf_tlm_pkg::hf_commit_block record;
      hf_tlm_pkg::hf_ras_expect ras;
      record = commit_record(blocks[0]);
      note_scenarios(record);
      hf_tlm_pkg::commit_stream.push_back(record);
      ras = new();
      ras.ptr = record.ptr;
      ras.push = 0;
      ras.pop = 0;
      ras.addr = '0;
      if (record.insns.size() > 0 || record.straddle != null) begin
        hf_tlm_pkg::hf_commit_insn last;
        last = record.insns.size() > 0 ? record.insns[$] : record.straddle;
        ras.push = last.cfi == `HF_CFI_CALL || last.cfi == `HF_CFI_ICALL;
        ras.pop = last.cfi == `HF_CFI_RET;
        if ((record.next_known && last.next_pc == last.pc + (last.rvc ? 2 : 4) && !last.self_taken) ||
            hf_tlm_pkg::is_straddler(last)) begin
          ras.push = 0;
          ras.pop = 0;
        end
        ras.addr = last.pc + (last.rvc ? 2 : 4);
      end
      hf_tlm_pkg::ras_expect.push_back(ras);
    end
    if (lat_commit_watch == 2) lat_commit_watch = cycle == lat_cycle + 1 ? 1 : 0;
    else if (lat_commit_watch == 1) begin
      if (cycle == lat_cycle + 2) lat_commit_pattern++;
      lat_commit_watch = 0;
    end
    if (redirect_now && vif.redirect_ptr == blocks[0].ptr) begin
      same_cycle_commits++;
      if (vif.redirect_kind == `HF_RDK_MISPRED) mispredict_commits++;
      else refetch_commits++;
    end
    void'(blocks.pop_front());
    commits++;
  endfunction

  function void start_fence(bit vma);
    fence_busy = 1;
    fence_start_cycle = cycle;
    if (vif.axi_outstanding > 0) fences_with_misses++;
    if (vif.uop_ready !== 1'b1) fences_in_stall++;
    vif.fence_valid = 1'b1;
    vif.fence_kind = vma ? `HF_FENCE_VMA : `HF_FENCE_I;
    vif.fence_addr_valid = 1'b0;
    vif.fence_addr = '0;
    vif.fence_asid_valid = 1'b0;
    vif.fence_asid = '0;
    if (vma && !program_fences) begin
      vif.fence_addr_valid = $urandom_range(0, 1);
      vif.fence_addr = trace_pc[exp_idx<trace_pc.size()?exp_idx : 0];
      vif.fence_asid_valid = $urandom_range(0, 1);
      vif.fence_asid = $urandom_range(0, 1) ? asid : asid + 1;
    end
  endfunction

  function bit [31:0] next_stall_draw();
    stall_state ^= stall_state << 13;
    stall_state ^= stall_state >> 17;
    stall_state ^= stall_state << 5;
    return stall_state;
  endfunction

  function bit rename_ready();
    real start_rate;
    bit [31:0] draw;
    bit ready;
    if (stall_permille > 0) begin
      if (stall_left == 0 && $urandom_range(0, 999) < stall_permille) begin
        stall_left = $urandom_range(stall_min, stall_max);
        if (stall_left > 0)
          hf_tb_pkg::rename_release_edge = hf_tb_pkg::clock_edges + 64'(stall_left) + 1;
      end
      ready = stall_left == 0 && $urandom_range(0, 99) < ready_pct;
      if (stall_left > 0) stall_left--;
      return ready;
    end
    if (stall_max == 0) return $urandom_range(0, 99) < ready_pct;
    draw = next_stall_draw();
    if (stall_left > 0) begin
      stall_left--;
      return 0;
    end
    start_rate = ready_pct <= 0 ? 1.0 :
        (100.0 - ready_pct) / (ready_pct * (stall_min + stall_max) / 2.0);
    if (draw % 1_000_000 < int'(start_rate * 1.0e6)) begin
      stall_left = stall_min - 1 + int'(next_stall_draw() % (stall_max - stall_min + 1));
      hf_tb_pkg::rename_release_edge = hf_tb_pkg::clock_edges + 64'(stall_left) + 2;
      return 0;
    end
    return 1;
  endfunction

  function void step(bit first_cycle);
    bit [1:0] kind;
    bit burst;
    burst = burst_armed;
    burst_armed = 0;
    redirect_now = 0;
    drive_idle();
    vif.uop_ready = rename_ready();
    retire();
    if (hold) return;

    if (cycle - last_retire_cycle > watchdog_limit && !done)
      fail("watchdog", $sformatf("no micro-op retired for %0d cycles", watchdog_limit));
    if (fence_busy && cycle - fence_start_cycle > 20000 && !done)
      fail("watchdog", "fence not completed within 20000 cycles");

    if (program_fence_waiting && (vif.axi_outstanding > 0 || cycle >= program_fence_deadline)) begin
      program_fence_waiting = 0;
      if (vif.axi_outstanding > 0) fences_i_with_misses++;
      start_fence(program_fence_vma);
      program_fences_done++;
    end

    if (vif.ptw_outstanding == 0) switch_drain = 0;

    // one redirect per cycle, by priority
    if (first_cycle && bad_target_mode) begin
      if (bad_reset) sb.redirected(bad_target, 0, 0);
      else send_restart(bad_target, 0);
      bad_active = 1;
      bad_seen   = 0;
      bad_until  = cycle + 1500;
    end else if (first_cycle && restart_on_reset) begin
      send_restart(start_pc, 0);
    end else if (pflush_restart_due) begin
      // the restart lands in the sweep and replaces the flush target, so fetch must resume at a
      // different instruction
      int unsigned idx;
      pflush_restart_due = 0;
      idx = pflush_idx;
      while (idx + 1 < trace_pc.size() && trace_pc[idx] == trace_pc[pflush_idx]) idx++;
      send_restart(trace_pc[idx], idx);
      pflush_restarts++;
    end else if (runoff_mode && runoff_seen) begin
      if (cycle >= runoff_due) begin
        runoff_seen = 0;
        runoff_done++;
        if (runoff_done >= runoff_rounds) done = 1;
        else send_restart(trace_pc[runoff_restart_idx], runoff_restart_idx);
      end
    end else if (satp_switch_pending && exp_idx >= satp_switch_idx && !wrong_pending) begin
      satp_switch_pending = 0;
      send_restart(trace_pc[satp_switch_idx], satp_switch_idx);
      vif.satp = satp_switch_value;
      satp_switches++;
      runoff_restart_idx = satp_switch_idx;
    end else if (asid_switches < asid_switch_max && cycle >= next_switch_cycle && !pflush_quiet &&
                 !wrong_pending && !fault_pending && !switch_drain &&
                 (vif.ptw_outstanding > 0 || (cycle >= next_switch_cycle + 3000 && flush_candidate()))) begin
      if (vif.ptw_outstanding > 0) asid_switches_with_walks++;
      asid_switches++;
      // a walk in flight often leaves nothing delivered to name, so the switch then restarts
      if (flush_candidate()) send_refetch(`HF_RDK_FLUSH, 0);
      else send_restart(trace_pc[pending.size() > 0 ? pending[0].idx : exp_idx],
                        pending.size() > 0 ? pending[0].idx : exp_idx);
      vif.satp[59:44] = vif.satp[59:44] + 1'b1;
      vif.satp[43:0] = vif.satp[43:0] + 1'b1;
      // the next switch waits for the first walk of the new address space, which starts a few
      // cycles later and may be answered within a few more
      next_switch_cycle = cycle + 1;
      switch_drain = 1;
    end else if (ctx_switches < ctx_switch_max && cycle >= next_ctx_cycle && !wrong_pending && !pflush_quiet &&
                 !fault_pending && pending.size() > 0) begin
      // commits trail a loop that runs a block a cycle, so the switch restarts when no
      // flush can name the oldest micro-op
      if (flush_candidate()) send_refetch(`HF_RDK_FLUSH, 0);
      else send_restart(trace_pc[pending[0].idx], pending[0].idx);
      switch_context();
      ctx_switches++;
      next_ctx_cycle = cycle + ctx_period;
    end else if (bad_active) begin
      if (cycle >= bad_until) begin
        if (!bad_seen)
          fail("scoreboard", $sformatf("no fault micro-op for invalid target %h", bad_target));
        bad_active = 0;
        send_restart(start_pc, 0);
      end
    end else
    if (fence_busy) begin
    end else if (fence_wait_redirect) begin
      if (cycle >= fence_due && flush_candidate()) send_refetch(`HF_RDK_FLUSH, 0);
      else if (cycle >= fence_due && fence_shadow && pending.size() == 0)
        send_restart(trace_pc[exp_idx<trace_pc.size()?exp_idx : 0], exp_idx);
      else if (cycle >= fence_due + 64)
        send_restart(trace_pc[exp_idx<trace_pc.size()?exp_idx : 0], exp_idx);
    end else if (burst && !pflush_quiet && !fault_pending && pending.size() > 0) begin
      if ($urandom_range(0, 1) && flush_candidate()) send_refetch(`HF_RDK_FLUSH, 0);
      else send_refetch(`HF_RDK_REPLAY, $urandom_range(0, pending.size() - 1));
      injections++;
    end else if (fault_pending) begin
      if (cycle >= fault_due) send_restart(start_pc, 0);
    end else if (wrong_pending) begin
      if (cycle >= wrong_due && wrong_branch_valid && !ooo_sent && $urandom_range(0, 99) < ooo_pct)
        resolve_younger();
      else if (cycle >= wrong_due) resolve();
    end else if (pflush_request && flush_candidate()) begin
      send_refetch(`HF_RDK_FLUSH, 0);
      pflush_restart_due = pflush_restart;
      pflush_idx = exp_idx;
      pflush_request = 0;
      pflush_quiet = 0;
      pflush_sent = 1;
      pflush_check = 1;
      pflush_cycle = cycle;
      pflushes_done++;
    end else if (lat_mode != 0 && cycle >= next_lat_cycle && !trace_done) begin
      int position;
      bit full;
      if ((lat_full || lat_hold > 0) && !retire_hold) begin
        retire_hold = 1;
        hold_start = cycle;
        last_uop_cycle = cycle;
      end
      full = cycle - last_uop_cycle >= 20;
      position = -1;
      if (lat_hold > 0 ? cycle - hold_start >= lat_hold : !lat_full || full || cycle - hold_start > 400)
        position = pick_latency_candidate();
      if (position < 0 && lat_youngest && cycle - hold_start > lat_hold + 100) begin
        lat_youngest = 0;
        position = pick_latency_candidate();
        lat_youngest = 1;
      end else if (position >= 0 && lat_youngest) lat_youngest_samples++;
      if (position >= 0) begin
        if ((lat_full || lat_hold > 0) && full) lat_full_samples++;
        lat_commit_watch = 2;
        retire_hold = 0;
        lat_straddle = !pending[position].rvc && hf_tb_scoreboard::last_parcel(pending[position].pc);
        send_refetch(`HF_RDK_REPLAY, position);
        lat_pending = 1;
        lat_cycle = cycle;
        lat_time = $time;
        lat_compares = 0;
        lat_ic_miss = 0;
        lat_refill_at = 0;
        next_lat_cycle = cycle + lat_gap;
        injections++;
      end
    end else if (inject_period > 0 && !pflush_quiet && pending.size() > 0 && $urandom_range(
            1, inject_period
        ) == 1) begin
      if ($urandom_range(0, 1) && flush_candidate()) send_refetch(`HF_RDK_FLUSH, 0);
      else send_refetch(`HF_RDK_REPLAY, $urandom_range(0, pending.size() - 1));
      injections++;
      burst_armed = $urandom_range(0, 99) < burst_pct;
    end else if (fence_period > 0 && !pflush_quiet && fences_done < fence_count && cycle >= next_fence_cycle &&
                 (vif.axi_outstanding > 0 || cycle >= next_fence_cycle + 300) && pending.size() > 0 &&
                 !trace_done) begin
      start_fence(fence_mix ? 1'($urandom_range(0, 1)) : fence_vma);
    end

    commit();
  endfunction

  // Privilege steps M, S, U and back in Bare mode, where fetch is untranslated at every level.
  // The translation mode alternates between Sv39 and Sv48 under one ASID and one page table.
  // An ASID step moves to the next address space of the walker, as the asid test does.
  function void switch_context();
    if (ctx_kind == 0) begin
      vif.priv = vif.priv == `HF_PRIV_M ? `HF_PRIV_S : vif.priv == `HF_PRIV_S ? `HF_PRIV_U :
          `HF_PRIV_M;
      machine_mode = vif.priv == `HF_PRIV_M;
    end else if (ctx_kind == 1)
      vif.satp[63:60] = vif.satp[63:60] == `HF_SATP_SV39 ? `HF_SATP_SV48 : `HF_SATP_SV39;
    else begin
      vif.satp[59:44] = vif.satp[59:44] + 1'b1;
      vif.satp[43:0] = vif.satp[43:0] + 1'b1;
    end
  endfunction

  function void take(uop_t u);
    record_t r;
    bit [3:0] cause;
    bit second;
    bit [47:0] pc;
    pc = hf_tb_scoreboard::pc_of(u);
    if (uop_log)
      $display(
          "UOP %0d %s%s %s",
          cycle,
          wrong_pending || fault_pending ? "w" : "c",
          exp_idx < trace_pc.size() ? $sformatf(
              " exp=%h", trace_pc[exp_idx][47:0]
          ) : "",
          hf_tb_scoreboard::fmt_uop(
              u
          )
      );
    sb.order(u);
    check_fetch_address(u);
    last_uop_cycle = cycle;
    if (first_uop_cycle == 0) first_uop_cycle = cycle;
    if (cycle < quiet_until)
      sb.error($sformatf("micro-op at pc %h within %0d cycles after a fetch fault", pc,
                         quiet_after_fault));

    if (lat_pending && !lat_supplied(u)) begin
      lat_pending = 0;
      lat_other_samples++;
      if (int'(cycle - lat_cycle) > lat_other_max) lat_other_max = int'(cycle - lat_cycle);
    end
    if (lat_pending) begin
      int latency;
      lat_pending = 0;
      latency = int'(cycle - lat_cycle);
      lat_samples++;
      lat_sum += latency;
      if (latency > lat_max) lat_max = latency;
      if (lat_straddle) begin
        lat_straddle_samples++;
        if (latency > lat_straddle_max) lat_straddle_max = latency;
      end
      if (lat_compares > 0 && !lat_ic_miss) begin
        lat_hit_samples++;
        if (latency > lat_hit_max) lat_hit_max = latency;
        if (lat_refill_at[2:1] != 0) begin
          lat_near_samples++;
          if (latency > lat_near_max) lat_near_max = latency;
        end
        if (lat_refill_at[1]) lat_near1_samples++;
        if (lat_refill_at[2]) lat_near2_samples++;
      end else begin
        lat_miss_samples++;
        if (latency > lat_miss_max) lat_miss_max = latency;
      end
      if (latency > 8)
        $display("LATENCY %0d cycles=%0d pc=%h icache_hit=%0d last_beat_0=%0d 1=%0d 2=%0d",
                 lat_cycle, latency, pc, lat_compares > 0 && !lat_ic_miss, lat_refill_at[0],
                 lat_refill_at[1], lat_refill_at[2]);
    end

    if (pflush_check) begin
      pflush_check = 0;
      if (cycle - pflush_cycle < 1024)
        sb.error($sformatf(
                 "fetch restarted %0d cycles after a predictor flush, before the sweep",
                 cycle - pflush_cycle
                 ));
    end

    if (bad_active) begin
      if (!bad_seen) begin
        void'(sb.compare(u, bad_target, 0, bad_cause, 0));
        bad_seen = 1;
      end else sb.error($sformatf("micro-op at pc %h after an invalid-target fault", pc));
      return;
    end

    if (wrong_pending && !ooo_sent && !wrong_branch_valid && cfi_of_uop(u) == `HF_CFI_BR &&
        u[`HF_UOP_XCPT] == 1'b0) begin
      wrong_branch.pc = {{16{pc[47]}}, pc};
      wrong_branch.ftq = hf_tb_scoreboard::ftq_of(u);
      wrong_branch.first = !have_last_any || wrong_branch.ftq != last_any_ftq;
      wrong_branch.rvc = u[`HF_UOP_RVC];
      wrong_branch_pred_taken = u[`HF_UOP_PRED_TAKEN];
      wrong_branch_target = wrong_branch.pc +
          64'(signed'(u[`HF_UOP_IMM_LSB+:`HF_UOP_IMM_W]));
      wrong_branch_valid = 1;
      ooo_candidates++;
    end
    have_last_any = 1;
    last_any_ftq = hf_tb_scoreboard::ftq_of(u);

    if (wrong_pending || fault_pending) return;

    // micro-ops behind a program fence may hold the old code; the flush after the fence
    // discards them, so they are not compared
    if (fence_shadow) return;

    if (runoff_mode && exp_idx >= trace_pc.size()) begin
      if (runoff_seen) sb.error($sformatf("micro-op at pc %h after the fault at %h", pc, runoff_pc));
      else begin
        void'(sb.compare(u, runoff_pc, 0, runoff_cause, 0));
        runoff_seen = 1;
        runoff_due  = cycle + 300;
      end
      return;
    end

    if (exp_idx >= trace_pc.size()) begin
      if (blocks.size() > 0 && blocks[$].ptr != hf_tb_scoreboard::ftq_of(u)) blocks[$].closed = 1;
      return;
    end

    if (pc != trace_pc[exp_idx][47:0]) begin
      wrong_pending = 1;
      wrong_uop.idx = exp_idx;
      wrong_uop.pc = {{16{pc[47]}}, pc};
      wrong_uop.ftq = hf_tb_scoreboard::ftq_of(u);
      wrong_uop.first = !have_last_good || wrong_uop.ftq != last_good.ftq;
      wrong_uop.rvc = u[`HF_UOP_RVC];
      wrong_uop.cfi = hf_tb_scoreboard::cfi_of(u);
      wrong_due = cycle + $urandom_range(resolve_min, resolve_max);
      return;
    end

    cause = fault_of(exp_idx, second);
    void'(sb.compare(u, trace_pc[exp_idx], trace_insn[exp_idx], cause, second));
    if (!span_started && exp_idx + 1 >= span_from) begin
      span_started = 1;
      span_start_cycle = cycle;
    end
    delivered_taken[exp_idx] = u[`HF_UOP_PRED_TAKEN];
    repair_holds.delete(exp_idx);

    r.idx = exp_idx;
    r.pc = trace_pc[exp_idx];
    r.ftq = hf_tb_scoreboard::ftq_of(u);
    r.first = !have_last_good || r.ftq != last_good.ftq;
    r.rvc = trace_insn[exp_idx][1:0] != 2'b11;
    r.cfi = refdec.cfi_of(trace_insn[exp_idx]);
    r.due = cycle + $urandom_range(retire_min, retire_max);
    if (r.first) begin
      block_t nb;
      if (blocks.size() > 0) blocks[$].closed = 1;
      // a block that ends at parcel 0 after a straddling transfer holds no micro-op
      if (tail_valid && r.ftq == hf_tb_scoreboard::ptr_next(hf_tb_scoreboard::ptr_next(tail_ptr))) begin
        nb.ptr = hf_tb_scoreboard::ptr_next(tail_ptr);
        nb.first_idx = exp_idx;
        nb.delivered = 0;
        nb.retired = 0;
        nb.closed = 1;
        blocks.push_back(nb);
      end
      nb.ptr = r.ftq;
      tail_ptr = r.ftq;
      tail_valid = 1;
      nb.first_idx = exp_idx;
      nb.delivered = 1;
      nb.retired = 0;
      nb.closed = 0;
      blocks.push_back(nb);
      if (hot_start.exists(r.pc)) hot_start[r.pc]++;
      else hot_start[r.pc] = 1;
      if (in_window) window_blocks++;
    end else begin
      if (blocks.size() == 0 || blocks[$].ptr != r.ftq)
        fail("scoreboard", "backend block list out of step");
      else blocks[$].delivered++;
    end
    pending.push_back(r);
    if (prompt_empty_commit && u[`HF_UOP_PRED_TAKEN] && !r.rvc &&
        (r.cfi == `HF_CFI_BR || r.cfi == `HF_CFI_JAL || r.cfi == `HF_CFI_CALL) &&
        hf_tb_scoreboard::last_parcel(r.pc) && exp_idx + 1 < trace_pc.size() &&
        trace_pc[exp_idx+1] != r.pc + 4) begin
      block_t nb;
      blocks[$].closed = 1;
      nb.ptr = hf_tb_scoreboard::ptr_next(r.ftq);
      nb.first_idx = exp_idx + 1;
      nb.delivered = 0;
      nb.retired = 0;
      nb.closed = 1;
      blocks.push_back(nb);
      tail_ptr = nb.ptr;
      tail_valid = 1;
    end
    last_good = r;
    have_last_good = 1;
    exp_idx++;
    if (program_fences && (is_fence_i(trace_insn[r.idx]) || is_sfence_vma(trace_insn[r.idx])))
      fence_shadow = 1;

    if (cause != 0) begin
      faults_seen++;
      fault_pending = 1;
      fault_due = cycle + $urandom_range(1, 6);
      if (quiet_after_fault > 0) begin
        quiet_until = cycle + quiet_after_fault;
        fault_due = quiet_until;
      end
      if (faults_seen >= fault_stop) done = 1;
    end

    if (!span_ended && (span_count == 0 ? exp_idx == trace_pc.size() :
                        exp_idx == span_from + span_count)) begin
      span_ended = 1;
      span_end_cycle = cycle;
    end
    if (exp_idx == trace_pc.size()) begin
      trace_done = 1;
      trace_done_cycle = cycle;
    end
  endfunction

  function void observe();
    bit [`HF_DEC_W-1:0] valid;
    if (fence_busy && vif.fence_ready === 1'b1) begin
      fence_busy = 0;
      fences_done++;
      fence_wait_redirect = 1;
      fence_ready_cycle = cycle;
      fence_due = cycle + $urandom_range(1, 6);
    end else if (fence_wait_redirect && !redirect_now && vif.uop_valid !== '0) begin
      sb.error($sformatf(
               "micro-ops valid at rename %0d cycles after the fence completed",
               cycle - fence_ready_cycle
               ));
    end

    // outcome of the first two blocks of a latency redirect
    if (lat_pending && cycle <= lat_cycle + 2 && vif.refill_last === 1'b1)
      lat_refill_at[cycle-lat_cycle] = 1;
    if (lat_pending && cycle >= lat_cycle + 2 && lat_compares < 2 && vif.ic_compare === 1'b1) begin
      lat_compares++;
      if (vif.ic_hit !== 1'b1) lat_ic_miss = 1;
    end

    // window for the block-rate figures
    in_window = trace_pc.size() > 0 && exp_idx >= trace_pc.size() * 2 / 5 &&
        exp_idx < trace_pc.size() * 4 / 5 && lat_mode == 0;
    if (in_window) window_cycles++;

    if (trace_done && !done && !runoff_mode &&
        (blocks.size() == 0 || cycle - trace_done_cycle > 2000))
      done = 1;
    if (runoff_mode && trace_done && !runoff_seen && cycle - trace_done_cycle > 3000 && !failed)
      fail("scoreboard", $sformatf("no fault micro-op at %h after the last instruction before it",
                                   runoff_pc));
    if (trace_done && fault_page_cause.size() > 0 && !done && !fault_pending)
      fail("scoreboard", "program completed without the expected fault micro-op");

    if (redirect_now || vif.uop_ready !== 1'b1) return;
    valid = vif.uop_valid;
    for (int i = 0; i < `HF_DEC_W; i++) begin
      if (valid[i] !== 1'b1) break;
      take(vif.uop_data[i*`HF_UOP_W+:`HF_UOP_W]);
    end
  endfunction

endclass
