`include "hf_defs.vh"

module hf_loop_mon (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire [`HF_VA_W-1:0] req_pc,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] req_slot_off,
    input wire [`HF_BTB_SLOTS-1:0] resp_hit,
    input wire [`HF_BTB_SLOTS-1:0] resp_used,
    input wire [`HF_BTB_SLOTS-1:0] resp_taken,
    input wire [`HF_LOOP_META_W-1:0] resp_meta,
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
  import hf_tlm_pkg::*;

  hf_loop_model model = new();
  hf_loop_lookup awaiting[$];
  hf_loop_lookup lookup_now;
  realtime edge_time;
  bit clear_seen;
  bit spec_seen;
  ptr_t spec_ptr_seen;
  bit [Slots-1:0] spec_mask_seen;
  bit [Slots-1:0] spec_taken_seen;
  bit rep_seen;
  bit rep_clear_seen;
  ptr_t rep_ptr_seen;
  bit [1:0] rep_cnt_seen;
  bit [1:0] rep_bits_seen;
  bit upd_seen;
  bit [Slots-1:0] upd_mask_seen;
  bit [Slots-1:0] upd_taken_seen;
  bit [Slots-1:0] upd_final_seen;
  bit [`HF_LOOP_META_W-1:0] upd_meta_seen;

  // hit counts, and hits of a branch in the other slot than its previous hit
  int unsigned slot_hits[Slots];
  int unsigned cross_slot_hits;
  int last_slot_of_tag[bit [15:0]];

  task automatic report(string text);
    mon_errors++;
    $error("%m: %s", text);
  endtask

  // lookups see the state before the cycle; the cycle's update, repair and step follow on negedge
  always @(posedge clk) begin
    edge_time = $realtime;
    clear_seen = !rst_n || sweep_valid;
    lookup_now = null;
    if (!clear_seen) begin
      if (spec_valid && !req_valid) report("speculative step without a lookup");
      if (spec_valid && spec_mask == 2'b11 && req_slot_off[0+:OffW] == req_slot_off[OffW+:OffW])
        report($sformatf("pc %h: both history slots at offset %0d", req_pc, req_slot_off[0+:OffW]));
      if (req_valid) begin
        lookup_now = model.lookup(req_pc, req_slot_off);
        mon_checks++;
        if (resp_hit !== lookup_now.hit || (resp_used & resp_hit) !== (lookup_now.used & lookup_now.hit) ||
            (resp_taken & resp_hit) !== (lookup_now.taken & lookup_now.hit))
          report($sformatf("pc %h offsets %h: hit %b used %b taken %b, model %b %b %b", req_pc,
                           req_slot_off, resp_hit, resp_used, resp_taken, lookup_now.hit,
                           lookup_now.used, lookup_now.taken));
        lookup_now.meta = resp_meta;
        for (int k = 0; k < Slots; k++)
        if (lookup_now.hit[k]) begin
          slot_hits[k]++;
          if (last_slot_of_tag.exists(lookup_now.tag[k]) && last_slot_of_tag[lookup_now.tag[k]] != k)
            cross_slot_hits++;
          last_slot_of_tag[lookup_now.tag[k]] = k;
        end
        awaiting.push_back(lookup_now);
        if (awaiting.size() > 4 * FtqDepth) void'(awaiting.pop_front());
      end
    end
    spec_seen = spec_valid;
    spec_ptr_seen = spec_ptr;
    spec_mask_seen = spec_mask;
    spec_taken_seen = spec_taken;
    rep_seen = rep_valid;
    rep_clear_seen = rep_clear;
    rep_ptr_seen = rep_ptr;
    rep_cnt_seen = rep_cnt;
    rep_bits_seen = rep_bits;
    upd_seen = upd_valid;
    upd_mask_seen = upd_mask;
    upd_taken_seen = upd_taken;
    upd_final_seen = upd_final;
    upd_meta_seen = upd_meta;
  end

  always @(negedge clk) begin
    if (clear_seen) begin
      awaiting.delete();
      model.reset();
    end else begin
      if (spec_seen && lookup_now != null) check_final();
      if (upd_seen) train();
      if (rep_seen) model.repair(rep_ptr_seen, rep_clear_seen, rep_cnt_seen, rep_bits_seen);
      if (spec_seen && lookup_now != null)
        model.spec_step(lookup_now, spec_ptr_seen, spec_mask_seen, spec_taken_seen);
      model.end_cycle();
    end
  end

  // TAGE-SC-L direction of the kept F2 block, from the TAGE and corrector reads of the same edge
  task automatic check_final();
    bit [Slots-1:0] expected;
    va_t start;
    // the parcel fold of the block address undoes itself
    if (tage_f2_read != null) start = block_address(tage_f2_read.pc);
    if (tage_f2_time != edge_time || tage_f2_read == null || start != lookup_now.pc) begin
      report($sformatf("loop lookup of %h at %0t, last TAGE result of %h at %0t", lookup_now.pc,
                       edge_time, tage_f2_read == null ? '0 : tage_f2_read.pc, tage_f2_time));
      return;
    end
    if (sc_f2_time != edge_time || sc_f2_read == null ||
        window_of(sc_f2_read.pc) != window_of(tage_f2_read.pc)) begin
      report($sformatf("loop lookup of %h at %0t, last corrector result of %h at %0t",
                       lookup_now.pc, edge_time, sc_f2_read == null ? '0 : sc_f2_read.pc,
                       sc_f2_time));
      return;
    end
    for (int k = 0; k < Slots; k++) begin
      bit tage;
      tage = tage_f2_read.taken[k];
      if (lookup_now.hit[k] && lookup_now.used[k]) expected[k] = lookup_now.taken[k];
      else expected[k] = tage ^ sc_f2_read.flip[tage][k];
    end
    mon_checks++;
    if ((spec_taken_seen & spec_mask_seen) !== (expected & spec_mask_seen))
      report($sformatf("pc %h slots %b: TAGE-SC-L direction %b, model %b (TAGE %b, flips %b %b)",
                       lookup_now.pc, spec_mask_seen, spec_taken_seen & spec_mask_seen,
                       expected & spec_mask_seen, tage_f2_read.taken, sc_f2_read.flip[0],
                       sc_f2_read.flip[1]));
  endtask

  task automatic train();
    int match = -1;
    hf_loop_lookup l;
    bit [Slots-1:0] mask;
    bit [Slots-1:0] outcome;
    // the lookup of this cycle's own F2 is not a candidate
    for (int i = 0; i < awaiting.size(); i++)
    if (awaiting[i] != lookup_now && awaiting[i].meta == upd_meta_seen) begin
      match = i;
      break;
    end
    if (match < 0) begin
      report("loop update whose metadata was never returned at F2");
      return;
    end
    l = awaiting[match];
    for (int i = 0; i <= match; i++) void'(awaiting.pop_front());
    mask = upd_mask_seen;
    outcome = upd_taken_seen & upd_mask_seen;
    if (commit_stream_on) begin
      if (tage_upd_time != edge_time) begin
        report("loop update in a cycle without a TAGE update");
        return;
      end
      if (mask !== tage_upd_mask || outcome !== tage_upd_outcome)
        train_error($sformatf("loop update of %h: slots %b outcomes %b, commit stream %b %b", l.pc,
                              mask, outcome, tage_upd_mask, tage_upd_outcome));
      mask = tage_upd_mask;
      outcome = tage_upd_outcome;
    end
    model.update(l, mask, outcome, upd_final_seen);
  endtask

  final
    $display("LOOP MONITOR %m: hits slot 0 %0d, slot 1 %0d, in the other slot than before %0d",
             slot_hits[0], slot_hits[1], cross_slot_hits);

endmodule
