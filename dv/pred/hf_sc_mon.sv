`include "hf_defs.vh"

module hf_sc_mon (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire [`HF_VA_W-1:0] req_pc,
    input wire [(`HF_SC_TABLES-1)*`HF_TAGE_ROW_W-1:0] req_fold,
    input wire [`HF_BTB_SLOTS*2*9-1:0] resp_sum,
    input wire [`HF_BTB_SLOTS*2-1:0] resp_flip,
    input wire [`HF_SC_META_W-1:0] resp_meta,
    input wire upd_valid,
    input wire [`HF_BTB_SLOTS-1:0] upd_mask,
    input wire [`HF_BTB_SLOTS-1:0] upd_taken,
    input wire [`HF_BTB_SLOTS-1:0] upd_pred,
    input wire [`HF_SC_META_W-1:0] upd_meta
);
  import hf_tlm_pkg::*;

  hf_sc_model model = new();
  hf_sc_read in_flight[2];
  hf_sc_read awaiting[$];
  bit update_seen;
  bit [`HF_BTB_SLOTS-1:0] mask_seen;
  bit [`HF_BTB_SLOTS-1:0] taken_seen;
  bit [`HF_BTB_SLOTS-1:0] pred_seen;
  bit [`HF_SC_META_W-1:0] meta_seen;
  realtime edge_time;

  task automatic report(string text);
    mon_errors++;
    $error("%m: %s", text);
  endtask

  always @(posedge clk) begin
    edge_time = $realtime;
    update_seen = 0;
    if (!rst_n || sweep_valid) begin
      foreach (in_flight[i]) in_flight[i] = null;
      awaiting.delete();
      model.reset();
    end else begin
      // sums and reversals two cycles after the read
      if (in_flight[1] != null) begin
        hf_sc_read r;
        r = in_flight[1];
        mon_checks++;
        for (int k = 0; k < Slots; k++)
        for (int o = 0; o < 2; o++)
        if (int'(signed'(resp_sum[9*(2*k+o)+:9])) != r.sum[k][o] ||
            resp_flip[2*k+o] !== r.flip[o][k])
          report($sformatf("pc %h slot %0d outcome %0d: sum %0d flip %b, model %0d %b", r.pc, k, o,
                           signed'(resp_sum[9*(2*k+o)+:9]), resp_flip[2*k+o], r.sum[k][o],
                           r.flip[o][k]));
        r.meta = 128'(resp_meta);
        sc_f2_read = r;
        sc_f2_time = $realtime;
        awaiting.push_back(r);
        if (awaiting.size() > 4 * FtqDepth) void'(awaiting.pop_front());
      end
      in_flight[1] = in_flight[0];
      in_flight[0] = null;
      if (req_valid) in_flight[0] = model.predict(req_pc, req_fold);

      // the update waits for the TAGE monitor's view of the same edge
      update_seen = upd_valid;
      mask_seen = upd_mask;
      taken_seen = upd_taken;
      pred_seen = upd_pred;
      meta_seen = upd_meta;
    end
  end

  always @(negedge clk) begin
    if (update_seen) begin
      int match;
      match = -1;
      foreach (awaiting[i])
      if (awaiting[i].meta == 128'(meta_seen)) begin
        match = i;
        break;
      end
      if (match < 0) report("corrector update whose metadata was never returned at F2");
      else if (!commit_stream_on) begin
        hf_sc_read r;
        r = awaiting[match];
        for (int i = 0; i <= match; i++) void'(awaiting.pop_front());
        model.update(r, mask_seen, taken_seen, pred_seen);
      end else if (tage_upd_time != edge_time) begin
        report("corrector update in a cycle without a TAGE update");
      end else begin
        hf_sc_read r;
        r = awaiting[match];
        for (int i = 0; i <= match; i++) void'(awaiting.pop_front());
        if (mask_seen !== tage_upd_mask || (taken_seen & mask_seen) !== tage_upd_outcome ||
            (pred_seen & mask_seen) !== (tage_upd_pred & tage_upd_mask))
          train_error($sformatf("corrector update of %h: slots %b outcomes %b TAGE %b, expected %b %b %b",
                                r.pc, mask_seen, taken_seen & mask_seen, pred_seen & mask_seen,
                                tage_upd_mask, tage_upd_outcome, tage_upd_pred & tage_upd_mask));
        model.update(r, tage_upd_mask, tage_upd_outcome, tage_upd_pred);
      end
    end
  end

endmodule
