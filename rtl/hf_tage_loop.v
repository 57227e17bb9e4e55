`include "hf_defs.vh"

module hf_tage_loop (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    // the tag folds window address bits 36:5
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_VA_W-1:0] req_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`HF_BTB_SLOTS-1:0] resp_hit,
    output wire [`HF_BTB_SLOTS-1:0] resp_used,
    output wire [`HF_BTB_SLOTS-1:0] resp_taken,
    output wire [`HF_LOOP_META_W-1:0] resp_meta,
    input wire spec_valid,
    // checkpoints are kept by index, without the wrap bit
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_FTQ_PTR_W-1:0] spec_ptr,
    input wire [`HF_BTB_SLOTS-1:0] spec_mask,
    input wire [`HF_BTB_SLOTS-1:0] spec_taken,
    input wire rep_valid,
    input wire rep_clear,
    input wire [`HF_FTQ_PTR_W-1:0] rep_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam CKPTS = `HF_FTQ_DEPTH;
  localparam CKPT_IDX_W = `HF_FTQ_IDX_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // metadata fields, per slot after the tag
  localparam META_TAG = 0;
  localparam META_SLOT = TAG_W;
  localparam META_SLOT_W = 8;
  localparam META_HIT = 0;
  localparam META_ENTRY = 1;
  localparam META_PRED = 6;
  localparam META_USED = 7;

  function [CNT_W-1:0] spec_step(input [CNT_W-1:0] count, input same_dir);
    begin
      if (!same_dir) begin
        spec_step = {CNT_W{1'b0}};
      end else begin
        spec_step = (count == CNT_MAX) ? count : count + 1'b1;
      end
    end
  endfunction

  // entries
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES*TAG_W-1:0] tag_reg;
  reg [ENTRIES-1:0] slot_reg;
  reg [ENTRIES-1:0] dir_reg;
  reg [ENTRIES*CNT_W-1:0] trip_reg;
  reg [ENTRIES*CNT_W-1:0] spec_reg;
  reg [ENTRIES*CNT_W-1:0] iter_reg;
  reg [ENTRIES*2-1:0] conf_reg;
  reg [ENTRIES*3-1:0] age_reg;
  reg [ENTRY_W-1:0] victim_reg;

  // checkpoints by ftq index
  reg [CKPTS-1:0] ckpt_valid_reg;
  reg [ENTRY_W-1:0] ckpt_entry_reg[0:CKPTS-1];
  reg [CNT_W-1:0] ckpt_spec_reg[0:CKPTS-1];
  reg ckpt_pos_reg[0:CKPTS-1];

  // lookup
  wire [TAG_W-1:0] req_tag = req_pc[20:5] ^ req_pc[36:21];
  reg [SLOTS-1:0] hit;
  reg [SLOTS*ENTRY_W-1:0] hit_entry;
  reg [SLOTS-1:0] hit_dir;
  reg [SLOTS-1:0] hit_conf;
  reg [SLOTS-1:0] hit_at_trip;
  always @* begin : lookup
    integer e;
    integer k;
    hit = {SLOTS{1'b0}};
    hit_entry = {(SLOTS * ENTRY_W) {1'b0}};
    hit_dir = {SLOTS{1'b0}};
    hit_conf = {SLOTS{1'b0}};
    hit_at_trip = {SLOTS{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (req_valid && valid_reg[e] && tag_reg[TAG_W*e+:TAG_W] == req_tag && slot_reg[e] == k[0]) begin
          hit[k] = 1'b1;
          hit_entry[ENTRY_W*k+:ENTRY_W] = hit_entry[ENTRY_W*k+:ENTRY_W] | e[ENTRY_W-1:0];
          hit_dir[k] = hit_dir[k] | dir_reg[e];
          hit_conf[k] = hit_conf[k] | (&conf_reg[2*e+:2]);
          hit_at_trip[k] = hit_at_trip[k] | (spec_reg[CNT_W*e+:CNT_W] == trip_reg[CNT_W*e+:CNT_W]);
        end
      end
    end
  end

  assign resp_hit   = hit;
  assign resp_used  = hit & hit_conf;
  assign resp_taken = hit_dir ^ hit_at_trip;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_meta
      assign resp_meta[META_SLOT+META_SLOT_W*s+META_HIT] = hit[s];
      assign resp_meta[META_SLOT+META_SLOT_W*s+META_ENTRY+:ENTRY_W] = hit_entry[ENTRY_W*s+:ENTRY_W];
      assign resp_meta[META_SLOT+META_SLOT_W*s+META_PRED] = resp_taken[s];
      assign resp_meta[META_SLOT+META_SLOT_W*s+META_USED] = resp_used[s];
    end
  endgenerate
  assign resp_meta[META_TAG+:TAG_W] = req_tag;

  // speculative step target of the F2 block
  wire step_first = spec_mask[0] && hit[0];
  wire step_any = step_first || (spec_mask[1] && hit[1]);
  wire step_slot = !step_first;
  wire step_pos = step_slot && spec_mask[0];
  wire [ENTRY_W-1:0] step_entry = hit_entry[ENTRY_W*step_slot+:ENTRY_W];
  wire step_taken = spec_taken[step_slot];
  wire [CKPT_IDX_W-1:0] spec_idx = spec_ptr[CKPT_IDX_W-1:0];

  // repair checkpoint
  wire [CKPT_IDX_W-1:0] rep_idx = rep_ptr[CKPT_IDX_W-1:0];
  wire rep_ckpt_valid = ckpt_valid_reg[rep_idx];
  wire [ENTRY_W-1:0] rep_entry = ckpt_entry_reg[rep_idx];
  wire [CNT_W-1:0] rep_spec = ckpt_spec_reg[rep_idx];
  wire rep_pos = ckpt_pos_reg[rep_idx];

  // training keys
  wire [TAG_W-1:0] upd_tag = upd_meta[META_TAG+:TAG_W];
  reg [SLOTS-1:0] key_held;
  always @* begin : keys
    integer e;
    integer k;
    key_held = {SLOTS{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (valid_reg[e] && tag_reg[TAG_W*e+:TAG_W] == upd_tag && slot_reg[e] == k[0]) begin
          key_held[k] = 1'b1;
        end
      end
    end
  end

  // training, then repair, then the speculative step
  reg [ENTRIES-1:0] valid_next;
  reg [ENTRIES*TAG_W-1:0] tag_next;
  reg [ENTRIES-1:0] slot_next;
  reg [ENTRIES-1:0] dir_next;
  reg [ENTRIES*CNT_W-1:0] trip_next;
  reg [ENTRIES*CNT_W-1:0] spec_next;
  reg [ENTRIES*CNT_W-1:0] iter_next;
  reg [ENTRIES*2-1:0] conf_next;
  reg [ENTRIES*3-1:0] age_next;
  reg [ENTRY_W-1:0] victim_next;
  reg [ENTRIES-1:0] rewritten;
  reg alloc_tried;
  reg [META_SLOT_W-1:0] slot_meta;
  reg [ENTRY_W-1:0] entry;
  reg [ENTRY_W-1:0] victim;
  reg outcome;
  reg entry_hit;
  reg [CNT_W-1:0] iter_inc;
  reg [CNT_W-1:0] step_spec;

  always @* begin : training
    integer k;
    valid_next = valid_reg;
    tag_next = tag_reg;
    slot_next = slot_reg;
    dir_next = dir_reg;
    trip_next = trip_reg;
    spec_next = spec_reg;
    iter_next = iter_reg;
    conf_next = conf_reg;
    age_next = age_reg;
    victim_next = victim_reg;
    rewritten = {ENTRIES{1'b0}};
    alloc_tried = 1'b0;
    victim = victim_reg;
    step_spec = {CNT_W{1'b0}};

    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_meta = upd_meta[META_SLOT+META_SLOT_W*k+:META_SLOT_W];
      entry = slot_meta[META_ENTRY+:ENTRY_W];
      outcome = upd_taken[k];
      entry_hit = slot_meta[META_HIT] && valid_next[entry] &&
          tag_next[TAG_W*entry+:TAG_W] == upd_tag && slot_next[entry] == k[0];
      iter_inc = iter_next[CNT_W*entry+:CNT_W] + 1'b1;
      if (upd_valid && upd_mask[k]) begin
        if (entry_hit) begin
          if (slot_meta[META_USED] && slot_meta[META_PRED] != outcome) begin
            valid_next[entry] = 1'b0;
            rewritten[entry]  = 1'b1;
          end else begin
            if (slot_meta[META_USED] && upd_final[k] != outcome &&
                age_next[3*entry+:3] != 3'd7) begin
              age_next[3*entry+:3] = age_next[3*entry+:3] + 3'd1;
            end
            if (outcome == dir_next[entry]) begin
              iter_next[CNT_W*entry+:CNT_W] = iter_inc;
              if (iter_inc == CNT_MAX) begin
                valid_next[entry] = 1'b0;
                rewritten[entry]  = 1'b1;
              end
            end else begin
              if (iter_next[CNT_W*entry+:CNT_W] == trip_next[CNT_W*entry+:CNT_W]) begin
                if (conf_next[2*entry+:2] != 2'd3) begin
                  conf_next[2*entry+:2] = conf_next[2*entry+:2] + 2'd1;
                end
              end else begin
                trip_next[CNT_W*entry+:CNT_W] = iter_next[CNT_W*entry+:CNT_W];
                conf_next[2*entry+:2] = 2'd0;
              end
              iter_next[CNT_W*entry+:CNT_W] = {CNT_W{1'b0}};
            end
          end
        end else if (upd_final[k] != outcome && !alloc_tried) begin
          alloc_tried = 1'b1;
          victim = victim_next;
          if (!key_held[k]) begin
            if (!valid_next[victim] || age_next[3*victim+:3] == 3'd0) begin
              valid_next[victim] = 1'b1;
              tag_next[TAG_W*victim+:TAG_W] = upd_tag;
              slot_next[victim] = k[0];
              dir_next[victim] = !outcome;
              trip_next[CNT_W*victim+:CNT_W] = {CNT_W{1'b0}};
              spec_next[CNT_W*victim+:CNT_W] = {CNT_W{1'b0}};
              iter_next[CNT_W*victim+:CNT_W] = {CNT_W{1'b0}};
              conf_next[2*victim+:2] = 2'd0;
              age_next[3*victim+:3] = 3'd7;
              rewritten[victim] = 1'b1;
            end else begin
              age_next[3*victim+:3] = age_next[3*victim+:3] - 3'd1;
            end
            victim_next = victim_next + 1'b1;
          end
        end
      end
    end

    if (rep_valid && rep_clear) begin
      spec_next = iter_next;
    end else if (rep_valid && rep_ckpt_valid) begin
      spec_next[CNT_W*rep_entry+:CNT_W] = rep_spec;
      if ({1'b0, rep_pos} < rep_cnt) begin
        spec_next[CNT_W*rep_entry+:CNT_W] =
            spec_step(rep_spec, rep_bits[rep_pos] == dir_next[rep_entry]);
      end
    end

    step_spec = spec_next[CNT_W*step_entry+:CNT_W];
    if (spec_valid && step_any && !rewritten[step_entry]) begin
      spec_next[CNT_W*step_entry+:CNT_W] = spec_step(step_spec, step_taken == dir_reg[step_entry]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {ENTRY_W{1'b0}};
    end else begin
      valid_reg  <= valid_next;
      victim_reg <= victim_next;
    end
  end

  always @(posedge clk) begin
    tag_reg  <= tag_next;
    slot_reg <= slot_next;
    dir_reg  <= dir_next;
    trip_reg <= trip_next;
    spec_reg <= spec_next;
    iter_reg <= iter_next;
    conf_reg <= conf_next;
    age_reg  <= age_next;
  end

  // checkpoint write at F2
  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      ckpt_valid_reg <= {CKPTS{1'b0}};
    end else if (spec_valid) begin
      ckpt_valid_reg[spec_idx] <= step_any;
    end
  end

  always @(posedge clk) begin
    if (spec_valid) begin
      ckpt_entry_reg[spec_idx] <= step_entry;
      ckpt_spec_reg[spec_idx]  <= step_spec;
      ckpt_pos_reg[spec_idx]   <= step_pos;
    end
  end

endmodule
