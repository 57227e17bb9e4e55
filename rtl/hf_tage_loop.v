`include "hf_defs.vh"

module hf_tage_loop (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    // the tags fold start address bits 32 down to the window offset
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_VA_W-1:0] req_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] req_slot_off,
    input wire f1_valid,
    // as req_pc, for the block in F1
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_VA_W-1:0] f1_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`HF_BTB_SLOTS-1:0] resp_hit,
    output wire [`HF_BTB_SLOTS-1:0] resp_used,
    output wire [`HF_BTB_SLOTS-1:0] resp_taken,
    output wire [`HF_LOOP_META_W-1:0] resp_meta,
    output wire [(1<<`HF_OFF_W)-1:0] resp_off_used,
    output wire [(1<<`HF_OFF_W)-1:0] resp_off_taken,
    input wire spec_valid,
    input wire [`HF_FTQ_PTR_W-1:0] spec_ptr,
    input wire [`HF_BTB_SLOTS-1:0] spec_mask,
    input wire [`HF_BTB_SLOTS-1:0] spec_taken,
    input wire rep_valid,
    input wire rep_clear,
    input wire [`HF_FTQ_PTR_W-1:0] rep_ptr,
    input wire [1:0] rep_cnt,
    input wire [1:0] rep_bits,
    input wire upd_valid,
    input wire [`HF_BTB_SLOTS-1:0] upd_mask,
    input wire [`HF_BTB_SLOTS-1:0] upd_taken,
    input wire [`HF_BTB_SLOTS-1:0] upd_final,
    input wire [`HF_LOOP_META_W-1:0] upd_meta
);

  localparam ENTRIES = `HF_LOOP_ENTRIES;
  localparam ENTRY_W = 5;
  localparam TAG_W = `HF_LOOP_TAG_W;
  localparam CNT_W = `HF_LOOP_CNT_W;
  localparam CONF_W = 2;
  localparam AGE_W = 3;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam OFF_W = `HF_OFF_W;
  localparam CKPTS = `HF_FTQ_DEPTH;
  localparam CKPT_IDX_W = `HF_FTQ_IDX_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  `include "hf_ftq_ptr.vh"

  // metadata fields of each slot
  localparam META_SLOT_W = TAG_W + ENTRY_W + 3;
  localparam META_TAG = 0;
  localparam META_HIT = TAG_W;
  localparam META_ENTRY = TAG_W + 1;
  localparam META_PRED = TAG_W + ENTRY_W + 1;
  localparam META_USED = TAG_W + ENTRY_W + 2;

  function [CNT_W-1:0] count_step(input [CNT_W-1:0] count, input same_dir);
    begin
      if (!same_dir) begin
        count_step = {CNT_W{1'b0}};
      end else begin
        count_step = (count == CNT_MAX) ? count : count + 1'b1;
      end
    end
  endfunction

  // entries
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES*TAG_W-1:0] tag_reg;
  reg [ENTRIES-1:0] dir_reg;
  reg [ENTRIES*CNT_W-1:0] trip_reg;
  reg [ENTRIES*CNT_W-1:0] spec_reg;
  reg [ENTRIES*CNT_W-1:0] iter_reg;
  reg [ENTRIES*CONF_W-1:0] conf_reg;
  reg [ENTRIES*AGE_W-1:0] age_reg;
  reg [ENTRIES-1:0] clean_reg;
  // spec == trip, registered with the two counts
  reg [ENTRIES-1:0] at_trip_reg;
  reg [ENTRIES-1:0] last_valid_reg;
  reg [ENTRIES*PTR_W-1:0] last_ptr_reg;
  reg [ENTRY_W-1:0] victim_reg;

  // checkpoints by ftq index, one record per slot
  reg [CKPTS*SLOTS-1:0] ckpt_valid_reg;
  reg [ENTRY_W-1:0] ckpt_entry_reg[0:CKPTS*SLOTS-1];
  reg [CNT_W-1:0] ckpt_spec_reg[0:CKPTS*SLOTS-1];
  reg ckpt_pos_reg[0:CKPTS*SLOTS-1];

  // branch tags of the f2 block; the slot offset only reaches the low OFF_W tag bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`HF_VA_W-1:0] window_base = {req_pc[`HF_VA_W-1:`HF_WIN_OFF_W], {`HF_WIN_OFF_W{1'b0}}};
  wire [`HF_VA_W-1:0] f1_base = {f1_pc[`HF_VA_W-1:`HF_WIN_OFF_W], {`HF_WIN_OFF_W{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAG_W-1:0] window_tag = window_base[16:1] ^ window_base[32:17];
  wire [TAG_W-1:0] f1_tag = f1_base[16:1] ^ f1_base[32:17];
  wire [SLOTS*TAG_W-1:0] req_tag;
  wire [ENTRIES-1:0] near_hit;
  wire [ENTRIES*OFF_W-1:0] near_low;
  wire [SLOTS*ENTRIES-1:0] hit_vec;
  wire [ENTRIES-1:0] usable;
  wire [ENTRIES-1:0] loop_dir;
  wire [ENTRIES-1:0] alloc_here;

  // The tags are compared with the F1 block a cycle early. Only an allocation changes a
  // tag, at most one entry a cycle, so that entry alone is compared again at F2 from a
  // copy of its new tag. Valid bits are read at F2.
  reg [ENTRIES-1:0] near_reg;
  reg [ENTRIES*OFF_W-1:0] low_reg;
  reg [ENTRIES-1:0] fresh_reg;
  reg [TAG_W-1:0] fresh_tag_reg;
  wire [TAG_W-1:0] fresh_diff = fresh_tag_reg ^ window_tag;
  wire fresh_match = fresh_diff[TAG_W-1:OFF_W] == {(TAG_W - OFF_W) {1'b0}};
  wire fresh_near = req_valid && fresh_match;
  wire [OFF_W-1:0] fresh_low = fresh_diff[OFF_W-1:0];

  genvar e;
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_req_tag
      assign req_tag[TAG_W*s+:TAG_W] =
          window_tag ^ {{(TAG_W - OFF_W) {1'b0}}, req_slot_off[OFF_W*s+:OFF_W]};
    end

    for (e = 0; e < ENTRIES; e = e + 1) begin : g_lookup
      wire [TAG_W-1:0] f1_diff = tag_reg[TAG_W*e+:TAG_W] ^ f1_tag;

      always @(posedge clk) begin
        if (f1_valid) begin
          near_reg[e] <= f1_diff[TAG_W-1:OFF_W] == {(TAG_W - OFF_W) {1'b0}};
          low_reg[OFF_W*e+:OFF_W] <= f1_diff[OFF_W-1:0];
          fresh_reg[e] <= alloc_here[e];
        end
      end

      assign near_hit[e] = valid_reg[e] && (fresh_reg[e] ? fresh_near : req_valid && near_reg[e]);
      assign near_low[OFF_W*e+:OFF_W] = fresh_reg[e] ? fresh_low : low_reg[OFF_W*e+:OFF_W];
      assign usable[e] = &conf_reg[CONF_W*e+:CONF_W] && clean_reg[e];
      assign loop_dir[e] = dir_reg[e] ^ at_trip_reg[e];
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        assign hit_vec[ENTRIES*s+e] = near_hit[e] && near_low[OFF_W*e+:OFF_W] == req_slot_off[OFF_W*s+:OFF_W];
      end
    end
  endgenerate

  // Lookup results for every parcel offset of the window, from registers only but for the
  // entry allocated in the cycle before. The BTB slot offsets arrive late in the cycle and
  // only select among them. The request valid, a register of wide fanout, gates the results
  // per offset rather than every entry compare.
  localparam OFFS = 1 << OFF_W;
  wire [ENTRIES-1:0] kept_hit = near_reg & valid_reg & ~fresh_reg;
  wire [ENTRIES-1:0] fresh_valid = fresh_reg & valid_reg;
  wire fresh_used = |(fresh_valid & usable);
  wire fresh_taken = |(fresh_valid & loop_dir);
  wire [OFFS-1:0] off_hit;
  wire [OFFS-1:0] off_used;
  wire [OFFS-1:0] off_taken;
  reg [OFFS*ENTRY_W-1:0] off_entry;

  genvar o;
  generate
    for (o = 0; o < OFFS; o = o + 1) begin : g_offset
      wire [ENTRIES-1:0] kept_hits;
      wire fresh_hit = fresh_match && fresh_low == o;
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry_hit
        assign kept_hits[e] = kept_hit[e] && low_reg[OFF_W*e+:OFF_W] == o;
      end
      wire [ENTRIES-1:0] offset_hits = kept_hits | (fresh_valid & {ENTRIES{fresh_hit}});
      assign off_hit[o] = req_valid && (|kept_hits || (fresh_hit && |fresh_valid));
      assign off_used[o] = req_valid && (|(kept_hits & usable) || (fresh_hit && fresh_used));
      assign off_taken[o] = req_valid && (|(kept_hits & loop_dir) || (fresh_hit && fresh_taken));

      always @* begin : encode
        integer i;
        off_entry[ENTRY_W*o+:ENTRY_W] = {ENTRY_W{1'b0}};
        for (i = 0; i < ENTRIES; i = i + 1) begin
          if (offset_hits[i]) begin
            off_entry[ENTRY_W*o+:ENTRY_W] = off_entry[ENTRY_W*o+:ENTRY_W] | i[ENTRY_W-1:0];
          end
        end
        off_entry[ENTRY_W*o+:ENTRY_W] = off_entry[ENTRY_W*o+:ENTRY_W] & {ENTRY_W{req_valid}};
      end
    end
  endgenerate

  assign resp_off_used  = off_used;
  assign resp_off_taken = off_taken;

  // lookup result per slot
  wire [SLOTS*ENTRY_W-1:0] hit_entry;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_resp
      localparam LSB = META_SLOT_W * s;
      wire [OFF_W-1:0] offset = req_slot_off[OFF_W*s+:OFF_W];
      assign hit_entry[ENTRY_W*s+:ENTRY_W] = off_entry[ENTRY_W*offset+:ENTRY_W];
      assign resp_hit[s] = off_hit[offset];
      assign resp_used[s] = off_used[offset];
      assign resp_taken[s] = off_taken[offset];
      assign resp_meta[LSB+META_TAG+:TAG_W] = req_tag[TAG_W*s+:TAG_W];
      assign resp_meta[LSB+META_HIT] = resp_hit[s];
      assign resp_meta[LSB+META_ENTRY+:ENTRY_W] = hit_entry[ENTRY_W*s+:ENTRY_W];
      assign resp_meta[LSB+META_PRED] = resp_taken[s];
      assign resp_meta[LSB+META_USED] = resp_used[s];
    end
  endgenerate

  // recorded lookup of each trained slot
  wire [SLOTS*TAG_W-1:0] upd_tag;
  wire [SLOTS-1:0] upd_hit;
  wire [SLOTS*ENTRY_W-1:0] upd_entry;
  wire [SLOTS-1:0] upd_pred;
  wire [SLOTS-1:0] upd_used;
  wire [SLOTS-1:0] upd_active = {SLOTS{upd_valid}} & upd_mask;
  wire [SLOTS*ENTRIES-1:0] upd_match;
  wire [SLOTS*ENTRIES-1:0] upd_held;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_upd_meta
      localparam LSB = META_SLOT_W * s;
      assign upd_tag[TAG_W*s+:TAG_W] = upd_meta[LSB+META_TAG+:TAG_W];
      assign upd_hit[s] = upd_meta[LSB+META_HIT];
      assign upd_entry[ENTRY_W*s+:ENTRY_W] = upd_meta[LSB+META_ENTRY+:ENTRY_W];
      assign upd_pred[s] = upd_meta[LSB+META_PRED];
      assign upd_used[s] = upd_meta[LSB+META_USED];
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_held
        assign upd_held[ENTRIES*s+e] = valid_reg[e] && tag_reg[TAG_W*e+:TAG_W] == upd_tag[TAG_W*s+:TAG_W];
        assign upd_match[ENTRIES*s+e] = upd_active[s] && upd_hit[s] && upd_held[ENTRIES*s+e] &&
            upd_entry[ENTRY_W*s+:ENTRY_W] == e;
      end
    end
  endgenerate

  // Allocation is tried by the first slot that trains without a hit and whose TAGE-SC
  // direction was wrong. Slots have different tags, so a hit of a later slot can only be
  // lost to that allocation, which then excludes any other try.
  // The recorded hit and the held tags come from the metadata alone, so the late mask and
  // outcome join them only in the last gates.
  reg [SLOTS-1:0] recorded_hit;
  reg [SLOTS-1:0] alloc_try;
  reg [SLOTS-1:0] alloc;
  always @* begin : allocation
    integer k;
    integer i;
    reg tried;
    tried = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      recorded_hit[k] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (upd_entry[ENTRY_W*k+:ENTRY_W] == i[ENTRY_W-1:0]) begin
          recorded_hit[k] = upd_hit[k] && upd_held[ENTRIES*k+i];
        end
      end
      alloc_try[k] = upd_active[k] && !recorded_hit[k] && upd_final[k] != upd_taken[k] && !tried;
      alloc[k] = alloc_try[k] && !(|upd_held[ENTRIES*k+:ENTRIES]);
      tried = tried || alloc_try[k];
    end
  end

  wire alloc_any = |alloc;
  wire alloc_outcome = |(alloc & upd_taken);
  reg [TAG_W-1:0] alloc_tag;
  always @* begin : allocation_tag
    integer k;
    alloc_tag = {TAG_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      alloc_tag = alloc_tag | ({TAG_W{alloc[k]}} & upd_tag[TAG_W*k+:TAG_W]);
    end
  end

  always @(posedge clk) begin
    if (f1_valid) begin
      fresh_tag_reg <= alloc_tag;
    end
  end

  // repair records of the redirected block
  wire [CKPT_IDX_W-1:0] rep_idx = rep_ptr[CKPT_IDX_W-1:0];
  reg [SLOTS-1:0] rep_rec_valid;
  reg [SLOTS*ENTRY_W-1:0] rep_rec_entry;
  reg [SLOTS*CNT_W-1:0] rep_rec_spec;
  reg [SLOTS-1:0] rep_rec_step;
  reg [SLOTS-1:0] rep_rec_bit;
  always @* begin : repair_records
    integer k;
    reg pos;
    for (k = 0; k < SLOTS; k = k + 1) begin
      pos = ckpt_pos_reg[SLOTS*rep_idx+k];
      rep_rec_valid[k] = rep_valid && !rep_clear && ckpt_valid_reg[SLOTS*rep_idx+k];
      rep_rec_entry[ENTRY_W*k+:ENTRY_W] = ckpt_entry_reg[SLOTS*rep_idx+k];
      rep_rec_spec[CNT_W*k+:CNT_W] = ckpt_spec_reg[SLOTS*rep_idx+k];
      rep_rec_step[k] = {1'b0, pos} < rep_cnt;
      rep_rec_bit[k] = rep_bits[pos];
    end
  end

  wire [CKPT_IDX_W-1:0] spec_idx = spec_ptr[CKPT_IDX_W-1:0];
  wire [ENTRIES*CNT_W-1:0] spec_repaired;

  wire [ENTRIES-1:0] valid_next;
  wire [ENTRIES*TAG_W-1:0] tag_next;
  wire [ENTRIES-1:0] dir_next;
  wire [ENTRIES*CNT_W-1:0] trip_next;
  wire [ENTRIES*CNT_W-1:0] spec_next;
  wire [ENTRIES-1:0] at_trip_next;
  wire [ENTRIES*CNT_W-1:0] iter_next;
  wire [ENTRIES*CONF_W-1:0] conf_next;
  wire [ENTRIES*AGE_W-1:0] age_next;
  wire [ENTRIES-1:0] clean_next;
  wire [ENTRIES-1:0] last_valid_next;
  wire [ENTRIES*PTR_W-1:0] last_ptr_next;

  // Each entry applies training, repair and the f2 step to its own state. The selects
  // are decoded per entry, so no step reads a value that another entry has just written.
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire victim_here = victim_reg == e;
      wire attempt = alloc_any && victim_here;
      wire replaceable = !valid_reg[e] || age_reg[AGE_W*e+:AGE_W] == {AGE_W{1'b0}};

      reg [SLOTS-1:0] trained;
      reg attempt_first;
      reg train_first;
      reg valid_e;
      reg [TAG_W-1:0] tag_e;
      reg dir_e;
      reg [CNT_W-1:0] trip_e;
      reg [CNT_W-1:0] iter_e;
      reg [CONF_W-1:0] conf_e;
      reg [AGE_W-1:0] age_e;
      reg clean_e;
      reg last_valid_e;
      reg [PTR_W-1:0] last_ptr_e;
      reg rewritten;
      reg taken_here;
      reg outcome;
      reg direction_tage;
      reg was_used;
      reg was_pred;
      reg free_used;
      reg age_step;
      reg [CNT_W-1:0] iter_inc;
      reg iter_counted;
      reg iter_restart;
      reg [SLOTS-1:0] stepped;
      reg step_dir;

      always @* begin : entry_next
        integer k;
        integer j;

        // training by the slot whose recorded hit names this entry
        trained = {SLOTS{1'b0}};
        attempt_first = 1'b0;
        train_first = 1'b0;
        for (k = 0; k < SLOTS; k = k + 1) begin
          trained[k] = upd_match[ENTRIES*k+e];
          for (j = 0; j < k; j = j + 1) begin
            if (alloc[j] && attempt && replaceable) begin
              trained[k] = 1'b0;
            end
          end
        end

        // order of that training and an allocation attempt at this entry
        for (k = 0; k < SLOTS; k = k + 1) begin
          for (j = 0; j < k; j = j + 1) begin
            if (attempt && alloc[j] && trained[k]) begin
              attempt_first = 1'b1;
            end
            if (attempt && trained[j] && alloc[k]) begin
              train_first = 1'b1;
            end
          end
        end
        outcome = |(trained & upd_taken);
        direction_tage = |(trained & upd_final);
        was_used = |(trained & upd_used);
        was_pred = |(trained & upd_pred);

        valid_e = valid_reg[e];
        tag_e = tag_reg[TAG_W*e+:TAG_W];
        dir_e = dir_reg[e];
        trip_e = trip_reg[CNT_W*e+:CNT_W];
        iter_e = iter_reg[CNT_W*e+:CNT_W];
        conf_e = conf_reg[CONF_W*e+:CONF_W];
        age_e = age_reg[AGE_W*e+:AGE_W];
        clean_e = clean_reg[e];
        last_valid_e = last_valid_reg[e];
        last_ptr_e = last_ptr_reg[PTR_W*e+:PTR_W];
        rewritten = 1'b0;

        free_used = was_used && was_pred != outcome;
        age_step = was_used && !free_used && direction_tage != outcome;
        iter_inc = iter_e + 1'b1;
        iter_counted = |trained && !free_used && outcome == dir_e;
        iter_restart = |trained && !free_used && outcome != dir_e;
        if (|trained) begin
          if (free_used) begin
            valid_e   = 1'b0;
            rewritten = 1'b1;
          end else if (outcome == dir_e) begin
            iter_e = iter_inc;
            if (iter_inc == CNT_MAX) begin
              valid_e   = 1'b0;
              rewritten = 1'b1;
            end
          end else begin
            if (iter_e == trip_e) begin
              if (conf_e != CONF_MAX) begin
                conf_e = conf_e + 1'b1;
              end
            end else begin
              trip_e = iter_e;
              conf_e = {CONF_W{1'b0}};
            end
            iter_e = {CNT_W{1'b0}};
          end
        end

        // age, with an allocation attempt before or after the training of this entry
        if (attempt_first) begin
          age_e = age_e - 1'b1 + {{(AGE_W - 1) {1'b0}}, age_step};
        end else if (age_step && age_e != AGE_MAX) begin
          age_e = age_e + 1'b1;
        end
        taken_here = attempt && (train_first ? !valid_e || age_e == {AGE_W{1'b0}} : replaceable);
        if (attempt && !attempt_first && !taken_here) begin
          age_e = age_e - 1'b1;
        end

        // allocation into this entry
        if (taken_here) begin
          valid_e = 1'b1;
          tag_e = alloc_tag;
          dir_e = !alloc_outcome;
          trip_e = {CNT_W{1'b0}};
          iter_e = {CNT_W{1'b0}};
          conf_e = {CONF_W{1'b0}};
          age_e = AGE_MAX;
          clean_e = 1'b1;
          last_valid_e = 1'b0;
          rewritten = 1'b1;
        end

        // repair; counts stepped by discarded blocks cannot be restored, so those entries
        // are not used until a step starts their count again
        if (rep_valid && rep_clear) begin
          clean_e = 1'b0;
        end else if (rep_valid) begin
          if (last_valid_e && younger(last_ptr_e, rep_ptr)) begin
            clean_e = 1'b0;
          end
          for (k = 0; k < SLOTS; k = k + 1) begin
            if (rep_rec_valid[k] && rep_rec_entry[ENTRY_W*k+:ENTRY_W] == e) begin
              clean_e = 1'b1;
              last_valid_e = 1'b1;
              last_ptr_e = rep_ptr;
            end
          end
        end

        // speculative step of the f2 block
        if (spec_valid && last_ptr_e[CKPT_IDX_W-1:0] == spec_idx) begin
          last_valid_e = 1'b0;
        end
        for (k = 0; k < SLOTS; k = k + 1) begin
          stepped[k] = spec_valid && spec_mask[k] && hit_vec[ENTRIES*k+e];
        end
        step_dir = |(stepped & spec_taken);
        if (|stepped && !rewritten) begin
          last_valid_e = 1'b1;
          last_ptr_e = spec_ptr;
          if (step_dir != dir_reg[e]) begin
            clean_e = 1'b1;
          end
        end
      end

      // The speculative count after training, allocation, repair and step. Every count it
      // can take is formed from registers, and the training and allocation of this cycle,
      // which follow the update inputs late in the cycle, only select among them.
      reg rec_hit;
      reg rec_bit;
      reg [CNT_W-1:0] rec_up;
      reg [CNT_W-1:0] rec_zero;
      always @* begin : repair_counts
        integer k;
        rec_hit  = 1'b0;
        rec_bit  = 1'b0;
        rec_up   = {CNT_W{1'b0}};
        rec_zero = {CNT_W{1'b0}};
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (rep_rec_valid[k] && rep_rec_entry[ENTRY_W*k+:ENTRY_W] == e) begin
            rec_hit  = 1'b1;
            rec_bit  = rep_rec_bit[k];
            rec_up   = rep_rec_step[k] ? count_step(rep_rec_spec[CNT_W*k+:CNT_W], 1'b1) :
                rep_rec_spec[CNT_W*k+:CNT_W];
            rec_zero = rep_rec_step[k] ? {CNT_W{1'b0}} : rep_rec_spec[CNT_W*k+:CNT_W];
          end
        end
      end

      wire [CNT_W-1:0] spec_old = spec_reg[CNT_W*e+:CNT_W];
      wire [CNT_W-1:0] iter_old = iter_reg[CNT_W*e+:CNT_W];
      wire [CNT_W-1:0] iter_up = iter_old + 1'b1;
      wire rep_restart = rep_valid && rep_clear;

      // counts before the step; a restart takes the iteration count, a restored record the
      // checkpoint stepped by its recorded bit against the direction after allocation
      wire [CNT_W-1:0] iter_final = taken_here ? {CNT_W{1'b0}} : iter_counted ? iter_up :
          iter_restart ? {CNT_W{1'b0}} : iter_old;
      wire [CNT_W-1:0] rec_final = rec_bit == dir_e ? rec_up : rec_zero;
      wire [CNT_W-1:0] spec_before = rep_restart ? iter_final : rec_hit ? rec_final :
          taken_here ? {CNT_W{1'b0}} : spec_old;

      // the same counts stepped up; a stepped entry was not rewritten, so it kept its direction
      wire [CNT_W-1:0] rec_kept = rec_bit == dir_reg[e] ? rec_up : rec_zero;
      wire [CNT_W-1:0] spec_up = rep_restart ? (iter_counted ? count_step(iter_up, 1'b1) :
          iter_restart ? {{(CNT_W - 1) {1'b0}}, 1'b1} : count_step(iter_old, 1'b1)) :
          rec_hit ? count_step(rec_kept, 1'b1) : count_step(spec_old, 1'b1);

      wire step_live = |stepped && !rewritten;
      wire [CNT_W-1:0] spec_final = !step_live ? spec_before :
          step_dir == dir_reg[e] ? spec_up : {CNT_W{1'b0}};

      assign spec_repaired[CNT_W*e+:CNT_W] = spec_before;
      assign spec_next[CNT_W*e+:CNT_W] = spec_final;
      assign at_trip_next[e] = spec_final == trip_e;

      assign valid_next[e] = valid_e;
      assign tag_next[TAG_W*e+:TAG_W] = tag_e;
      assign dir_next[e] = dir_e;
      assign trip_next[CNT_W*e+:CNT_W] = trip_e;
      assign iter_next[CNT_W*e+:CNT_W] = iter_e;
      assign conf_next[CONF_W*e+:CONF_W] = conf_e;
      assign age_next[AGE_W*e+:AGE_W] = age_e;
      assign clean_next[e] = clean_e;
      assign last_valid_next[e] = last_valid_e;
      assign last_ptr_next[PTR_W*e+:PTR_W] = last_ptr_e;
      assign alloc_here[e] = taken_here;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      valid_reg <= {ENTRIES{1'b0}};
      last_valid_reg <= {ENTRIES{1'b0}};
      victim_reg <= {ENTRY_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      last_valid_reg <= last_valid_next;
      victim_reg <= victim_reg + {{(ENTRY_W - 1) {1'b0}}, alloc_any};
    end
  end

  always @(posedge clk) begin
    tag_reg <= tag_next;
    dir_reg <= dir_next;
    trip_reg <= trip_next;
    spec_reg <= spec_next;
    at_trip_reg <= at_trip_next;
    iter_reg <= iter_next;
    conf_reg <= conf_next;
    age_reg <= age_next;
    clean_reg <= clean_next;
    last_ptr_reg <= last_ptr_next;
  end

  // checkpoint records of the f2 block, with the counts after training and repair
  reg [SLOTS*CNT_W-1:0] rec_spec;
  always @* begin : records
    integer i;
    integer k;
    rec_spec = {(SLOTS * CNT_W) {1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        rec_spec[CNT_W*k+:CNT_W] = rec_spec[CNT_W*k+:CNT_W] |
            ({CNT_W{hit_vec[ENTRIES*k+i]}} & spec_repaired[CNT_W*i+:CNT_W]);
      end
    end
  end

  always @(posedge clk) begin : checkpoint_valid
    integer k;
    if (!rst_n || sweep_valid) begin
      ckpt_valid_reg <= {(CKPTS * SLOTS) {1'b0}};
    end else if (spec_valid) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        ckpt_valid_reg[SLOTS*spec_idx+k] <= spec_mask[k] && resp_hit[k];
      end
    end
  end

  always @(posedge clk) begin : checkpoint_write
    integer k;
    integer j;
    reg below;
    if (spec_valid) begin
      for (k = 0; k < SLOTS; k = k + 1) begin
        below = 1'b0;
        for (j = 0; j < k; j = j + 1) begin
          below = below || spec_mask[j];
        end
        ckpt_entry_reg[SLOTS*spec_idx+k] <= hit_entry[ENTRY_W*k+:ENTRY_W];
        ckpt_spec_reg[SLOTS*spec_idx+k]  <= rec_spec[CNT_W*k+:CNT_W];
        ckpt_pos_reg[SLOTS*spec_idx+k]   <= below;
      end
    end
  end

endmodule
