`include "hf_defs.vh"

package hf_btb_tb_pkg;

  localparam int VaW = `HF_VA_W;
  localparam int Sets = `HF_BTB_SETS;
  localparam int Ways = `HF_BTB_WAYS;
  localparam int Slots = `HF_BTB_SLOTS;
  localparam int MetaW = `HF_BTB_META_W;
  localparam int OffW = `HF_OFF_W;
  localparam int WinW = `HF_WIN_OFF_W;
  localparam int TagLsb = WinW + 10;
  localparam bit [3:0] LastParcel = 4'(`HF_PARCELS - 1);

  typedef logic [VaW-1:0] addr_t;

  typedef struct {
    bit valid;
    bit [3:0] off;
    bit [2:0] cfi;
    bit rvc;
    addr_t target;
    bit tway_valid;
    bit [1:0] tway;
  } slot_t;

  typedef struct {
    bit valid;
    bit [11:0] tag;
    bit [3:0] start;
    slot_t slot[Slots];
    bit ft_valid;
    bit [1:0] ft_way;
    bit cut;
  } entry_t;

  // what a prediction read saw, handed back with its training update
  class btb_read;
    int cycle;
    addr_t pc;
    bit hit;
    int way;
    bit ambiguous;
    bit [Ways-1:0] valid;
    entry_t entry;
    logic [MetaW-1:0] meta;
  endclass

  class btb_update;
    addr_t pc;
    bit [3:0] end_off;
    bit taken;
    addr_t target;
    bit pd_valid[Slots];
    bit [3:0] pd_off[Slots];
    bit [2:0] pd_cfi[Slots];
    bit pd_rvc[Slots];
    addr_t pd_target[Slots];
    bit next_way_valid;
    bit [1:0] next_way;
    btb_read seen;

    function bit [3:0] last_parcel(int k);
      return pd_off[k] + (pd_rvc[k] ? 4'd0 : 4'd1);
    endfunction
  endclass

  function automatic bit [9:0] set_of(addr_t pc);
    return 10'(pc >> WinW) ^ 10'(pc[OffW:1] << (10 - OffW));
  endfunction

  function automatic bit [3:0] slot_end(slot_t s);
    return s.off + (s.rvc ? 4'd0 : 4'd1);
  endfunction

  function automatic bit [11:0] tag_of(addr_t pc);
    return 12'(pc >> TagLsb) ^ 12'(pc >> (TagLsb + 12));
  endfunction

  function automatic bit indirect(bit [2:0] cfi);
    return cfi == `HF_CFI_JALR || cfi == `HF_CFI_ICALL || cfi == `HF_CFI_RET;
  endfunction

  function automatic bit same_entry(entry_t a, entry_t b);
    if (a.valid != b.valid || a.tag != b.tag || a.start != b.start || a.cut != b.cut) return 0;
    if (a.ft_valid != b.ft_valid || (a.ft_valid && a.ft_way != b.ft_way)) return 0;
    for (int k = 0; k < Slots; k++) begin
      if (a.slot[k].valid != b.slot[k].valid) return 0;
      if (!a.slot[k].valid) continue;
      if (a.slot[k].off != b.slot[k].off || a.slot[k].cfi != b.slot[k].cfi ||
          a.slot[k].rvc != b.slot[k].rvc || a.slot[k].target != b.slot[k].target ||
          a.slot[k].tway_valid != b.slot[k].tway_valid ||
          (a.slot[k].tway_valid && a.slot[k].tway != b.slot[k].tway))
        return 0;
    end
    return 1;
  endfunction

  // reference BTB with the slot merge and the victim choice
  class btb_model;
    entry_t ways[Sets][Ways];
    int rr;
    int writes;
    int allocations;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (ways[s, w]) ways[s][w] = '{default: '0};
      rr = 0;
    endfunction

    function btb_read predict(addr_t pc, int cycle);
      btb_read r = new();
      int hits = 0;
      r.cycle = cycle;
      r.pc = pc;
      r.hit = 0;
      r.way = 0;
      for (int w = 0; w < Ways; w++) begin
        entry_t e = ways[set_of(pc)][w];
        r.valid[w] = e.valid;
        if (e.valid && e.tag == tag_of(pc) && e.start == 4'(pc[OffW:1])) begin
          if (hits == 0) begin
            r.way = w;
            r.entry = e;
          end
          hits++;
        end
      end
      r.hit = hits > 0;
      r.ambiguous = hits > 1;
      return r;
    endfunction

    function void update(btb_update u);
      bit [3:0] s = 4'(u.pc[OffW:1]);
      slot_t all[$];
      entry_t e;
      btb_read r = u.seen;
      bit old_hit;
      bit before_end = 0;
      int way;
      if (r == null) begin
        $display("  error: update of %h without a prediction read", u.pc);
        return;
      end
      old_hit = r.hit;

      // reported transfers up to the end, then the old slots after it
      for (int k = 0; k < Slots; k++) begin
        slot_t n;
        if (!u.pd_valid[k] || u.pd_off[k] < s || u.pd_off[k] > u.end_off) continue;
        n = '{default: '0};
        n.valid = 1;
        n.off = u.pd_off[k];
        n.cfi = u.pd_cfi[k];
        n.rvc = u.pd_rvc[k];
        n.target = u.pd_target[k];
        if (old_hit) begin
          for (int j = 0; j < Slots; j++) begin
            if (r.entry.slot[j].valid && r.entry.slot[j].off == n.off &&
                r.entry.slot[j].cfi == n.cfi) begin
              n.tway_valid = r.entry.slot[j].tway_valid;
              n.tway = r.entry.slot[j].tway;
            end
          end
        end
        if (u.taken && u.last_parcel(k) == u.end_off) begin
          if (indirect(n.cfi)) n.target = u.target;
          if (u.next_way_valid) begin
            n.tway_valid = 1;
            n.tway = u.next_way;
          end
        end
        all.push_back(n);
      end
      if (old_hit) begin
        for (int k = 0; k < Slots; k++) begin
          if (r.entry.slot[k].valid && r.entry.slot[k].off <= u.end_off) before_end = 1;
        end
      end

      // no transfer in the block: nothing, or the stale entry of a not-taken block is cleared
      if (all.size() == 0) begin
        if (old_hit && !u.taken && before_end) begin
          ways[set_of(u.pc)][r.way].valid = 0;
          writes++;
        end
        return;
      end
      if (old_hit) begin
        for (int k = 0; k < Slots; k++) begin
          if (r.entry.slot[k].valid && r.entry.slot[k].off > u.end_off) all.push_back(r.entry.slot[k]);
        end
      end
      all.sort() with (item.off);
      while (all.size() > Slots) void'(all.pop_back());

      e = '{default: '0};
      e.valid = 1;
      e.tag = tag_of(u.pc);
      e.start = s;
      foreach (all[k]) e.slot[k] = all[k];
      if (!u.taken && u.next_way_valid) begin
        e.ft_valid = 1;
        e.ft_way = u.next_way;
      end else if (old_hit) begin
        e.ft_valid = r.entry.ft_valid;
        e.ft_way = r.entry.ft_way;
      end
      if (e.slot[1].valid && slot_end(e.slot[1]) < LastParcel && u.taken &&
          u.end_off > slot_end(e.slot[1]))
        e.cut = 1;
      else if (!u.taken && u.end_off == LastParcel) e.cut = 0;
      else
        e.cut = old_hit && r.entry.cut && r.entry.slot[1].valid && e.slot[1].valid &&
            r.entry.slot[1].off == e.slot[1].off && r.entry.slot[1].rvc == e.slot[1].rvc;
      if (old_hit && same_entry(e, r.entry)) return;

      if (old_hit) begin
        way = r.way;
      end else begin
        way = -1;
        for (int w = Ways - 1; w >= 0; w--) if (!r.valid[w]) way = w;
        if (way < 0) way = rr;
        rr = (rr + 1) % Ways;
        allocations++;
      end
      ways[set_of(u.pc)][way] = e;
      writes++;
    endfunction
  endclass

  // compares every response with the read the model made in the request cycle
  class btb_scoreboard;
    mailbox #(btb_read) expected;
    int checks;
    int errors;
    int cut_hits;
    int way_slots;

    function new();
      expected = new();
    endfunction

    function void fail(string text);
      errors++;
      $display("  error: %s", text);
    endfunction

    function void compare(btb_read r, bit hit, bit [1:0] way, bit [Slots-1:0] slot_valid,
                          bit [Slots*OffW-1:0] slot_off, bit [Slots*3-1:0] slot_cfi,
                          bit [Slots-1:0] slot_rvc, bit [Slots*VaW-1:0] slot_target,
                          bit [Slots-1:0] tway_valid, bit [Slots*2-1:0] tway, bit ft_valid,
                          bit [1:0] ft_way, bit cut);
      checks++;
      if (hit != r.hit) begin
        fail($sformatf("read %h in cycle %0d: hit %b, model %b", r.pc, r.cycle, hit, r.hit));
        return;
      end
      if (!r.hit || r.ambiguous) return;
      if (r.entry.cut) cut_hits++;
      for (int k = 0; k < Slots; k++) if (r.entry.slot[k].valid && r.entry.slot[k].tway_valid) way_slots++;
      if (way != 2'(r.way))
        fail($sformatf("read %h in cycle %0d: way %0d, model %0d", r.pc, r.cycle, way, r.way));
      for (int k = 0; k < Slots; k++) begin
        slot_t m = r.entry.slot[k];
        if (slot_valid[k] != m.valid) begin
          fail($sformatf("read %h slot %0d: valid %b, model %b", r.pc, k, slot_valid[k], m.valid));
          continue;
        end
        if (!m.valid) continue;
        if (4'(slot_off[OffW*k+:OffW]) != m.off || slot_cfi[3*k+:3] != m.cfi || slot_rvc[k] != m.rvc ||
            slot_target[VaW*k+:VaW] != m.target)
          fail($sformatf(
               "read %h slot %0d: parcel %0d kind %0d rvc %b target %h, model %0d %0d %b %h",
               r.pc, k, slot_off[OffW*k+:OffW], slot_cfi[3*k+:3], slot_rvc[k], slot_target[VaW*k+:VaW],
               m.off, m.cfi, m.rvc, m.target));
        if (tway_valid[k] != m.tway_valid || (m.tway_valid && tway[2*k+:2] != m.tway))
          fail($sformatf("read %h slot %0d: target way %b/%0d, model %b/%0d", r.pc, k,
                         tway_valid[k], tway[2*k+:2], m.tway_valid, m.tway));
      end
      if (cut != r.entry.cut)
        fail($sformatf("read %h: cut %b, model %b", r.pc, cut, r.entry.cut));
      if (ft_valid != r.entry.ft_valid || (ft_valid && ft_way != r.entry.ft_way))
        fail($sformatf("read %h: fall-through way %b/%0d, model %b/%0d", r.pc, ft_valid, ft_way,
                       r.entry.ft_valid, r.entry.ft_way));
    endfunction
  endclass

endpackage
