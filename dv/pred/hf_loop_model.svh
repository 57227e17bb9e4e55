  // ---------------------------------------------------------------
  // loop predictor

  localparam int LoopEntries = 32;
  localparam int LoopCountMax = 1023;

  class hf_loop_entry;
    bit valid;
    bit [15:0] tag;
    bit dir;
    int unsigned trip;
    int unsigned spec;
    int unsigned iter;
    int unsigned conf;
    int unsigned age;
    bit clean;
    bit last_valid;
    ptr_t last;

    function hf_loop_entry copy();
      hf_loop_entry other = new();
      other.valid = valid;
      other.tag = tag;
      other.dir = dir;
      other.trip = trip;
      other.spec = spec;
      other.iter = iter;
      other.conf = conf;
      other.age = age;
      other.clean = clean;
      other.last_valid = last_valid;
      other.last = last;
      return other;
    endfunction
  endclass

  class hf_loop_lookup;
    va_t pc;
    bit [3:0] offset[Slots];
    bit [15:0] tag[Slots];
    bit [Slots-1:0] hit;
    bit [Slots-1:0] used;
    bit [Slots-1:0] taken;
    int entry[Slots];
    bit [`HF_LOOP_META_W-1:0] meta;
  endclass

  class hf_loop_ckpt;
    bit valid;
    int entry;
    int unsigned spec;
    int pos;
  endclass

  class hf_loop_model;
    hf_loop_entry entries[LoopEntries];
    hf_loop_ckpt ckpt[FtqDepth][Slots];
    int unsigned pointer;
    // entries the update of the current cycle allocated or freed
    bit touched[LoopEntries];
    int unsigned allocations;
    int unsigned frees;
    int unsigned confident;

    // rule options for trace studies; the defaults are the specified loop predictor
    int unsigned conf_max = 3; // confirmations of the trip count before the entry is used
    bit never_used;            // entries are trained but never override

    function new();
      foreach (entries[i]) entries[i] = new();
      foreach (ckpt[i, k]) ckpt[i][k] = new();
      reset();
    endfunction

    function void reset();
      foreach (entries[i]) entries[i].valid = 0;
      foreach (ckpt[i, k]) ckpt[i][k].valid = 0;
      pointer = 0;
      foreach (touched[i]) touched[i] = 0;
    endfunction

    // the branch of a slot lies at its parcel in the block's window
    static function bit [15:0] tag_of(va_t start, bit [3:0] offset);
      va_t p = (window_of(start) << WinOffW) | (va_t'(offset[OffW-1:0]) << 1);
      return p[16:1] ^ p[32:17];
    endfunction

    function int find(bit [15:0] tag);
      foreach (entries[e]) if (entries[e].valid && entries[e].tag == tag) return e;
      return -1;
    endfunction

    function hf_loop_lookup lookup(va_t start, bit [OffW*Slots-1:0] offsets);
      hf_loop_lookup l = new();
      l.pc = start;
      l.hit = '0;
      l.used = '0;
      l.taken = '0;
      for (int k = 0; k < Slots; k++) begin
        l.offset[k] = 4'(offsets[OffW*k+:OffW]);
        l.tag[k] = tag_of(start, l.offset[k]);
        l.entry[k] = find(l.tag[k]);
        if (l.entry[k] < 0) continue;
        l.hit[k] = 1;
        l.used[k] = entries[l.entry[k]].conf == conf_max && entries[l.entry[k]].clean && !never_used;
        l.taken[k] = entries[l.entry[k]].spec == entries[l.entry[k]].trip ?
            !entries[l.entry[k]].dir : entries[l.entry[k]].dir;
      end
      return l;
    endfunction

    function void free(int e);
      entries[e].valid = 0;
      touched[e] = 1;
      frees++;
    endfunction

    static function int unsigned step_spec(int unsigned spec, bit same);
      if (!same) return 0;
      return spec == LoopCountMax ? spec : spec + 1;
    endfunction

    // final: TAGE-SC direction recorded at prediction
    function void update(hf_loop_lookup l, bit [Slots-1:0] mask, bit [Slots-1:0] outcome,
                         bit [Slots-1:0] final_dir);
      bit tried = 0;
      for (int k = 0; k < Slots; k++) begin
        int e = l.entry[k];
        bit y = outcome[k];
        bit hit;
        if (!mask[k]) continue;
        hit = l.hit[k] && e >= 0 && entries[e].valid && entries[e].tag == l.tag[k];
        if (hit) begin
          hf_loop_entry entry = entries[e];
          if (l.used[k] && l.taken[k] != y) begin
            free(e);
            continue;
          end
          if (l.used[k] && l.taken[k] == y && final_dir[k] != y && entry.age < 7) entry.age++;
          if (y == entry.dir) begin
            entry.iter++;
            if (entry.iter >= LoopCountMax) free(e);
          end else begin
            if (entry.iter == entry.trip) begin
              if (entry.conf < conf_max) entry.conf++;
              if (entry.conf == conf_max) confident++;
            end else begin
              entry.trip = entry.iter;
              entry.conf = 0;
            end
            entry.iter = 0;
          end
        end else if (final_dir[k] != y && !tried) begin
          hf_loop_entry victim = entries[pointer];
          tried = 1;
          // an entry that already holds the slot's tag leaves the attempt without effect
          if (find(l.tag[k]) >= 0) continue;
          if (!victim.valid || victim.age == 0) begin
            victim.valid = 1;
            victim.tag = l.tag[k];
            victim.dir = !y;
            victim.trip = 0;
            victim.spec = 0;
            victim.iter = 0;
            victim.conf = 0;
            victim.age = 7;
            victim.clean = 1;
            victim.last_valid = 0;
            touched[pointer] = 1;
            allocations++;
          end else victim.age--;
          pointer = (pointer + 1) % LoopEntries;
        end
      end
    endfunction

    // a block stepped after ptr, so discarded by a redirect of ptr
    static function bit younger(ptr_t last, ptr_t ptr);
      ptr_t distance = last - ptr;
      return distance != 0 && !distance[PtrW-1];
    endfunction

    function void repair(ptr_t ptr, bit clear, bit [1:0] count, bit [1:0] bits);
      if (clear) begin
        foreach (entries[e]) begin
          entries[e].spec  = entries[e].iter;
          entries[e].clean = 0;
        end
        return;
      end
      foreach (entries[e])
      if (entries[e].last_valid && younger(entries[e].last, ptr)) entries[e].clean = 0;
      for (int k = 0; k < Slots; k++) begin
        hf_loop_ckpt c = ckpt[ptr[PtrW-2:0]][k];
        if (!c.valid) continue;
        entries[c.entry].spec = c.spec;
        if (c.pos < count)
          entries[c.entry].spec = step_spec(c.spec, bits[c.pos] == entries[c.entry].dir);
        entries[c.entry].clean = 1;
        entries[c.entry].last_valid = 1;
        entries[c.entry].last = ptr;
      end
    endfunction

    // step of a kept F2 block; taken holds the TAGE-SC-L directions
    function void spec_step(hf_loop_lookup l, ptr_t ptr, bit [Slots-1:0] hist_mask,
                            bit [Slots-1:0] taken);
      hf_loop_ckpt c[Slots];
      int pos = 0;
      for (int k = 0; k < Slots; k++) begin
        c[k] = new();
        c[k].valid = 0;
        if (!hist_mask[k]) continue;
        if (l.hit[k]) begin
          c[k].valid = 1;
          c[k].entry = l.entry[k];
          c[k].spec = entries[l.entry[k]].spec;
          c[k].pos = pos;
        end
        pos++;
      end
      foreach (entries[e])
      if (entries[e].last_valid && entries[e].last[PtrW-2:0] == ptr[PtrW-2:0])
        entries[e].last_valid = 0;
      for (int k = 0; k < Slots; k++) begin
        hf_loop_entry entry;
        ckpt[ptr[PtrW-2:0]][k] = c[k];
        if (!c[k].valid || touched[c[k].entry]) continue;
        entry = entries[c[k].entry];
        entry.spec = step_spec(entry.spec, taken[k] == entry.dir);
        if (entry.spec == 0) entry.clean = 1;
        entry.last_valid = 1;
        entry.last = ptr;
      end
    endfunction

    function void end_cycle();
      foreach (touched[i]) touched[i] = 0;
    endfunction
  endclass
