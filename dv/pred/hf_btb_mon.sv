`include "hf_defs.vh"

module hf_btb_mon (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire [9:0] sweep_idx,
    input wire req_valid,
    input wire [`HF_VA_W-1:0] req_pc,
    input wire resp_hit,
    input wire [1:0] resp_way,
    input wire [`HF_BTB_SLOTS-1:0] resp_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] resp_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] resp_slot_cfi,
    input wire [`HF_BTB_SLOTS-1:0] resp_slot_rvc,
    input wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] resp_slot_target,
    input wire [`HF_BTB_SLOTS-1:0] resp_slot_tway_valid,
    input wire [`HF_BTB_SLOTS*2-1:0] resp_slot_tway,
    input wire resp_ft_way_valid,
    input wire [1:0] resp_ft_way,
    input wire resp_cut,
    input wire [`HF_BTB_META_W-1:0] resp_meta,
    input wire upd_valid,
    input wire [`HF_VA_W-1:0] upd_pc,
    input wire [`HF_OFF_W-1:0] upd_end,
    input wire upd_taken,
    input wire [`HF_VA_W-1:0] upd_target,
    input wire [`HF_BTB_SLOTS-1:0] upd_pd_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] upd_pd_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] upd_pd_cfi,
    input wire [`HF_BTB_SLOTS-1:0] upd_pd_rvc,
    input wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] upd_pd_target,
    input wire upd_next_way_valid,
    input wire [1:0] upd_next_way,
    input wire [`HF_BTB_META_W-1:0] upd_meta
);
  import hf_tlm_pkg::*;

  hf_btb_model model = new();
  hf_btb_read in_flight[2];
  hf_btb_read awaiting[$];
  bit sweeping;

  task automatic report(string text);
    mon_errors++;
    $error("%m: %s", text);
  endtask

  task automatic check(hf_btb_read r);
    mon_checks++;
    if (resp_hit !== r.hit) begin
      report($sformatf("pc %h: hit %b, model %b", r.pc, resp_hit, r.hit));
      return;
    end
    // two ways holding one tag leave the choice open
    if (!r.hit || r.ambiguous) return;
    if (resp_way !== 2'(r.way))
      report($sformatf("pc %h: way %0d, model %0d", r.pc, resp_way, r.way));
    for (int k = 0; k < Slots; k++) begin
      hf_btb_slot slot = r.entry.slot[k];
      if (resp_slot_valid[k] !== slot.valid) begin
        report($sformatf(
               "pc %h slot %0d: valid %b, model %b", r.pc, k, resp_slot_valid[k], slot.valid));
        continue;
      end
      if (!slot.valid) continue;
      if (resp_slot_off[OffW*k+:OffW] !== OffW'(slot.off) || resp_slot_cfi[3*k+:3] !== slot.cfi ||
          resp_slot_rvc[k] !== slot.rvc)
        report($sformatf(
               "pc %h slot %0d: parcel %0d kind %0d rvc %b, model %0d %0d %b",
               r.pc,
               k,
               resp_slot_off[OffW*k+:OffW],
               resp_slot_cfi[3*k+:3],
               resp_slot_rvc[k],
               slot.off,
               slot.cfi,
               slot.rvc
               ));
      if (slot.target_known && resp_slot_target[VaW*k+:VaW] !== slot.target)
        report($sformatf(
               "pc %h slot %0d: target %h, model %h",
               r.pc,
               k,
               resp_slot_target[VaW*k+:VaW],
               slot.target
               ));
      if (slot.tway_known && (resp_slot_tway_valid[k] !== slot.tway_valid ||
                              (slot.tway_valid && resp_slot_tway[2*k+:2] !== slot.tway)))
        report($sformatf(
               "pc %h slot %0d: target way %b/%0d, model %b/%0d",
               r.pc,
               k,
               resp_slot_tway_valid[k],
               resp_slot_tway[2*k+:2],
               slot.tway_valid,
               slot.tway
               ));
    end
    if (resp_cut !== r.entry.cut)
      report($sformatf("pc %h: cut %b, model %b", r.pc, resp_cut, r.entry.cut));
    if (r.entry.ft_known && (resp_ft_way_valid !== r.entry.ft_way_valid ||
                             (r.entry.ft_way_valid && resp_ft_way !== r.entry.ft_way)))
      report($sformatf(
             "pc %h: fall-through way %b/%0d, model %b/%0d",
             r.pc,
             resp_ft_way_valid,
             resp_ft_way,
             r.entry.ft_way_valid,
             r.entry.ft_way
             ));
  endtask

  // predecoded transfers of the port inside the block, for comparison with the commit stream
  function automatic string port_transfers(int start, int block_end);
    string text = "";
    for (int k = 0; k < Slots; k++)
    if (upd_pd_valid[k] && upd_pd_off[OffW*k+:OffW] >= start && upd_pd_off[OffW*k+:OffW] <= block_end)
      text = {text, $sformatf(" %0d:%0d:%b", upd_pd_off[OffW*k+:OffW], upd_pd_cfi[3*k+:3],
                              upd_pd_rvc[k])};
    return text;
  endfunction

  function automatic string stream_transfers(hf_block_outcome o);
    string text = "";
    for (int k = 0; k < Slots; k++)
    if (o.pd_valid[k])
      text = {text, $sformatf(" %0d:%0d:%b", o.pd_off[OffW*k+:OffW], o.pd_cfi[3*k+:3], o.pd_rvc[k])};
    return text;
  endfunction

  task automatic train_from_commits();
    hf_btb_expect expect_block;
    hf_block_outcome o;
    hf_btb_entry entry;
    int match = -1;
    foreach (btb_expect[i])
    if (btb_expect[i].read.meta == upd_meta &&
        window_of(btb_expect[i].read.pc) == window_of(upd_pc)) begin
      match = i;
      break;
    end
    if (match < 0) begin
      train_error($sformatf("BTB update of pc %h with no committed block to train", upd_pc));
      return;
    end
    for (int i = 0; i < match; i++) begin
      expect_block = btb_expect.pop_front();
      if (expect_block.writes)
        train_error($sformatf("block %s (%s) changes its BTB entry but was not written",
                              ptr_str(expect_block.ptr), expect_block.block.str()));
    end
    expect_block = btb_expect.pop_front();
    o = expect_block.block;
    train_checks++;
    if (!o.known) begin
      model.update(expect_block.read, upd_pc, upd_end, upd_taken, upd_target, upd_pd_valid,
                   upd_pd_off, upd_pd_cfi, upd_pd_rvc, upd_pd_target, upd_next_way_valid,
                   upd_next_way);
      return;
    end
    if (upd_pc !== o.start || upd_end !== OffW'(o.block_end) || upd_taken !== o.taken ||
        (o.taken && upd_target !== o.target) ||
        port_transfers(o.start_parcel, o.block_end) != stream_transfers(o))
      train_error($sformatf(
                  "block %s: BTB update pc %h end %0d taken %b target %h transfers%s, commit stream %s transfers%s",
                  ptr_str(expect_block.ptr), upd_pc, upd_end, upd_taken, upd_target,
                  port_transfers(o.start_parcel, o.block_end), o.str(), stream_transfers(o)));
    entry = model.form(expect_block.read, o.start, 4'(o.block_end), o.taken, o.target, o.pd_valid,
                       o.pd_off, o.pd_cfi, o.pd_rvc, o.pd_target, upd_next_way_valid, upd_next_way);
    // every trained block reaches the port; the unit writes only a changed entry
    if (entry != null) model.write(expect_block.read, entry);
    else if (hf_btb_model::clears(expect_block.read, 4'(o.block_end), o.taken, o.pd_valid, o.pd_off,
                                  o.start_parcel))
      model.clear(expect_block.read);
  endtask

  always @(posedge clk) begin
    int match;
    hf_btb_read read;

    if (!rst_n) begin
      foreach (in_flight[i]) in_flight[i] = null;
      awaiting.delete();
      model.reset();
      sweeping <= 0;
    end else begin
      if (sweep_valid && !sweeping) begin
        model.reset();
        awaiting.delete();
      end
      sweeping <= sweep_valid;
      if (sweep_valid && (req_valid || upd_valid)) report("request or update during the sweep");

      // responses two cycles after the read
      if (in_flight[1] != null) begin
        check(in_flight[1]);
        in_flight[1].meta = resp_meta;
        btb_f2_read = in_flight[1];
        btb_f2_time = $realtime;
        awaiting.push_back(in_flight[1]);
        if (awaiting.size() > 4 * `HF_FTQ_DEPTH) void'(awaiting.pop_front());
      end
      in_flight[1] = in_flight[0];
      in_flight[0] = null;
      if (req_valid && !sweep_valid) in_flight[0] = model.predict(req_pc);

      // training, checked against the commit stream when there is one
      if (upd_valid && commit_stream_on) train_from_commits();
      else if (upd_valid) begin
        match = -1;
        foreach (awaiting[i])
        if (awaiting[i].meta == upd_meta && window_of(awaiting[i].pc) == window_of(upd_pc)) begin
          match = i;
          break;
        end
        if (match < 0)
          report($sformatf("update of pc %h with metadata never returned at F2", upd_pc));
        else begin
          read = awaiting[match];
          for (int i = 0; i <= match; i++) void'(awaiting.pop_front());
          model.update(read, upd_pc, upd_end, upd_taken, upd_target, upd_pd_valid, upd_pd_off,
                       upd_pd_cfi, upd_pd_rvc, upd_pd_target, upd_next_way_valid, upd_next_way);
        end
      end
    end
  end

endmodule
