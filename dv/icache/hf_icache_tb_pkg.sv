`include "hf_defs.vh"

package hf_icache_tb_pkg;

  localparam int Ways = `HF_IC_WAYS;
  localparam int Sets = `HF_IC_SETS;
  localparam int Buffers = `HF_IC_MSHR;
  localparam int Beats = 4;

  localparam int WinBeats = `HF_WIN_BYTES / 16;
  localparam int Windows = Beats / WinBeats;
  // virtual colours of a physical line, from the set bits above the page offset
  localparam int Colours = 1 << (`HF_IC_SET_W - 6);

  typedef bit [`HF_AXI_DATA_W-1:0] beat_t;
  typedef bit [`HF_WIN_BYTES*8-1:0] half_t;
  typedef bit [`HF_IC_SET_W-1:0] set_t;
  typedef bit [`HF_IC_WIN_W-1:0] win_t;

  // last window of a line, in the upper half-line array
  localparam win_t TopWindow = '1;
  typedef bit [`HF_PPN_W-1:0] tag_t;
  typedef bit [`HF_PA_W-1:0] addr_t;

  typedef enum int {
    MISS_NONE,
    MISS_MERGE,
    MISS_RETRY_DONE,
    MISS_ALLOC,
    MISS_RETRY_FULL,
    PROBE_COVERED,
    PROBE_ALLOC,
    PROBE_DROP
  } miss_e;

  // tree pseudo-LRU of a set: bit 2 names the victim pair, bits 1 and 0 the way in it
  function automatic bit [1:0] plru_victim(bit [2:0] state);
    return state[2] ? {1'b1, state[0]} : {1'b0, state[1]};
  endfunction

  function automatic bit [2:0] plru_touch(bit [2:0] state, bit [1:0] way);
    state[2] = !way[1];
    if (way[1]) state[0] = !way[0];
    else state[1] = !way[0];
    return state;
  endfunction

  function automatic beat_t random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic half_t window_of(beat_t line[Beats], win_t index);
    half_t window;
    for (int k = 0; k < WinBeats; k++)
      window[k*`HF_AXI_DATA_W+:`HF_AXI_DATA_W] = line[int'(index)*WinBeats+k];
    return window;
  endfunction

  function automatic addr_t line_addr(tag_t tag, set_t set);
    return {tag, set[5:0], 6'b0};
  endfunction

  // stimulus of one cycle
  class ic_op;
    bit rst;
    bit rd_valid;
    set_t set;
    win_t half;
    bit [Ways-1:0] ways = '1;
    bit probe;
    bit protect;
    tag_t tag;
    bit live = 1;
    bit inv_all;
    bit nofill_all;
  endclass

  // everything seen at the ports in one cycle
  class ic_cycle;
    longint cycle;
    bit rst_n;
    bit rd_valid;
    bit rd_ready;
    set_t rd_set;
    win_t rd_half;
    bit [Ways-1:0] rd_ways;
    bit rd_probe;
    bit rd_protect;
    bit pf_room;
    bit cmp_valid;
    tag_t cmp_tag;
    bit cmp_hit;
    bit [1:0] cmp_way;
    bit cmp_way_read;
    half_t cmp_data;
    bit cmp_wait;
    bit [2:0] cmp_id;
    bit ev_miss;
    bit fl_valid;
    bit [2:0] fl_id;
    bit fl_install;
    bit [1:0] fl_way;
    bit fl_error;
    bit [Buffers-1:0] hold;
    bit ev_pf_issue;
    bit ev_pf_used;
    bit ev_pf_evict;
    bit ev_pf_drop;
    bit inv_all;
    bit nofill_all;
    bit arvalid;
    bit arready;
    bit [2:0] arid;
    addr_t araddr;
    bit [7:0] arlen;
    bit [2:0] arsize;
    bit [1:0] arburst;
    bit [3:0] arcache;
    bit [2:0] arprot;
    bit rvalid;
    bit rready;
    bit [2:0] rid;
    beat_t rdata;
    bit [1:0] rresp;
    bit rlast;
  endclass

  class ic_model;
    bit valid[Sets][Ways];
    tag_t tag[Sets][Ways];
    beat_t data[Sets][Ways][Beats];

    bit plru[Sets][3];
    bit pf_line[Sets][Ways];
    int pf_count;
    int pf_drain;

    bit busy[Buffers];
    bit held[Buffers];
    bit bpf[Buffers];
    bit [1:0] bway[Buffers];
    bit nofill[Buffers];
    bit err[Buffers];
    tag_t btag[Buffers];
    set_t bset[Buffers];
    int beats[Buffers];
    beat_t bdata[Buffers][Beats];
    // completion queue, oldest first, with the cycles each buffer has waited in it
    int done_q[$];
    int done_age[$];
    int completing;

    bit [2:0] ar_id[$];
    addr_t ar_addr[$];
    longint ar_born[$];
    bit ar_took_last;

    bit cmp_now;
    set_t pr_set;
    win_t pr_half;
    bit pr_probe;
    bit [Ways-1:0] pr_ways;
    tag_t pr_tag[Ways];
    half_t pr_data[Ways];
    tag_t snap_tag[Ways];
    half_t snap_data[Ways];

    int model_errors;

    // prediction of the current cycle
    bit e_rd_ready;
    bit e_fl_valid;
    bit [2:0] e_fl_id;
    bit e_fl_install;
    bit e_fl_error;
    bit e_install;
    bit [1:0] e_fl_way;
    bit e_victim_plru;
    bit e_hit;
    bit e_held;
    bit e_pf_issue;
    bit e_pf_used;
    bit e_pf_hit_used;
    bit e_pf_evict;
    bit e_pf_room;
    int e_hits;
    bit [1:0] e_way;
    bit e_way_read;
    half_t e_data;
    miss_e e_miss;
    bit [2:0] e_id;
    bit e_ar_must;

    // events of the previous cycle, which the ports show from registers
    bit r_miss;
    bit r_pf_issue;
    bit r_pf_used;
    bit r_pf_evict;

    function new();
      reset_state();
    endfunction

    function void reset_state();
      foreach (valid[s, w]) begin
        valid[s][w]   = 0;
        pf_line[s][w] = 0;
      end
      foreach (plru[s, b]) plru[s][b] = 0;
      pf_count = 0;
      pf_drain = 0;
      foreach (busy[i]) begin
        busy[i] = 0;
        held[i] = 0;
        bpf[i] = 0;
        nofill[i] = 0;
        err[i] = 0;
        beats[i] = 0;
      end
      completing = -1;
      done_q.delete();
      done_age.delete();
      ar_id.delete();
      ar_addr.delete();
      ar_born.delete();
      ar_took_last = 0;
      cmp_now = 0;
      r_miss = 0;
      r_pf_issue = 0;
      r_pf_used = 0;
      r_pf_evict = 0;
    endfunction

    function bit [2:0] plru_of(set_t s);
      return {plru[s][2], plru[s][1], plru[s][0]};
    endfunction

    function void plru_set(set_t s, bit [2:0] v);
      for (int b = 0; b < 3; b++) plru[s][b] = v[b];
    endfunction

    function int free_count();
      int n = 0;
      foreach (busy[i]) n += !busy[i] && !held[i];
      return n;
    endfunction

    function int find_held(tag_t t, set_t s);
      for (int i = 0; i < Buffers; i++) if (held[i] && btag[i] == t && bset[i] == s) return i;
      return -1;
    endfunction

    function int busy_count();
      int n = 0;
      foreach (busy[i]) n += busy[i];
      return n;
    endfunction

    function int valid_ways(set_t s);
      int n = 0;
      for (int w = 0; w < Ways; w++) n += valid[s][w];
      return n;
    endfunction

    function bit line_valid(tag_t t, set_t s);
      for (int w = 0; w < Ways; w++) if (valid[s][w] && tag[s][w] == t) return 1;
      return 0;
    endfunction

    function int find_buffer(tag_t t, set_t s, bit want_nofill);
      for (int i = 0; i < Buffers; i++)
      if (busy[i] && nofill[i] == want_nofill && btag[i] == t && bset[i] == s) return i;
      return -1;
    endfunction

    function int find_ar(bit [2:0] id, longint now);
      foreach (ar_id[k]) if (ar_id[k] == id && ar_born[k] < now) return k;
      return -1;
    endfunction

    function bit idle();
      return busy_count() == 0 && ar_id.size() == 0 && done_q.size() == 0 && pf_drain == 0;
    endfunction

    function void predict(ic_cycle c);
      int m;
      int f;

      // completion: the head waits while rd_protect is high, two cycles at most
      completing = -1;
      if (done_q.size() > 0 && (!c.rd_protect || done_age[0] >= 2)) completing = done_q[0];
      e_fl_valid = 0;
      e_fl_install = 0;
      e_fl_error = 0;
      e_install = 0;
      e_victim_plru = 0;
      e_rd_ready = 1;
      e_pf_room = free_count() >= 2;
      if (completing >= 0) begin
        e_fl_valid = 1;
        e_fl_id = completing[2:0];
        // the ports report a completion without inv_all, which only stops the install
        e_fl_install = !err[completing] && !nofill[completing];
        e_fl_error = err[completing] && !nofill[completing];
        e_install = e_fl_install && !c.inv_all;
        e_rd_ready = !e_fl_install;
        if (e_fl_install) begin
          int w = -1;
          for (int i = Ways - 1; i >= 0; i--) if (!valid[bset[completing]][i]) w = i;
          if (w >= 0) e_fl_way = w[1:0];
          else begin
            e_victim_plru = 1;
            e_fl_way = plru_victim(plru_of(bset[completing]));
          end
        end
      end

      // compare
      e_hit  = 0;
      e_hits = 0;
      e_held = 0;
      e_miss = MISS_NONE;
      e_pf_issue = 0;
      e_pf_used = 0;
      e_pf_hit_used = 0;
      e_pf_evict = 0;
      if (cmp_now) begin
        int h = find_held(c.cmp_tag, pr_set);
        for (int w = 0; w < Ways; w++) begin
          if (valid[pr_set][w] && pr_tag[w] == c.cmp_tag) begin
            if (e_hits == 0) e_way = w[1:0];
            e_hits++;
          end
        end
        e_hit = e_hits > 0;
        if (e_hits > 1) begin
          model_errors++;
          $display("[%0d] MODEL line %h held in %0d ways of set %0d", c.cycle, c.cmp_tag, e_hits,
                   pr_set);
        end
        e_way_read = pr_ways[e_way];
        e_data = pr_data[e_way];
        if (e_hit && c.cmp_valid && !pr_probe && pf_line[pr_set][e_way] && h < 0) begin
          e_pf_used = 1;
          e_pf_hit_used = 1;
        end
        // a line held for a woken block answers from its buffer
        if (h >= 0) begin
          e_held = 1;
          e_hit = 1;
          e_way = bway[h];
          e_way_read = 1;
          e_data = window_of(bdata[h], pr_half);
        end
        if (c.cmp_valid && !e_hit && pr_probe) begin
          m = find_buffer(c.cmp_tag, pr_set, 0);
          f = -1;
          for (int i = Buffers - 1; i >= 0; i--) if (!busy[i] && !held[i]) f = i;
          if (m >= 0) e_miss = PROBE_COVERED;
          else if (free_count() >= 2) begin
            e_miss = PROBE_ALLOC;
            e_id = f[2:0];
            e_pf_issue = 1;
          end else e_miss = PROBE_DROP;
        end else if (c.cmp_valid && !e_hit) begin
          m = find_buffer(c.cmp_tag, pr_set, 0);
          if (m >= 0 && m != completing && bpf[m]) e_pf_used = 1;
          if (m >= 0) begin
            e_miss = (m == completing) ? MISS_RETRY_DONE : MISS_MERGE;
            e_id   = m[2:0];
          end else begin
            f = -1;
            for (int i = Buffers - 1; i >= 0; i--) if (!busy[i] && !held[i]) f = i;
            if (f >= 0) begin
              e_miss = MISS_ALLOC;
              e_id   = f[2:0];
            end else e_miss = MISS_RETRY_FULL;
          end
        end
      end

      // an install over a prefetched line that no demand access used
      if (e_install && valid[bset[completing]][e_fl_way] && pf_line[bset[completing]][e_fl_way])
        e_pf_evict = !(e_pf_hit_used && pr_set == bset[completing] && e_way == e_fl_way);

      // address channel
      e_ar_must = ar_id.size() > 0 && ar_born[0] < c.cycle && !ar_took_last;
    endfunction

    function void update(ic_cycle c);
      bit read;

      if (!c.rst_n) begin
        reset_state();
        return;
      end

      r_miss = e_miss == MISS_ALLOC;
      r_pf_issue = e_pf_issue;
      r_pf_used = e_pf_used;
      r_pf_evict = e_pf_evict;

      // snapshot of the arrays for the next compare, taken before this cycle's writes
      read = c.rd_valid && c.rd_ready;
      if (read) begin
        for (int w = 0; w < Ways; w++) begin
          snap_tag[w]  = tag[c.rd_set][w];
          snap_data[w] = window_of(data[c.rd_set][w], c.rd_half);
        end
      end

      // compare hit: a use of its way, and of a prefetched line
      if (cmp_now && c.cmp_valid && e_hit) plru_set(pr_set, plru_touch(plru_of(pr_set), e_way));
      if (e_pf_hit_used) begin
        pf_line[pr_set][e_way] = 0;
        pf_count--;
      end
      if (e_pf_evict) pf_count--;

      // held buffers not named by hold are released
      foreach (held[i]) if (held[i] && i != completing && (c.inv_all || !c.hold[i])) held[i] = 0;

      // install and free
      if (completing >= 0) begin
        if (e_install) begin
          int w = e_fl_way;
          set_t s = bset[completing];
          tag[s][w] = btag[completing];
          for (int k = 0; k < Beats; k++) data[s][w][k] = bdata[completing][k];
          valid[s][w] = 1;
          pf_line[s][w] = bpf[completing];
          if (bpf[completing]) pf_count++;
          plru_set(s, plru_touch(plru_of(s), e_fl_way[1:0]));
          bway[completing] = e_fl_way;
        end
        held[completing] = e_install;
        busy[completing] = 0;
        nofill[completing] = 0;
        completing = -1;
        void'(done_q.pop_front());
        void'(done_age.pop_front());
      end
      foreach (done_age[i]) done_age[i]++;

      // prefetched lines invalidated unused are counted one per cycle
      if (pf_drain > 0) pf_drain--;
      if (c.inv_all) begin
        foreach (valid[s, w]) begin
          valid[s][w]   = 0;
          pf_line[s][w] = 0;
        end
        pf_drain += pf_count;
        pf_count = 0;
      end

      // allocation
      if (e_miss == MISS_MERGE && e_pf_used) bpf[e_id] = 0;
      if (e_miss == MISS_ALLOC || e_miss == PROBE_ALLOC) begin
        busy[e_id] = 1;
        bpf[e_id] = e_miss == PROBE_ALLOC;
        nofill[e_id] = 0;
        err[e_id] = 0;
        beats[e_id] = 0;
        btag[e_id] = c.cmp_tag;
        bset[e_id] = pr_set;
        ar_id.push_back(e_id);
        ar_addr.push_back(line_addr(c.cmp_tag, pr_set));
        ar_born.push_back(c.cycle);
      end

      if (c.nofill_all) foreach (busy[i]) if (busy[i]) nofill[i] = 1;

      // refill beat
      if (c.rvalid && c.rready) begin
        if (!busy[c.rid] || beats[c.rid] >= Beats) begin
          model_errors++;
          $display("[%0d] MODEL beat for idle buffer %0d", c.cycle, c.rid);
        end else begin
          bdata[c.rid][beats[c.rid]] = c.rdata;
          err[c.rid] |= c.rresp[1];
          beats[c.rid]++;
          if (beats[c.rid] == Beats) begin
            done_q.push_back(c.rid);
            done_age.push_back(0);
            if (done_q.size() > 3) begin
              model_errors++;
              $display("[%0d] MODEL completion queue holds %0d buffers", c.cycle, done_q.size());
            end
          end
        end
      end

      // address handshake
      ar_took_last = c.arvalid && c.arready;
      if (ar_took_last) begin
        int k = find_ar(c.arid, c.cycle);
        if (k >= 0) begin
          ar_id.delete(k);
          ar_addr.delete(k);
          ar_born.delete(k);
        end
      end

      cmp_now = read;
      if (read) begin
        pr_set  = c.rd_set;
        pr_half = c.rd_half;
        pr_probe = c.rd_probe;
        pr_ways = c.rd_probe ? '0 : c.rd_ways;
        pr_tag  = snap_tag;
        pr_data = snap_data;
      end
    endfunction
  endclass

  class ic_scoreboard;
    ic_model model;
    mailbox #(ic_cycle) mbx;
    longint done_cycle = -1;
    int errors;
    int cnt[string];
    bit prev_ar_stall;
    bit [2:0] prev_arid;
    addr_t prev_araddr;
    bit [2:0] prev_rid;
    bit prev_r;
    bit prev_rst;
    int fl_busy_before[Buffers];

    function new(ic_model model);
      this.model = model;
      mbx = new();
    endfunction

    int bad[string];

    function void fail(longint cycle, string msg, string kind = "check");
      errors++;
      if (bad.exists(kind)) bad[kind]++;
      else bad[kind] = 1;
      if (bad[kind] <= 10) $display("[%0d] MISMATCH %s: %s", cycle, kind, msg);
    endfunction

    function void count(string name);
      if (cnt.exists(name)) cnt[name]++;
      else cnt[name] = 1;
    endfunction

    function int get(string name);
      return cnt.exists(name) ? cnt[name] : 0;
    endfunction

    task run();
      ic_cycle c;
      forever begin
        mbx.get(c);
        check(c);
        done_cycle = c.cycle;
      end
    endtask

    function void check(ic_cycle c);
      if (!c.rst_n) begin
        if (c.arvalid) fail(c.cycle, "ARVALID high in reset");
        if (c.rready) fail(c.cycle, "RREADY high in reset");
        if (!prev_rst && model.busy_count() > 0) count("reset_busy");
        if (!prev_rst && model.ar_id.size() > 0) count("reset_ar_pending");
        count("reset_cycle");
        prev_rst = 1;
        prev_ar_stall = 0;
        prev_r = 0;
        model.update(c);
        return;
      end
      if (prev_rst && c.rd_valid && c.rd_ready) count("read_after_reset");
      prev_rst = 0;

      model.predict(c);

      // read port
      if (c.rd_ready != model.e_rd_ready) begin
        fail(c.cycle, $sformatf("rd_ready %0d expected %0d", c.rd_ready, model.e_rd_ready));
      end
      if (c.rd_valid && c.rd_ready) begin
        count("read");
        if ($test$plusargs("TRACE"))
          $display("[%0d] read set %0d half %0d ways %b", c.cycle, c.rd_set, c.rd_half, c.rd_ways);
        if (c.inv_all) count("read_in_inv");
      end

      // prefetch bookkeeping
      if (c.pf_room != model.e_pf_room)
        fail(c.cycle, $sformatf("pf_room %0d expected %0d", c.pf_room, model.e_pf_room));
      if (c.ev_pf_issue != model.r_pf_issue || c.ev_pf_used != model.r_pf_used ||
          c.ev_pf_evict != model.r_pf_evict || c.ev_pf_drop != (model.pf_drain > 0))
        fail(c.cycle, $sformatf(
             "prefetch events issue %0d used %0d evict %0d drop %0d expected %0d %0d %0d %0d",
             c.ev_pf_issue,
             c.ev_pf_used,
             c.ev_pf_evict,
             c.ev_pf_drop,
             model.r_pf_issue,
             model.r_pf_used,
             model.r_pf_evict,
             model.pf_drain > 0
             ), "prefetch");
      if (model.e_pf_issue) count("pf_issue");
      if (model.e_pf_used) count(model.e_pf_hit_used ? "pf_used_hit" : "pf_used_merge");
      if (model.e_pf_evict) count("pf_evict");
      if (model.pf_drain > 0) count("pf_drop");
      if (c.rd_valid && c.rd_ready && c.rd_probe) count("probe");

      // fill
      if (c.fl_valid != model.e_fl_valid)
        fail(c.cycle, $sformatf("fl_valid %0d expected %0d", c.fl_valid, model.e_fl_valid));
      else if (c.fl_valid) begin
        if (c.fl_id != model.e_fl_id)
          fail(c.cycle, $sformatf("fl_id %0d expected %0d", c.fl_id, model.e_fl_id));
        if (c.fl_install != model.e_fl_install)
          fail(c.cycle, $sformatf(
               "fl_install %0d expected %0d (buffer %0d, inv_all %0d, nofill %0d)",
               c.fl_install,
               model.e_fl_install,
               model.e_fl_id,
               c.inv_all,
               model.nofill[model.e_fl_id]
               ));
        if (c.fl_error != model.e_fl_error)
          fail(c.cycle, $sformatf(
               "fl_error %0d expected %0d (buffer %0d, inv_all %0d, nofill %0d)",
               c.fl_error,
               model.e_fl_error,
               model.e_fl_id,
               c.inv_all,
               model.nofill[model.e_fl_id]
               ), error_kind(c));
        if (model.e_fl_install && c.fl_way != model.e_fl_way)
          fail(c.cycle, $sformatf(
               "fl_way %0d expected %0d (set %0d%s)",
               c.fl_way,
               model.e_fl_way,
               model.bset[model.e_fl_id],
               model.e_victim_plru ? ", pseudo-LRU" : ""
               ));
        if (model.e_install) count("install");
        if (model.e_install && model.e_victim_plru) count("install_plru");
        if (model.e_install && model.bpf[model.e_fl_id]) count("install_prefetch");
        if (c.inv_all && !model.nofill[model.e_fl_id])
          count(model.err[model.e_fl_id] ? "error_in_inv" : "fill_in_inv");
        if (model.e_fl_error) count("fill_error");
        if (model.nofill[model.e_fl_id]) count("fill_nofill");
        if (model.nofill[model.e_fl_id] && model.err[model.e_fl_id]) count("nofill_with_error");
        if (c.nofill_all) count("fill_in_nofill");
      end

      // compare
      if (model.cmp_now) begin
        if (c.cmp_hit != model.e_hit)
          fail(c.cycle, $sformatf(
               "cmp_hit %0d expected %0d (set %0d tag %h)",
               c.cmp_hit,
               model.e_hit,
               model.pr_set,
               c.cmp_tag
               ));
        else if (c.cmp_hit) begin
          count("hit");
          if (c.cmp_way != model.e_way)
            fail(c.cycle, $sformatf("cmp_way %0d expected %0d", c.cmp_way, model.e_way));
          else if (c.cmp_way_read != model.e_way_read)
            fail(c.cycle, $sformatf(
                 "cmp_way_read %0d expected %0d", c.cmp_way_read, model.e_way_read));
          else if (c.cmp_way_read && c.cmp_data != model.e_data)
            fail(c.cycle, $sformatf(
                 "cmp_data of set %0d way %0d half %0d\n  seen     %h\n  expected %h",
                 model.pr_set,
                 c.cmp_way,
                 model.pr_half,
                 c.cmp_data,
                 model.e_data
                 ));
          if (!model.e_way_read) count("hit_unread");
          else count("data_checked");
          if (model.e_held) count("hit_held");
          if (model.e_held && !model.line_valid(c.cmp_tag, model.pr_set)) count("hit_held_evicted");
        end else count("miss");
        if (!c.cmp_valid && !model.e_hit) count("miss_not_live");
        check_miss(c);
      end
      if (c.ev_miss != model.r_miss)
        fail(c.cycle, $sformatf("ev_miss %0d expected %0d", c.ev_miss, model.r_miss));

      check_axi(c);

      if (c.inv_all) count("inv_all");
      if (c.rd_protect && model.done_q.size() > 0) begin
        if (model.completing < 0) count("protect_wait");
        else count("protect_forced");
      end
      if (model.done_q.size() == 3) count("queue_three");
      if (c.nofill_all) begin
        count("nofill_all");
        if (model.busy_count() > 0) count("nofill_busy");
      end
      if ($test$plusargs("TRACE")) trace(c);
      model.update(c);
    endfunction

    function string error_kind(ic_cycle c);
      int k = model.completing;
      if (!c.fl_error || !model.err[k]) return "check";
      if (model.nofill[k]) return "nofill_error";
      if (c.inv_all) return "inv_fill_error";
      return "check";
    endfunction

    function void trace(ic_cycle c);
      if (model.e_miss != MISS_NONE)
        $display(
            "[%0d] compare set %0d tag %h: %s buffer %0d",
            c.cycle,
            model.pr_set,
            c.cmp_tag,
            model.e_miss.name(),
            model.e_id
        );
      if (c.arvalid && c.arready) $display("[%0d] AR id %0d addr %h", c.cycle, c.arid, c.araddr);
      if (c.rvalid && c.rready)
        $display("[%0d] R id %0d resp %0d last %0d", c.cycle, c.rid, c.rresp, c.rlast);
      if (c.fl_valid)
        $display(
            "[%0d] fill id %0d set %0d install %0d error %0d way %0d (%0d ways valid, state %b)",
            c.cycle,
            c.fl_id,
            model.bset[c.fl_id],
            c.fl_install,
            c.fl_error,
            c.fl_way,
            model.valid_ways(model.bset[c.fl_id]),
            model.plru_of(model.bset[c.fl_id])
        );
      if (c.inv_all || c.nofill_all)
        $display("[%0d] inv_all %0d nofill_all %0d", c.cycle, c.inv_all, c.nofill_all);
    endfunction

    function void check_miss(ic_cycle c);
      bit exp_wait;

      case (model.e_miss)
        MISS_MERGE: count("merge");
        MISS_RETRY_DONE: count("retry_done");
        MISS_RETRY_FULL: count("retry_full");
        PROBE_COVERED: count("probe_covered");
        PROBE_DROP: count("probe_drop");
        MISS_ALLOC: begin
          count("alloc");
          if (c.nofill_all) count("alloc_in_nofill");
          if (model.find_buffer(c.cmp_tag, model.pr_set, 1) >= 0) count("alloc_beside_nofill");
          for (int i = 0; i < Buffers; i++)
          if (model.busy[i] && model.btag[i] == c.cmp_tag && model.bset[i] != model.pr_set)
            count("alloc_other_colour");
        end
        default: ;
      endcase
      if (model.e_miss == MISS_NONE) return;
      if (model.e_miss == PROBE_ALLOC) count("probe_alloc");
      exp_wait = model.e_miss == MISS_MERGE || model.e_miss == MISS_ALLOC;
      if (c.cmp_wait != exp_wait)
        fail(c.cycle, $sformatf(
             "miss of set %0d tag %h: cmp_wait %0d expected %0d (%s)",
             model.pr_set,
             c.cmp_tag,
             c.cmp_wait,
             exp_wait,
             model.e_miss.name()
             ));
      else if (exp_wait && c.cmp_id != model.e_id)
        fail(c.cycle, $sformatf(
             "cmp_id %0d expected %0d (%s)", c.cmp_id, model.e_id, model.e_miss.name()));
    endfunction

    function void check_axi(ic_cycle c);
      if (!c.rready) fail(c.cycle, "RREADY low out of reset");
      if (c.arvalid) begin
        int k = model.find_ar(c.arid, c.cycle);
        if (k < 0) fail(c.cycle, $sformatf("unexpected AR id %0d addr %h", c.arid, c.araddr));
        else if (c.araddr != model.ar_addr[k])
          fail(c.cycle, $sformatf(
               "AR id %0d addr %h expected addr %h", c.arid, c.araddr, model.ar_addr[k]));
        if (prev_ar_stall && (c.arid != prev_arid || c.araddr != prev_araddr))
          fail(c.cycle, "AR payload changed before ARREADY");
        if (c.arlen != 3 || c.arsize != 4 || c.arburst != 1 || c.arcache != 4'b0010 ||
            c.arprot != 3'b100)
          fail(c.cycle, $sformatf(
               "AR attributes len %0d size %0d burst %0d cache %b prot %b",
               c.arlen,
               c.arsize,
               c.arburst,
               c.arcache,
               c.arprot
               ));
        if (!c.arready) count("ar_stall");
        if (c.arready && k > 0) count("ar_out_of_order");
      end else begin
        if (prev_ar_stall) fail(c.cycle, "ARVALID dropped before ARREADY");
        else if (model.e_ar_must)
          fail(c.cycle, $sformatf(
               "no AR presented while %0d bursts wait (oldest buffer %0d)",
               model.ar_id.size(),
               model.ar_id[0]
               ));
      end
      prev_ar_stall = c.arvalid && !c.arready;
      prev_arid = c.arid;
      prev_araddr = c.araddr;
      if (c.rvalid && c.rready) begin
        if (prev_r && prev_rid != c.rid && model.beats[prev_rid] != 0) count("r_interleave");
        prev_r   = 1;
        prev_rid = c.rid;
        if (c.rresp == 2) count("slverr");
        if (c.rresp == 3) count("decerr");
      end
    endfunction
  endclass

  class ic_axi_slave;
    virtual hf_icache_if vif;
    int ar_ready_pct = 70;
    int lat_min = 1;
    int lat_max = 16;
    int beat_pct = 70;
    int err_pct = 0;
    bit hold;
    int errors;

    typedef struct {
      bit [2:0] id;
      addr_t addr;
      int next;
      longint ready_at;
      bit [1:0] resp[Beats];
    } burst_t;
    burst_t bursts[$];

    bit r_on;
    int r_sel;
    beat_t r_data;

    function new(virtual hf_icache_if vif);
      this.vif = vif;
    endfunction

    function int outstanding();
      return bursts.size();
    endfunction

    function void drive(bit rst, longint now);
      if (rst) begin
        bursts.delete();
        r_on = 0;
      end
      vif.m_axi_arready = $urandom_range(99) < ar_ready_pct;
      if (!rst && !r_on && !hold && $urandom_range(99) < beat_pct) begin
        int cand[$];
        foreach (bursts[i]) if (bursts[i].ready_at <= now) cand.push_back(i);
        if (cand.size() > 0) begin
          r_sel  = cand[$urandom_range(cand.size()-1)];
          r_on   = 1;
          r_data = random_beat();
        end
      end
      vif.m_axi_rvalid = r_on;
      if (r_on) begin
        vif.m_axi_rid   = bursts[r_sel].id;
        vif.m_axi_rdata = r_data;
        vif.m_axi_rresp = bursts[r_sel].resp[bursts[r_sel].next];
        vif.m_axi_rlast = bursts[r_sel].next == Beats - 1;
      end else begin
        vif.m_axi_rid   = 3'($urandom);
        vif.m_axi_rdata = random_beat();
        vif.m_axi_rresp = 2'($urandom);
        vif.m_axi_rlast = 1'($urandom);
      end
    endfunction

    function void observe(ic_cycle c);
      if (!c.rst_n) return;
      if (c.arvalid && c.arready) begin
        burst_t b;
        foreach (bursts[i])
        if (bursts[i].id == c.arid) begin
          errors++;
          $display("[%0d] AXI second burst on ARID %0d", c.cycle, c.arid);
        end
        b.id = c.arid;
        b.addr = c.araddr;
        b.next = 0;
        b.ready_at = c.cycle + $urandom_range(lat_max, lat_min);
        foreach (b.resp[k]) b.resp[k] = 2'b00;
        if ($urandom_range(99) < err_pct) begin
          int k = $urandom_range(Beats - 1);
          b.resp[k] = $urandom_range(1) ? 2'b10 : 2'b11;
          if ($urandom_range(3) == 0) b.resp[$urandom_range(Beats-1)] = 2'b10;
        end
        bursts.push_back(b);
      end
      if (r_on && c.rvalid && c.rready) begin
        bursts[r_sel].next++;
        if (bursts[r_sel].next == Beats) bursts.delete(r_sel);
        r_on = 0;
      end
    endfunction
  endclass

  class ic_env;
    virtual hf_icache_if vif;
    ic_model model;
    ic_scoreboard sb;
    ic_axi_slave slave;
    longint cycle;

    bit pend;
    tag_t pend_tag;
    bit pend_live;

    // random stimulus
    int read_pct = 70;
    int one_way_pct = 40;
    int live_pct = 90;
    int inv_pct = 0;
    int nofill_pct = 0;
    int pool_pct = 90;
    int probe_pct = 0;
    int protect_pct = 0;

    // hold of filled buffers: a buffer that a live miss waited on is kept for a few
    // cycles after its install, as a woken block keeps it until it leaves fetch
    int hold_min = 1;
    int hold_max = 6;
    int hold_noise_pct = 0;
    bit waiting[Buffers];
    longint keep_until[Buffers];
    bit [Buffers-1:0] keep_forced;
    set_t set_pool[$];
    tag_t tag_pool[$];

    function new(virtual hf_icache_if vif);
      this.vif = vif;
      model = new();
      sb = new(model);
      slave = new(vif);
    endfunction

    task start();
      fork
        sb.run();
      join_none
    endtask

    function ic_cycle sample ();
      ic_cycle c = new();
      c.cycle = cycle;
      c.rst_n = vif.rst_n;
      c.rd_valid = vif.rd_valid;
      c.rd_ready = vif.rd_ready;
      c.rd_set = vif.rd_set;
      c.rd_half = vif.rd_half;
      c.rd_ways = vif.rd_ways;
      c.rd_probe = vif.rd_probe;
      c.rd_protect = vif.rd_protect;
      c.pf_room = vif.pf_room;
      c.cmp_valid = vif.cmp_valid;
      c.cmp_tag = vif.cmp_tag;
      c.cmp_hit = vif.cmp_hit;
      c.cmp_way = vif.cmp_way;
      c.cmp_way_read = vif.cmp_way_read;
      c.cmp_data = vif.cmp_data;
      c.cmp_wait = vif.cmp_wait;
      c.cmp_id = vif.cmp_id;
      c.ev_miss = vif.ev_miss;
      c.fl_valid = vif.fl_valid;
      c.fl_id = vif.fl_id;
      c.fl_install = vif.fl_install;
      c.fl_way = vif.fl_way;
      c.fl_error = vif.fl_error;
      c.hold = vif.hold;
      c.ev_pf_issue = vif.ev_pf_issue;
      c.ev_pf_used = vif.ev_pf_used;
      c.ev_pf_evict = vif.ev_pf_evict;
      c.ev_pf_drop = vif.ev_pf_drop;
      c.inv_all = vif.inv_all;
      c.nofill_all = vif.nofill_all;
      c.arvalid = vif.m_axi_arvalid;
      c.arready = vif.m_axi_arready;
      c.arid = vif.m_axi_arid;
      c.araddr = vif.m_axi_araddr;
      c.arlen = vif.m_axi_arlen;
      c.arsize = vif.m_axi_arsize;
      c.arburst = vif.m_axi_arburst;
      c.arcache = vif.m_axi_arcache;
      c.arprot = vif.m_axi_arprot;
      c.rvalid = vif.m_axi_rvalid;
      c.rready = vif.m_axi_rready;
      c.rid = vif.m_axi_rid;
      c.rdata = vif.m_axi_rdata;
      c.rresp = vif.m_axi_rresp;
      c.rlast = vif.m_axi_rlast;
      return c;
    endfunction

    task step(ic_op op);
      ic_cycle c;

      @(negedge vif.clk);
      vif.rst_n = !op.rst;
      vif.rd_valid = op.rd_valid;
      vif.rd_set = op.set;
      vif.rd_half = op.half;
      vif.rd_ways = op.ways;
      vif.rd_probe = op.probe;
      vif.rd_protect = op.protect;
      for (int i = 0; i < Buffers; i++)
        vif.hold[i] = keep_forced[i] || keep_until[i] > cycle ||
            $urandom_range(99) < hold_noise_pct;
      vif.cmp_valid = pend && pend_live;
      vif.cmp_tag = pend ? pend_tag : tag_t'($urandom);
      vif.inv_all = op.inv_all;
      vif.nofill_all = op.nofill_all;
      slave.drive(op.rst, cycle);

      #2;
      c = sample ();
      sb.mbx.put(c);
      wait (sb.done_cycle == cycle);
      slave.observe(c);
      if (op.rst) begin
        foreach (waiting[i]) begin
          waiting[i] = 0;
          keep_until[i] = 0;
        end
      end else begin
        if (c.cmp_valid && c.cmp_wait) waiting[c.cmp_id] = 1;
        if (c.fl_valid && waiting[c.fl_id]) begin
          if (c.fl_install) keep_until[c.fl_id] = cycle + 1 + $urandom_range(hold_max, hold_min);
          waiting[c.fl_id] = 0;
        end
      end
      pend = !op.rst && c.rd_valid && c.rd_ready;
      pend_tag = op.tag;
      pend_live = op.live;
      cycle++;
    endtask

    task idle(int n = 1);
      ic_op op = new();
      repeat (n) step(op);
    endtask

    task reset(int n = 2);
      ic_op op = new();
      op.rst = 1;
      repeat (n) step(op);
    endtask

    task probe(set_t set, tag_t tag, bit live = 1);
      ic_op op = new();
      op.rd_valid = 1;
      op.probe = 1;
      op.set = set;
      op.tag = tag;
      op.ways = 4'($urandom);
      op.live = live;
      step(op);
    endtask

    task read(set_t set, tag_t tag, win_t half = 0, bit [Ways-1:0] ways = '1, bit live = 1,
              bit inv_all = 0, bit nofill_all = 0);
      ic_op op = new();
      op.rd_valid = 1;
      op.set = set;
      op.tag = tag;
      op.half = half;
      op.ways = ways;
      op.live = live;
      op.inv_all = inv_all;
      op.nofill_all = nofill_all;
      step(op);
    endtask

    // read until the compare of this line has been taken (not a retry)
    task fetch(set_t set, tag_t tag, win_t half = 0, bit [Ways-1:0] ways = '1);
      int tries = 0;
      forever begin
        read(set, tag, half, ways);
        if (pend) begin
          idle();
          if (model.line_valid(tag, set) || model.find_buffer(tag, set, 0) >= 0) return;
        end
        tries++;
        if (tries > 200) begin
          sb.fail(cycle, $sformatf("fetch of set %0d tag %h never accepted", set, tag));
          return;
        end
      end
    endtask

    task drain(int limit = 5000);
      int n = 0;
      while (!model.idle() && n < limit) begin
        idle();
        n++;
      end
      if (!model.idle()) sb.fail(cycle, "refills did not drain");
      idle(2);
    endtask

    function ic_op rand_op();
      ic_op op = new();
      op.rd_valid = $urandom_range(99) < read_pct;
      if (set_pool.size() > 0 && $urandom_range(99) < pool_pct)
        op.set = set_pool[$urandom_range(set_pool.size()-1)];
      else op.set = set_t'($urandom);
      if (tag_pool.size() > 0 && $urandom_range(99) < pool_pct)
        op.tag = tag_pool[$urandom_range(tag_pool.size()-1)];
      else op.tag = tag_t'($urandom);
      op.half = win_t'($urandom);
      op.ways = $urandom_range(99) < one_way_pct ? 4'(1 << $urandom_range(3)) : '1;
      op.probe = $urandom_range(99) < probe_pct;
      op.protect = $urandom_range(99) < protect_pct;
      op.live = $urandom_range(99) < live_pct;
      op.inv_all = $urandom_range(999) < inv_pct;
      op.nofill_all = op.inv_all ? $urandom_range(3) != 0 : $urandom_range(999) < nofill_pct;
      return op;
    endfunction

    task run_random(int n);
      repeat (n) step(rand_op());
    endtask

    function void make_pools(int sets, int tags);
      set_pool.delete();
      tag_pool.delete();
      repeat (sets) begin
        set_t s = set_t'($urandom);
        set_pool.push_back(s);
        if ($urandom_range(2) == 0) set_pool.push_back(s ^ set_t'(8'h40));
      end
      repeat (tags) tag_pool.push_back(tag_t'($urandom));
    endfunction
  endclass

endpackage
