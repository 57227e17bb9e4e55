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
    input wire hold,
    input wire [`HF_BTB_SLOTS-1:0] resp_taken,
    input wire [`HF_BTB_SLOTS-1:0] resp_provided,
    input wire [`HF_TAGE_META_W-1:0] resp_meta,
    input wire upd_valid,
    input wire upd_ready,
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
      if (req_valid && hold) report("req_valid issued while hold is high");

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
        awaiting.push_back(in_flight[1]);
        // a pipeline never holds more than an ftq's worth of trainable reads
        if (awaiting.size() > 4 * `HF_FTQ_DEPTH) void'(awaiting.pop_front());
      end
      in_flight[1] = in_flight[0];
      in_flight[0] = null;

      // reads of this cycle see updates accepted before it
      if (req_valid && !sweep_valid)
        in_flight[0] = model.predict(req_pc, req_fold_idx, req_fold_tag1, req_fold_tag2, req_phist);

      // update
      if (upd_valid && upd_ready && upd_meta[0]) begin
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
