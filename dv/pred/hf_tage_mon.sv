`include "hf_defs.vh"

module hf_tage_mon (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire [9:0] sweep_idx,
    input wire req_valid,
    input wire [`HF_VA_W-1:0] req_pc,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_ROW_W-1:0] req_fold_idx,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] req_fold_tag1,
    input wire [`HF_TAGE_TABLES*`HF_TAGE_TAG_MAX-1:0] req_fold_tag2,
    input wire [`HF_PHIST_W-1:0] req_phist,
    input wire [`HF_BTB_SLOTS-1:0] resp_taken,
    input wire [`HF_BTB_SLOTS-1:0] resp_provided,
    input wire [`HF_TAGE_META_W-1:0] resp_meta,
    input wire upd_valid,
    input wire [`HF_BTB_SLOTS-1:0] upd_mask,
    input wire [`HF_BTB_SLOTS-1:0] upd_taken,
    input wire [`HF_TAGE_META_W-1:0] upd_meta
);
  import hf_tlm_pkg::*;

  hf_tage_model model = new();
  hf_tage_read in_flight[2];
  hf_tage_read awaiting[$];
  bit sweeping;

  task automatic report(string text);
    mon_errors++;
    $error("%m: %s", text);
  endtask

  bit alloc_last;

  // the oldest committed block whose snapshot carries this metadata
  task automatic train_from_commits();
    hf_tage_expect expect_block;
    int match = -1;
    int allocations;
    bit decay;
    foreach (tage_expect[i])
    if (tage_expect[i].read.meta == upd_meta) begin
      match = i;
      break;
    end
    if (match < 0) begin
      if (upd_mask != 0)
        train_error($sformatf("TAGE update of slots %b with no committed block to train", upd_mask));
      return;
    end
    for (int i = 0; i < match; i++) begin
      expect_block = tage_expect.pop_front();
      untrained_blocks++;
      train_error($sformatf("block %s (%s) not trained, slots %b outcomes %b expected",
                            ptr_str(expect_block.ptr), expect_block.block.str(), expect_block.mask,
                            expect_block.outcome));
    end
    expect_block = tage_expect.pop_front();
    train_checks++;
    trained_blocks++;
    tage_upd_time = $realtime;
    tage_upd_mask = expect_block.block.known ? expect_block.mask : upd_mask;
    tage_upd_outcome = expect_block.block.known ? expect_block.outcome : upd_taken & upd_mask;
    for (int k = 0; k < Slots; k++) tage_upd_pred[k] = expect_block.read.taken[k];
    if (!expect_block.block.known) begin
      // the last block of a trace has no successor, so the port's outcome is taken
      void'(model.update(expect_block.read, upd_mask, upd_taken));
      return;
    end
    if (upd_mask !== expect_block.mask || (upd_taken & upd_mask) !== expect_block.outcome)
      train_error($sformatf("block %s (%s): slots %b outcomes %b, commit stream %b %b",
                            ptr_str(expect_block.ptr), expect_block.block.str(), upd_mask,
                            upd_taken & upd_mask, expect_block.mask, expect_block.outcome));
    allocations = model.allocations;
    decay = model.update(expect_block.read, expect_block.mask, expect_block.outcome);
    if (decay && model.allocations != allocations) tage_decays_with_alloc++;
    if (decay && alloc_last) tage_decays_after_alloc++;
    alloc_last = model.allocations != allocations;
    tage_decays = model.decays;
    tage_allocations = model.allocations;
    tage_alloc_failures = model.alloc_failures;
  endtask

  always @(posedge clk) begin
    hf_tage_read read;
    int match;

    if (!rst_n) begin
      foreach (in_flight[i]) in_flight[i] = null;
      awaiting.delete();
      model.reset();
      model.reset_plane();
      sweeping <= 0;
    end else begin
      // sweep
      if (sweep_valid && !sweeping) begin
        model.reset();
        awaiting.delete();
      end
      sweeping <= sweep_valid;
      if (sweep_valid && (req_valid || upd_valid)) report("request or update during the sweep");

      // responses two cycles after the read
      if (in_flight[1] != null) begin
        mon_checks++;
        if (resp_taken !== in_flight[1].taken || resp_provided !== in_flight[1].provided)
          report($sformatf(
                 "pc %h: taken %b provided %b, model taken %b provided %b",
                 in_flight[1].pc,
                 resp_taken,
                 resp_provided,
                 in_flight[1].taken,
                 in_flight[1].provided
                 ));
        if (resp_meta[0] !== 1'b1) report("response metadata bit 0 is not set");
        in_flight[1].meta = resp_meta;
        tage_f2_read = in_flight[1];
        tage_f2_time = $realtime;
        awaiting.push_back(in_flight[1]);
        // a pipeline never holds more than an ftq's worth of trainable reads
        if (awaiting.size() > 4 * `HF_FTQ_DEPTH) void'(awaiting.pop_front());
      end
      in_flight[1] = in_flight[0];
      in_flight[0] = null;

      // reads of this cycle see updates accepted before it
      if (req_valid && !sweep_valid)
        in_flight[0] = model.predict(req_pc, req_fold_idx, req_fold_tag1, req_fold_tag2, req_phist);

      if (!upd_valid) alloc_last = 0;

      // update, checked against the commit stream when there is one
      if (upd_valid && upd_meta[0] && commit_stream_on) train_from_commits();
      else if (upd_valid && upd_meta[0]) begin
        match = -1;
        foreach (awaiting[i])
        if (awaiting[i].meta == upd_meta) begin
          match = i;
          break;
        end
        if (match < 0) report("update whose metadata was never returned at F2");
        else begin
          read = awaiting[match];
          for (int i = 0; i <= match; i++) void'(awaiting.pop_front());
          void'(model.update(read, upd_mask, upd_taken));
        end
      end
    end
  end

endmodule
