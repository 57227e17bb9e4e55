`include "hf_defs.vh"

package hf_itlb_tb_pkg;

  localparam int Entries = `HF_ITLB_ENTRIES;
  localparam int Tags = 2;

  typedef bit [`HF_VA_W-1:0] va_t;
  typedef bit [`HF_VPN_W-1:0] vpn_t;
  typedef bit [`HF_PPN_W-1:0] ppn_t;
  typedef bit [`HF_ASID_W-1:0] asid_t;

  typedef enum int {
    LK_BARE,
    LK_BARE_FAULT,
    LK_CANON_FAULT,
    LK_HIT,
    LK_PERM_FAULT,
    LK_WAIT_INFLIGHT,
    LK_WAIT_ARRIVING,
    LK_START,
    LK_RETRY_FULL
  } lookup_e;

  function automatic bit [3:0] satp_mode(bit [63:0] satp);
    return satp[63:60];
  endfunction

  function automatic asid_t satp_asid(bit [63:0] satp);
    return satp[59:44];
  endfunction

  function automatic bit translating(bit [1:0] priv, bit [63:0] satp);
    return priv != `HF_PRIV_M &&
        (satp_mode(satp) == `HF_SATP_SV39 || satp_mode(satp) == `HF_SATP_SV48);
  endfunction

  function automatic bit same_page(vpn_t a, vpn_t b, int level);
    return (a >> (9 * level)) == (b >> (9 * level));
  endfunction

  function automatic ppn_t compose_ppn(bit [63:0] pte, int level, va_t va);
    ppn_t mask = (ppn_t'(1) << (9 * level)) - 1;
    ppn_t leaf = pte[41:10];
    return (leaf & ~mask) | (va[43:12] & mask);
  endfunction

  function automatic bit [31:0] mix(bit [63:0] x);
    x = x ^ (x >> 29);
    x = x * 64'hbf58476d1ce4e5b9;
    x = x ^ (x >> 32);
    x = x * 64'h94d049bb133111eb;
    x = x ^ (x >> 31);
    return x[31:0];
  endfunction

  class tl_op;
    bit rst;
    bit lk_valid;
    bit lk_load;
    va_t va;
    bit flush;
    bit flush_addr_valid;
    va_t flush_addr;
    bit flush_asid_valid;
    asid_t flush_asid;
  endclass

  class tl_cycle;
    longint cycle;
    bit rst_n;
    bit [1:0] priv;
    bit [63:0] satp;
    bit lk_valid;
    bit lk_load;
    va_t lk_va;
    bit lk_hit;
    bit lk_fault;
    bit [3:0] lk_cause;
    ppn_t lk_ppn;
    bit lk_wait;
    bit lk_walk_id;
    bit wk_done;
    bit wk_done_id;
    bit wk_done_fault;
    bit [3:0] wk_done_cause;
    bit flush_valid;
    bit flush_addr_valid;
    va_t flush_addr;
    bit flush_asid_valid;
    asid_t flush_asid;
    bit req_valid;
    bit req_ready;
    bit req_id;
    vpn_t req_vpn;
    bit rsp_valid;
    bit rsp_id;
    bit [1:0] rsp_status;
    bit [1:0] rsp_level;
    bit [63:0] rsp_pte;
    bit ev_miss;
  endclass

  class tl_model;
    bit valid[Entries];
    bit sv48[Entries];
    asid_t asid[Entries];
    bit g[Entries];
    bit x[Entries];
    bit u[Entries];
    int level[Entries];
    vpn_t vpn[Entries];
    bit [63:0] pte[Entries];

    bit busy[Tags];
    bit stale[Tags];
    vpn_t wvpn[Tags];
    longint wstart[Tags];

    // satp MODE and ASID of the previous cycle, reset cycles included
    bit [19:0] space_last;

    bit req_id[$];
    vpn_t req_vpn[$];
    longint req_born[$];

    // the reset value of the replacement pointer is not specified; the scoreboard
    // follows one copy of the model per possible value until lookups tell them apart
    int rr;
    bit rr_known;

    int model_errors;

    // prediction of the current cycle
    lookup_e e_kind;
    int e_entry;
    bit e_stale_cover;
    bit e_stale_arriving;
    int e_matches;
    bit e_hit;
    bit e_fault;
    bit [3:0] e_cause;
    ppn_t e_ppn;
    bit e_wait;
    bit e_walk_id;
    bit e_start;
    bit e_done_fault;
    bit [3:0] e_done_cause;
    bit e_done_stale;
    bit e_fill;
    int e_fill_entry;
    bit e_fill_rr;

    // answer registers and walk report, as loaded at the end of earlier cycles
    lookup_e a_kind;
    bit a_hit;
    bit a_fault;
    bit [3:0] a_cause;
    ppn_t a_ppn;
    bit a_wait;
    bit a_walk_id;
    bit r_done;
    bit r_done_id;
    bit r_done_fault;
    bit [3:0] r_done_cause;
    bit r_done_stale;
    bit [1:0] r_done_status;
    bit r_start;

    function new();
      rr_known = 0;
      reset_state();
    endfunction

    function tl_model copy();
      tl_model m = new();
      m.valid = valid;
      m.sv48 = sv48;
      m.asid = asid;
      m.g = g;
      m.x = x;
      m.u = u;
      m.level = level;
      m.vpn = vpn;
      m.pte = pte;
      m.busy = busy;
      m.stale = stale;
      m.wvpn = wvpn;
      m.wstart = wstart;
      m.space_last = space_last;
      m.req_id = req_id;
      m.req_vpn = req_vpn;
      m.req_born = req_born;
      m.rr = rr;
      m.rr_known = rr_known;
      m.model_errors = model_errors;
      m.a_kind = a_kind;
      m.a_hit = a_hit;
      m.a_fault = a_fault;
      m.a_cause = a_cause;
      m.a_ppn = a_ppn;
      m.a_wait = a_wait;
      m.a_walk_id = a_walk_id;
      m.r_done = r_done;
      m.r_done_id = r_done_id;
      m.r_done_fault = r_done_fault;
      m.r_done_cause = r_done_cause;
      m.r_done_stale = r_done_stale;
      m.r_done_status = r_done_status;
      m.r_start = r_start;
      return m;
    endfunction

    function void reset_state();
      foreach (valid[i]) valid[i] = 0;
      foreach (busy[i]) begin
        busy[i]  = 0;
        stale[i] = 0;
      end
      req_id.delete();
      req_vpn.delete();
      req_born.delete();
      rr_known = 0;
      a_hit = 0;
      a_wait = 0;
      r_done = 0;
      r_start = 0;
    endfunction

    function bit entry_match(int i, va_t va, bit [63:0] satp);
      return valid[i] && sv48[i] == (satp_mode(satp) == `HF_SATP_SV48) &&
          (g[i] || asid[i] == satp_asid(satp)) && same_page(vpn[i], va[47:12], level[i]);
    endfunction

    function int lowest_match(va_t va, bit [63:0] satp);
      for (int i = 0; i < Entries; i++) if (entry_match(i, va, satp)) return i;
      return -1;
    endfunction

    function int valid_count();
      int n = 0;
      foreach (valid[i]) n += valid[i];
      return n;
    endfunction

    function bit walks_idle();
      return !busy[0] && !busy[1] && req_id.size() == 0;
    endfunction

    // a fill needs the replacement pointer
    function bit needs_rr(tl_cycle c);
      if (!c.rst_n || !c.rsp_valid || !busy[c.rsp_id]) return 0;
      if (stale[c.rsp_id] || c.flush_valid || space_switch(c) || c.rsp_status != `HF_PTW_OK)
        return 0;
      if (lowest_match({wvpn[c.rsp_id], 12'b0}, c.satp) >= 0) return 0;
      return valid_count() == Entries && !rr_known;
    endfunction

    function bit space_switch(tl_cycle c);
      return c.satp[63:44] != space_last;
    endfunction

    function void predict(tl_cycle c);
      va_t va = c.lk_va;
      bit [3:0] mode = satp_mode(c.satp);
      bit switching = space_switch(c);
      int live;

      e_hit = 0;
      e_fault = 0;
      e_wait = 0;
      e_start = 0;
      e_entry = -1;
      e_stale_cover = 0;
      e_stale_arriving = 0;
      e_matches = 0;

      if (!translating(c.priv, c.satp)) begin
        e_hit = 1;
        if (va[47:44] != 0) begin
          e_kind  = LK_BARE_FAULT;
          e_fault = 1;
          e_cause = `HF_XC_IAF;
        end else begin
          e_kind = LK_BARE;
          e_ppn  = va[43:12];
        end
      end else if (mode == `HF_SATP_SV39 && va[47:38] != '0 && va[47:38] != '1) begin
        e_kind  = LK_CANON_FAULT;
        e_hit   = 1;
        e_fault = 1;
        e_cause = `HF_XC_IPF;
      end else begin
        for (int i = 0; i < Entries; i++)
        if (entry_match(i, va, c.satp)) begin
          if (e_entry < 0) e_entry = i;
          e_matches++;
        end
        if (e_matches > 1) begin
          model_errors++;
          $display("[%0d] MODEL %0d entries match %h", c.cycle, e_matches, va);
          for (int i = 0; i < Entries; i++)
          if (entry_match(i, va, c.satp))
            $display(
                "  entry %0d vpn %h level %0d asid %h g %0d", i, vpn[i], level[i], asid[i], g[i]
            );
        end
        // a stale walk of the page neither answers nor blocks a new walk, even in the
        // cycle of its response; a change of MODE or ASID makes every walk stale at once
        live = -1;
        for (int t = 0; t < Tags; t++) begin
          bit dead = stale[t] || switching;
          if (busy[t] && wvpn[t] == va[47:12]) begin
            if (!dead && live < 0) live = t;
            if (dead) e_stale_cover = 1;
            if (dead && c.rsp_valid && c.rsp_id == t) e_stale_arriving = 1;
          end
        end
        if (e_entry >= 0) begin
          int i = e_entry;
          e_hit   = 1;
          e_fault = !x[i] || (c.priv == `HF_PRIV_U && !u[i]) || (c.priv == `HF_PRIV_S && u[i]);
          e_kind  = e_fault ? LK_PERM_FAULT : LK_HIT;
          e_cause = `HF_XC_IPF;
          e_ppn   = compose_ppn(pte[i], level[i], va);
        end else if (live >= 0) begin
          // a response in the lookup cycle is reported in the next one, so the lookup waits
          e_kind = (c.rsp_valid && c.rsp_id == live) ? LK_WAIT_ARRIVING : LK_WAIT_INFLIGHT;
          e_wait = 1;
          e_walk_id = live[0];
        end else begin
          int free = -1;
          for (int t = Tags - 1; t >= 0; t--) if (!busy[t]) free = t;
          if (free >= 0) begin
            e_kind = LK_START;
            e_wait = c.lk_valid;
            e_walk_id = free[0];
            e_start = c.lk_valid;
          end else e_kind = LK_RETRY_FULL;
        end
      end

      // walk response
      e_fill = 0;
      e_done_stale = 0;
      e_done_fault = 0;
      if (c.rsp_valid) begin
        if (!busy[c.rsp_id]) begin
          model_errors++;
          $display("[%0d] MODEL response for idle tag %0d", c.cycle, c.rsp_id);
        end
        e_done_stale = stale[c.rsp_id] || c.flush_valid || switching;
        e_done_fault = !e_done_stale && c.rsp_status != `HF_PTW_OK;
        e_done_cause = c.rsp_status == `HF_PTW_PF ? `HF_XC_IPF : `HF_XC_IAF;
        if (!e_done_stale && c.rsp_status == `HF_PTW_OK) begin
          e_fill = 1;
          e_fill_rr = 0;
          e_fill_entry = lowest_match({wvpn[c.rsp_id], 12'b0}, c.satp);
          if (e_fill_entry < 0)
            for (int i = Entries - 1; i >= 0; i--) if (!valid[i]) e_fill_entry = i;
          if (e_fill_entry < 0) begin
            e_fill_rr = 1;
            e_fill_entry = rr;
          end
        end
      end
    endfunction

    function void update(tl_cycle c);
      bit switching = space_switch(c);
      space_last = c.satp[63:44];
      if (!c.rst_n) begin
        reset_state();
        return;
      end

      // registered outputs of the next cycle
      if (c.lk_load) begin
        a_kind = e_kind;
        a_hit = e_hit;
        a_fault = e_fault;
        a_cause = e_cause;
        a_ppn = e_ppn;
        a_wait = e_wait;
        a_walk_id = e_walk_id;
      end
      r_done = c.rsp_valid;
      if (c.rsp_valid) begin
        r_done_id = c.rsp_id;
        r_done_fault = e_done_fault;
        r_done_cause = e_done_cause;
        r_done_stale = e_done_stale;
        r_done_status = c.rsp_status;
      end
      r_start = e_start;

      // fill and free
      if (c.rsp_valid) begin
        if (e_fill) begin
          int i = e_fill_entry;
          valid[i] = 1;
          sv48[i] = satp_mode(c.satp) == `HF_SATP_SV48;
          asid[i] = satp_asid(c.satp);
          g[i] = c.rsp_pte[5];
          x[i] = c.rsp_pte[3];
          u[i] = c.rsp_pte[4];
          level[i] = c.rsp_level;
          vpn[i] = wvpn[c.rsp_id];
          pte[i] = c.rsp_pte;
          if (e_fill_rr) rr = (rr + 1) % Entries;
        end
        busy[c.rsp_id]  = 0;
        stale[c.rsp_id] = 0;
      end

      // sfence.vma
      if (c.flush_valid) begin
        for (int i = 0; i < Entries; i++) begin
          bit covers = same_page(vpn[i], c.flush_addr[47:12], level[i]);
          bit owned = asid[i] == c.flush_asid && !g[i];
          case ({
            c.flush_addr_valid, c.flush_asid_valid
          })
            2'b00: valid[i] = 0;
            2'b10: if (covers) valid[i] = 0;
            2'b01: if (owned) valid[i] = 0;
            2'b11: if (covers && owned) valid[i] = 0;
          endcase
        end
        foreach (busy[t]) if (busy[t]) stale[t] = 1;
      end
      if (switching) foreach (busy[t]) if (busy[t]) stale[t] = 1;

      // walker request port
      if (c.req_valid && c.req_ready && req_id.size() > 0 && req_born[0] < c.cycle) begin
        void'(req_id.pop_front());
        void'(req_vpn.pop_front());
        void'(req_born.pop_front());
      end

      // walk start
      if (e_start) begin
        busy[e_walk_id]   = 1;
        stale[e_walk_id]  = c.flush_valid;
        wvpn[e_walk_id]   = c.lk_va[47:12];
        wstart[e_walk_id] = c.cycle;
        req_id.push_back(e_walk_id);
        req_vpn.push_back(c.lk_va[47:12]);
        req_born.push_back(c.cycle);
      end
    endfunction

    // mismatches of this copy against the ports, empty when it agrees
    function string compare(tl_cycle c);
      string s = "";
      if (c.lk_hit != a_hit || c.lk_wait != a_wait)
        s = {
          s,
          $sformatf(
              " lk_hit %0d lk_wait %0d expected %0d %0d (%s);",
              c.lk_hit,
              c.lk_wait,
              a_hit,
              a_wait,
              a_kind.name()
          )
        };
      else if (a_hit) begin
        if (c.lk_fault != a_fault)
          s = {
            s, $sformatf(" lk_fault %0d expected %0d (%s);", c.lk_fault, a_fault, a_kind.name())
          };
        else if (a_fault && c.lk_cause != a_cause)
          s = {s, $sformatf(" lk_cause %0d expected %0d;", c.lk_cause, a_cause)};
        else if (!a_fault && c.lk_ppn != a_ppn)
          s = {s, $sformatf(" lk_ppn %h expected %h (%s);", c.lk_ppn, a_ppn, a_kind.name())};
      end else if (a_wait && c.lk_walk_id != a_walk_id)
        s = {
          s, $sformatf(" lk_walk_id %0d expected %0d (%s);", c.lk_walk_id, a_walk_id, a_kind.name())
        };
      if (c.ev_miss != r_start)
        s = {s, $sformatf(" ev_miss %0d expected %0d;", c.ev_miss, r_start)};
      if (c.wk_done != r_done)
        s = {s, $sformatf(" wk_done %0d expected %0d;", c.wk_done, r_done)};
      else if (r_done) begin
        if (c.wk_done_id != r_done_id) s = {s, $sformatf(" wk_done_id %0d;", c.wk_done_id)};
        if (c.wk_done_fault != r_done_fault)
          s = {
            s,
            $sformatf(
                " wk_done_fault %0d expected %0d (status %0d, stale %0d);",
                c.wk_done_fault,
                r_done_fault,
                r_done_status,
                r_done_stale
            )
          };
        else if (r_done_fault && c.wk_done_cause != r_done_cause)
          s = {s, $sformatf(" wk_done_cause %0d expected %0d;", c.wk_done_cause, r_done_cause)};
      end
      begin
        bit want = req_id.size() > 0 && req_born[0] < c.cycle;
        if (c.req_valid != want)
          s = {s, $sformatf(" m_ptw_req_valid %0d expected %0d;", c.req_valid, want)};
        else if (want && (c.req_id != req_id[0] || c.req_vpn != req_vpn[0]))
          s = {
            s,
            $sformatf(
                " request tag %0d vpn %h expected %0d %h;",
                c.req_id,
                c.req_vpn,
                req_id[0],
                req_vpn[0]
            )
          };
      end
      return s;
    endfunction
  endclass

  class tl_scoreboard;
    tl_model models[$];
    mailbox #(tl_cycle) mbx;
    longint done_cycle = -1;
    int errors;
    int cnt[string];
    int bad[string];
    bit prev_rst;
    int branches;

    function new();
      tl_model m = new();
      models.push_back(m);
      mbx = new();
    endfunction

    function tl_model model();
      return models[0];
    endfunction

    function void count(string name);
      if (cnt.exists(name)) cnt[name]++;
      else cnt[name] = 1;
    endfunction

    function int get(string name);
      return cnt.exists(name) ? cnt[name] : 0;
    endfunction

    function void fail(longint cycle, string msg, string kind = "check");
      errors++;
      if (bad.exists(kind)) bad[kind]++;
      else bad[kind] = 1;
      if (bad[kind] <= 10) $display("[%0d] MISMATCH %s:%s", cycle, kind, msg);
    endfunction

    task run();
      tl_cycle c;
      forever begin
        mbx.get(c);
        check(c);
        done_cycle = c.cycle;
      end
    endtask

    function void check(tl_cycle c);
      tl_model keep  [$];
      string   first;

      if (!c.rst_n) begin
        if (c.req_valid) fail(c.cycle, " m_ptw_req_valid high in reset");
        if (!prev_rst && !models[0].walks_idle()) count("reset_walks");
        if (!prev_rst && models[0].req_id.size() > 0) count("reset_request");
        count("reset_cycle");
        prev_rst = 1;
        while (models.size() > 1) void'(models.pop_back());
        models[0].update(c);
        return;
      end
      if (prev_rst && c.lk_valid) count("lookup_after_reset");
      prev_rst = 0;

      foreach (models[k]) models[k].predict(c);
      foreach (models[k]) begin
        string s = models[k].compare(c);
        if (k == 0) first = s;
        if (s == "") keep.push_back(models[k]);
      end
      if (keep.size() == 0) fail(c.cycle, first);
      else models = keep;

      collect(c);
      if ($test$plusargs("TRACE"))
        $display(
            "[%0d] lk %0d va %h %s busy %0d%0d stale %0d%0d | hit %0d wait %0d id %0d ev %0d | rsp %0d id %0d st %0d | req %0d rdy %0d id %0d | flush %0d",
            c.cycle,
            c.lk_valid,
            c.lk_va,
            models[0].e_kind.name(),
            models[0].busy[0],
            models[0].busy[1],
            models[0].stale[0],
            models[0].stale[1],
            c.lk_hit,
            c.lk_wait,
            c.lk_walk_id,
            c.ev_miss,
            c.rsp_valid,
            c.rsp_id,
            c.rsp_status,
            c.req_valid,
            c.req_ready,
            c.req_id,
            c.flush_valid
        );

      // split on a replacement with an unknown pointer
      if (models[0].needs_rr(c)) begin
        tl_model base = models[0];
        models.delete();
        for (int r = 0; r < Entries; r++) begin
          tl_model m = base.copy();
          m.rr = r;
          m.rr_known = 1;
          m.predict(c);
          models.push_back(m);
        end
        branches++;
      end
      foreach (models[k]) models[k].update(c);
    endfunction

    function void collect(tl_cycle c);
      tl_model m = models[0];
      if (c.lk_valid) begin
        count(m.e_kind.name());
        if (m.e_kind == LK_HIT || m.e_kind == LK_PERM_FAULT) begin
          count($sformatf(
                "hit_level%0d_%s",
                m.level[m.e_entry],
                satp_mode(
                    c.satp
                ) == `HF_SATP_SV48 ? "sv48" : "sv39"
                ));
          if (m.g[m.e_entry] && m.asid[m.e_entry] != satp_asid(c.satp)) count("global_other_asid");
          if (!m.x[m.e_entry]) count("perm_x");
          else if (c.priv == `HF_PRIV_U && !m.u[m.e_entry]) count("perm_u_in_u");
          else if (c.priv == `HF_PRIV_S && m.u[m.e_entry]) count("perm_u_in_s");
        end
        if (c.priv == `HF_PRIV_M && translating(`HF_PRIV_S, c.satp)) count("machine_with_satp");
        if (!translating(c.priv, c.satp) && satp_mode(c.satp) != 0 && c.priv != `HF_PRIV_M)
          count("other_mode_bare");
        if (m.e_kind == LK_START || m.e_kind == LK_RETRY_FULL || m.e_kind == LK_WAIT_INFLIGHT) begin
          for (int i = 0; i < Entries; i++) begin
            if (m.valid[i] && same_page(m.vpn[i], c.lk_va[47:12], m.level[i])) begin
              if (m.sv48[i] != (satp_mode(c.satp) == `HF_SATP_SV48)) count("miss_other_mode");
              else if (!m.g[i] && m.asid[i] != satp_asid(c.satp)) count("miss_other_asid");
            end
          end
        end
        if (m.e_kind == LK_START && c.flush_valid) count("start_in_flush");
        if (m.e_kind == LK_START && m.e_stale_arriving) count("start_at_stale_response");
        if (m.e_stale_cover)
          case (m.e_kind)
            LK_START: count("start_over_stale");
            LK_WAIT_INFLIGHT: count("wait_beside_stale");
            LK_RETRY_FULL: count("retry_full_beside_stale");
            default: ;
          endcase
      end else if (m.e_kind == LK_START) count("start_without_valid");
      if (c.req_valid && !c.req_ready) count("req_stall");
      if (c.req_valid && c.req_ready && m.req_id.size() > 1) count("req_queued");
      if (m.space_switch(c) && !m.walks_idle()) count("switch_walks");
      if (c.rsp_valid) begin
        if (m.e_done_stale) count("rsp_stale");
        if (m.busy[c.rsp_id] && !m.stale[c.rsp_id] && m.space_switch(c)) count("rsp_at_switch");
        if (c.flush_valid) count("rsp_in_flush");
        if (m.e_done_fault) count(c.rsp_status == `HF_PTW_PF ? "rsp_pf" : "rsp_af");
        if (m.e_fill) begin
          count("fill");
          count($sformatf("fill_level%0d", c.rsp_level));
          if (m.e_fill_rr) count("fill_rr");
          else if (m.valid[m.e_fill_entry]) count("fill_rewrite");
        end
        if (m.busy[!c.rsp_id])
          count(m.wstart[!c.rsp_id] < m.wstart[c.rsp_id] ? "rsp_out_of_order" : "rsp_in_order");
      end
      if (c.flush_valid) begin
        int kind = {c.flush_addr_valid, c.flush_asid_valid};
        count($sformatf("flush_kind%0d", kind));
        for (int i = 0; i < Entries; i++) begin
          if (!m.valid[i]) continue;
          if (m.g[i] && kind == 1 && m.asid[i] == c.flush_asid) count("flush_kept_global");
          if (m.g[i] && kind == 3 && m.asid[i] == c.flush_asid && same_page(
                  m.vpn[i], c.flush_addr[47:12], m.level[i]
              ))
            count("flush_kept_global");
          if (m.g[i] && kind == 2 && same_page(m.vpn[i], c.flush_addr[47:12], m.level[i]))
            count("flush_global_by_addr");
          if (m.level[i] > 0 && kind[1] && same_page(
                  m.vpn[i], c.flush_addr[47:12], m.level[i]
              ) && m.vpn[i] != c.flush_addr[47:12])
            count("flush_superpage");
        end
        if (m.busy[0] || m.busy[1]) count("flush_walks");
      end
    endfunction
  endclass

  class tl_walker;
    virtual hf_itlb_if vif;
    int ready_pct = 70;
    int lat_min = 1;
    int lat_max = 12;
    int rsp_pct = 80;
    int pf_pct = 5;
    int af_pct = 3;
    int force_level = -1;
    int nox_pct = 10;
    int global_pct = 15;
    bit hold;
    int errors;

    typedef struct {
      bit id;
      vpn_t vpn;
      bit [63:0] satp;
      longint ready_at;
      bit go;
    } walk_t;
    walk_t walks[$];

    function new(virtual hf_itlb_if vif);
      this.vif = vif;
    endfunction

    function int outstanding();
      return walks.size();
    endfunction

    // page table of the current address space; a global region maps alike in every
    // address space, and a change of the knobs below must be followed by sfence.vma
    function void leaf(vpn_t vpn, bit [63:0] satp, output bit [1:0] level, output bit [63:0] pte);
      bit [3:0] mode = satp_mode(satp);
      bit global_region = mix({mode, 24'h5a5a5a, vpn >> 27}) % 100 < global_pct;
      asid_t space = global_region ? 16'h0 : satp_asid(satp);
      bit [63:0] key = {mode, space, 8'h0, vpn};
      bit [31:0] h;
      level = 0;
      if (mode == `HF_SATP_SV48 && mix(key >> 27) % 6 == 0) level = 3;
      else if (mix((key >> 18) ^ 64'h1) % 5 == 0) level = 2;
      else if (mix((key >> 9) ^ 64'h2) % 3 == 0) level = 1;
      if (force_level >= 0) level = force_level;
      h = mix(key >> (9 * level) ^ 64'h3);
      pte = {mix(key >> (9 * level) ^ 64'h4), mix(key >> (9 * level) ^ 64'h5)};
      pte[0] = 1;
      pte[1] = 1;
      pte[3] = h % 100 >= nox_pct;
      pte[4] = h[8];
      pte[5] = global_region;
    endfunction

    function void drive(bit rst, longint now);
      vif.m_ptw_req_ready = $urandom_range(99) < ready_pct;
      vif.s_ptw_rsp_valid = 0;
      vif.s_ptw_rsp_id = 1'($urandom);
      vif.s_ptw_rsp_status = 2'($urandom_range(2));
      vif.s_ptw_rsp_level = 2'($urandom);
      vif.s_ptw_rsp_pte = {$urandom, $urandom};
      if (rst) begin
        walks.delete();
        return;
      end
      begin
        int cand[$];
        foreach (walks[i]) if (walks[i].go) cand.push_back(i);
        if (cand.size() == 0 && !hold && $urandom_range(99) < rsp_pct)
          foreach (walks[i]) if (walks[i].ready_at <= now) cand.push_back(i);
        if (cand.size() > 0) begin
          int k = cand[$urandom_range(cand.size()-1)];
          bit [1:0] level;
          bit [63:0] pte;
          int roll = $urandom_range(99);
          leaf(walks[k].vpn, walks[k].satp, level, pte);
          vif.s_ptw_rsp_valid = 1;
          vif.s_ptw_rsp_id = walks[k].id;
          vif.s_ptw_rsp_status = roll < pf_pct ? `HF_PTW_PF :
              roll < pf_pct + af_pct ? `HF_PTW_AF : `HF_PTW_OK;
          vif.s_ptw_rsp_level = level;
          vif.s_ptw_rsp_pte = pte;
          walks.delete(k);
        end
      end
    endfunction

    // answer tag id in the next cycle, ignoring hold and latency
    function void release_tag(bit id);
      foreach (walks[i]) if (walks[i].id == id) walks[i].go = 1;
    endfunction

    function bit holds(bit id);
      foreach (walks[i]) if (walks[i].id == id) return 1;
      return 0;
    endfunction

    function void observe(tl_cycle c);
      if (!c.rst_n) return;
      if (c.req_valid && c.req_ready) begin
        walk_t w;
        foreach (walks[i])
        if (walks[i].id == c.req_id) begin
          errors++;
          $display("[%0d] WALKER second request on tag %0d", c.cycle, c.req_id);
        end
        if (c.rsp_valid && c.rsp_id == c.req_id) begin
          errors++;
          $display("[%0d] WALKER request on tag %0d in its response cycle", c.cycle, c.req_id);
        end
        w.id = c.req_id;
        w.vpn = c.req_vpn;
        w.satp = c.satp;
        w.ready_at = c.cycle + $urandom_range(lat_max, lat_min);
        w.go = 0;
        walks.push_back(w);
      end
    endfunction
  endclass

  class tl_env;
    virtual hf_itlb_if vif;
    tl_scoreboard sb;
    tl_walker walker;
    longint cycle;

    bit [1:0] priv = `HF_PRIV_S;
    bit [63:0] satp;

    int lookup_pct = 80;
    int load_pct = 85;
    int flush_pct = 0;
    int noncanon_pct = 5;
    int pool_pct = 90;
    int satp_pct = 2;
    // satp changes that do not wait for the walks to drain, per thousand cycles
    int switch_pct = 0;
    // check every hit against the walker's tables of the current address space
    bit check_table;
    int table_errors;
    // the lookup whose answer the registers hold
    va_t load_va;
    bit [63:0] load_satp;
    bit [1:0] load_priv;
    vpn_t page_pool[$];
    asid_t asid_pool[$];
    bit [3:0] mode_pool[$];

    function new(virtual hf_itlb_if vif);
      this.vif = vif;
      sb = new();
      walker = new(vif);
      satp = {`HF_SATP_SV39, 16'h0001, 44'h0};
      asid_pool = '{16'h0001, 16'h0002, 16'h0033};
      mode_pool = '{`HF_SATP_SV39, `HF_SATP_SV48};
    endfunction

    function tl_model model();
      return sb.models[0];
    endfunction

    task start();
      fork
        sb.run();
      join_none
    endtask

    function tl_cycle sample ();
      tl_cycle c = new();
      c.cycle = cycle;
      c.rst_n = vif.rst_n;
      c.priv = vif.priv;
      c.satp = vif.satp;
      c.lk_valid = vif.lk_valid;
      c.lk_load = vif.lk_load;
      c.lk_va = vif.lk_va;
      c.lk_hit = vif.lk_hit;
      c.lk_fault = vif.lk_fault;
      c.lk_cause = vif.lk_cause;
      c.lk_ppn = vif.lk_ppn;
      c.lk_wait = vif.lk_wait;
      c.lk_walk_id = vif.lk_walk_id;
      c.wk_done = vif.wk_done;
      c.wk_done_id = vif.wk_done_id;
      c.wk_done_fault = vif.wk_done_fault;
      c.wk_done_cause = vif.wk_done_cause;
      c.flush_valid = vif.flush_valid;
      c.flush_addr_valid = vif.flush_addr_valid;
      c.flush_addr = vif.flush_addr;
      c.flush_asid_valid = vif.flush_asid_valid;
      c.flush_asid = vif.flush_asid;
      c.req_valid = vif.m_ptw_req_valid;
      c.req_ready = vif.m_ptw_req_ready;
      c.req_id = vif.m_ptw_req_id;
      c.req_vpn = vif.m_ptw_req_vpn;
      c.rsp_valid = vif.s_ptw_rsp_valid;
      c.rsp_id = vif.s_ptw_rsp_id;
      c.rsp_status = vif.s_ptw_rsp_status;
      c.rsp_level = vif.s_ptw_rsp_level;
      c.rsp_pte = vif.s_ptw_rsp_pte;
      c.ev_miss = vif.ev_miss;
      return c;
    endfunction

    task step(tl_op op);
      tl_cycle c;

      @(negedge vif.clk);
      vif.rst_n = !op.rst;
      vif.priv = priv;
      vif.satp = satp;
      vif.lk_valid = op.lk_valid;
      vif.lk_load = op.lk_load;
      vif.lk_va = op.va;
      vif.flush_valid = op.flush;
      vif.flush_addr_valid = op.flush_addr_valid;
      vif.flush_addr = op.flush_addr;
      vif.flush_asid_valid = op.flush_asid_valid;
      vif.flush_asid = op.flush_asid;
      walker.drive(op.rst, cycle);

      #2;
      c = sample ();
      sb.mbx.put(c);
      wait (sb.done_cycle == cycle);
      walker.observe(c);
      if (check_table && c.rst_n && c.lk_hit && !c.lk_fault && translating(load_priv, load_satp))
      begin
        bit [1:0] level;
        bit [63:0] pte;
        walker.leaf(load_va[47:12], load_satp, level, pte);
        if (c.lk_ppn != compose_ppn(pte, level, load_va)) begin
          table_errors++;
          sb.fail(cycle, $sformatf(" %h translated to %h, the tables of satp %h give %h", load_va,
                                   c.lk_ppn, load_satp, compose_ppn(pte, level, load_va)), "table");
        end
      end
      if (c.lk_load) begin
        load_va   = c.lk_va;
        load_satp = c.satp;
        load_priv = c.priv;
      end
      cycle++;
    endtask

    task idle(int n = 1);
      repeat (n) begin
        tl_op op = new();
        op.va = va_t'({$urandom, $urandom});
        op.lk_load = $urandom_range(99) < load_pct;
        step(op);
      end
    endtask

    task reset(int n = 2);
      tl_op op = new();
      op.rst = 1;
      repeat (n) step(op);
    endtask

    task lookup(va_t va);
      tl_op op = new();
      op.lk_valid = 1;
      op.lk_load = 1;
      op.va = va;
      step(op);
    endtask

    task flush(bit addr_valid, va_t addr, bit asid_valid, asid_t asid);
      tl_op op = new();
      op.flush = 1;
      op.flush_addr_valid = addr_valid;
      op.flush_addr = addr;
      op.flush_asid_valid = asid_valid;
      op.flush_asid = asid;
      step(op);
    endtask

    // Look up until the answer is final or the awaited walk failed. The answer and
    // the walk report are registers, so they are read after the clock edge that
    // loads them, before the next lookup is driven.
    task translate(va_t va, int limit = 400);
      int n = 0;
      int waiting = -1;
      forever begin
        tl_op op = new();
        op.lk_valid = 1;
        op.lk_load = 1;
        op.va = va;
        step(op);
        @(posedge vif.clk);
        #1;
        if (!vif.rst_n) return;
        if (vif.lk_hit) return;
        if (waiting >= 0 && vif.wk_done && vif.wk_done_id == waiting && vif.wk_done_fault) return;
        if (vif.lk_wait) waiting = vif.lk_walk_id;
        n++;
        if (n > limit) begin
          sb.fail(cycle, $sformatf(" translation of %h never completed", va), "liveness");
          return;
        end
      end
    endtask

    task drain(int limit = 2000);
      int n = 0;
      while ((!model().walks_idle() || walker.outstanding() > 0) && n < limit) begin
        idle();
        n++;
      end
      if (!model().walks_idle()) sb.fail(cycle, " walks did not drain", "liveness");
    endtask

    // new page tables: wait for the walks, then sfence.vma of everything
    task retable();
      drain();
      flush(0, 0, 0, 0);
    endtask

    task set_context(bit [1:0] new_priv, bit [3:0] mode, asid_t asid);
      drain();
      priv = new_priv;
      satp = {mode, asid, 44'($urandom)};
    endtask

    function va_t canonical(va_t va);
      if (satp_mode(satp) == `HF_SATP_SV39 && translating(priv, satp)) va[47:39] = {9{va[38]}};
      if (!translating(priv, satp)) va[47:44] = 0;
      return va;
    endfunction

    function va_t pick_va();
      va_t va;
      if (page_pool.size() > 0 && $urandom_range(99) < pool_pct)
        va = {page_pool[$urandom_range(page_pool.size()-1)], 12'($urandom)};
      else va = va_t'({$urandom, $urandom});
      if ($urandom_range(99) >= noncanon_pct) va = canonical(va);
      return va;
    endfunction

    function void make_pool(int regions, int pages);
      page_pool.delete();
      repeat (regions) begin
        vpn_t base = vpn_t'({$urandom, $urandom});
        int   span = $urandom_range(3);
        repeat (pages) begin
          vpn_t v = base;
          case (span)
            0: v[8:0] = 9'($urandom_range(15));
            1: v[17:0] = 18'($urandom);
            2: v[26:0] = 27'($urandom);
            default: v[35:0] = {v[35:27] ^ 9'($urandom_range(1)), 27'($urandom)};
          endcase
          page_pool.push_back(v);
        end
      end
    endfunction

    function tl_op rand_op();
      tl_op op = new();
      op.lk_valid = $urandom_range(99) < lookup_pct;
      op.lk_load = $urandom_range(99) < load_pct;
      op.va = pick_va();
      if ($urandom_range(999) < flush_pct) begin
        op.flush = 1;
        op.flush_addr_valid = $urandom_range(1);
        op.flush_addr = pick_va();
        op.flush_asid_valid = $urandom_range(1);
        op.flush_asid = asid_pool[$urandom_range(asid_pool.size()-1)];
      end
      return op;
    endfunction

    task run_random(int n);
      repeat (n) begin
        if ((model().walks_idle() && walker.outstanding() == 0 && $urandom_range(
                999
            ) < satp_pct * 10) || $urandom_range(999) < switch_pct) begin
          int p = $urandom_range(9);
          priv = p < 4 ? `HF_PRIV_U : p < 8 ? `HF_PRIV_S : `HF_PRIV_M;
          satp = {
            mode_pool[$urandom_range(mode_pool.size()-1)],
            asid_pool[$urandom_range(asid_pool.size()-1)],
            44'($urandom)
          };
        end
        step(rand_op());
      end
    endtask
  endclass

endpackage
