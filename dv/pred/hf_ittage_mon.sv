`include "hf_defs.vh"

module hf_ittage_mon (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire [`HF_VA_W-1:0] req_pc,
    input wire [`HF_ITTAGE_TABLES*`HF_ITTAGE_FOLDS_W-1:0] req_folds,
    input wire [`HF_VA_W-1:0] resp_base,
    input wire resp_hit,
    input wire [`HF_VA_W-1:0] resp_target,
    input wire [`HF_ITTAGE_META_W-1:0] resp_meta,
    input wire upd_valid,
    input wire [`HF_VA_W-1:0] upd_target,
    input wire [`HF_ITTAGE_META_W-1:0] upd_meta
);
  import hf_tlm_pkg::*;

  hf_ittage_model model = new();
  bit have_request[2];
  hf_ittage_read snapshot_read[2];
  hf_ittage_read awaiting[$];

  task automatic report(string text);
    mon_errors++;
    $error("%m: %s", text);
  endtask

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      foreach (have_request[i]) have_request[i] = 0;
      awaiting.delete();
      model.reset();
    end else begin
      // the base target arrives with the result, so the read is formed at F2 from the state the
      // request saw; updates of the two cycles in between are excluded by replaying them
      if (have_request[1]) begin
        hf_ittage_read r;
        r = snapshot_read[1];
        // targets are parcel addresses, so bit 0 of the base is not kept
        r.base = {resp_base[VaW-1:1], 1'b0};
        r.target = r.hit ? r.rd_target[r.provider] : r.base;
        r.alt_target = r.alternate >= 0 ? r.rd_target[r.alternate] : r.base;
        mon_checks++;
        if (resp_hit !== r.hit || resp_target !== r.target)
          report($sformatf("pc %h: hit %b target %h, model %b %h", r.pc, resp_hit, resp_target, r.hit,
                           r.target));
        r.meta = 160'(resp_meta);
        ittage_f2_read = r;
        ittage_f2_time = $realtime;
        awaiting.push_back(r);
        if (awaiting.size() > 4 * FtqDepth) void'(awaiting.pop_front());
      end
      have_request[1] = have_request[0];
      snapshot_read[1] = snapshot_read[0];
      have_request[0] = req_valid;
      if (req_valid) snapshot_read[0] = model.predict(req_pc, 125'(req_folds), '0);

      if (upd_valid) train();
    end
  end

  task automatic train();
    int match = -1;
    int found = -1;
    hf_ittage_read r;
    foreach (awaiting[i])
    if (awaiting[i].meta == 160'(upd_meta)) begin
      match = i;
      break;
    end
    if (match < 0) begin
      report("ITTAGE update whose metadata was never returned at F2");
      return;
    end
    r = awaiting[match];
    for (int i = 0; i <= match; i++) void'(awaiting.pop_front());
    if (!commit_stream_on) begin
      void'(model.update(r, upd_target));
      return;
    end

    // two reads of one window with one history return equal metadata, so blocks match by it
    foreach (ittage_expect[i])
    if (ittage_expect[i].read.meta == 160'(upd_meta)) begin
      found = i;
      break;
    end
    if (found < 0) begin
      train_error($sformatf("ITTAGE update of %h with no committed indirect exit", r.pc));
      return;
    end
    for (int i = 0; i < found; i++)
      train_error($sformatf("block %s (%s) not trained by ITTAGE",
                            ptr_str(ittage_expect[0].ptr), ittage_expect.pop_front().block.str()));
    begin
      hf_ittage_expect e = ittage_expect.pop_front();
      train_checks++;
      if (!e.block.known) void'(model.update(e.read, upd_target));
      else begin
        if (upd_target !== e.block.target)
          train_error($sformatf("block %s: ITTAGE update target %h, commit stream %h",
                                ptr_str(e.ptr), upd_target, e.block.target));
        void'(model.update(e.read, e.block.target));
      end
    end
  endtask

endmodule
