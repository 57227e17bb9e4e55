`include "hf_defs.vh"

module hf_train_mon (
    input wire clk,
    input wire rst_n,
    input wire f2_valid,
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input wire init_busy
);
  import hf_tlm_pkg::*;

  hf_pred_snapshot snapshot[FtqDepth];
  bit f2_seen;
  ptr_t f2_ptr_seen;
  bit busy_seen;
  realtime edge_time;

  // the table monitors publish their F2 reads at the same edge, so the pairing waits for negedge
  always @(posedge clk) begin
    edge_time = $realtime;
    f2_seen = rst_n && f2_valid;
    f2_ptr_seen = f2_ptr;
    busy_seen = !rst_n || init_busy;
  end

  function automatic void expect_training(hf_commit_block block);
    hf_pred_snapshot snap = snapshot[block.ptr[PtrW-2:0]];
    hf_block_outcome o;
    if (snap == null || snap.ptr != block.ptr) begin
      train_error($sformatf("commit of block %s that had no F2", ptr_str(block.ptr)));
      return;
    end
    if (snap.btb == null) return;
    o = block_outcome(block, snap.btb.pc);
    foreach (block.insns[i])
    if (window_of(block.insns[i].pc) != window_of(snap.btb.pc) ||
        (i == 0 && parcel_of(block.insns[i].pc) < parcel_of(snap.btb.pc)))
      train_error($sformatf("block %s predicted at %h holds committed pc %h", ptr_str(block.ptr),
                            snap.btb.pc, block.insns[i].pc));

    // the last block of a trace has no successor, so its indirect exit trains as the port says
    if (snap.ittage != null && (o.taken || !o.known) &&
        (o.exit_cfi == `HF_CFI_JALR || o.exit_cfi == `HF_CFI_ICALL)) begin
      hf_ittage_expect i = new();
      i.ptr = block.ptr;
      i.read = snap.ittage;
      i.block = o;
      ittage_expect.push_back(i);
    end

    if (snap.tage != null) begin
      hf_tage_expect t = new();
      t.ptr = block.ptr;
      t.read = snap.tage;
      t.block = o;
      tage_training(snap.btb, o, t.mask, t.outcome);
      if (t.mask != 0) tage_expect.push_back(t);
    end

    begin
      hf_btb_expect b = new();
      b.ptr = block.ptr;
      b.read = snap.btb;
      b.block = o;
      b.writes = 0;
      if (o.known) begin
        b.writes = hf_btb_model::form(snap.btb, o.start, 4'(o.block_end), o.taken, o.target, o.pd_valid,
                                o.pd_off, o.pd_cfi, o.pd_rvc, o.pd_target, 0, 0, 0) != null ||
            hf_btb_model::clears(snap.btb, 4'(o.block_end), o.taken, o.pd_valid, o.pd_off,
                                 o.start_parcel);
      end
      btb_expect.push_back(b);
      if (btb_expect.size() > 4 * FtqDepth) void'(btb_expect.pop_front());
    end
    snapshot[block.ptr[PtrW-2:0]] = null;
  endfunction

  always @(negedge clk) begin
    if (busy_seen) begin
      foreach (snapshot[i]) snapshot[i] = null;
      tage_expect.delete();
      btb_expect.delete();
      ittage_expect.delete();
      commit_stream.delete();
    end else begin
      if (f2_seen) begin
        hf_pred_snapshot snap;
        snap = new();
        snap.ptr  = f2_ptr_seen;
        snap.btb  = btb_f2_time == edge_time ? btb_f2_read : null;
        snap.tage = tage_f2_time == edge_time ? tage_f2_read : null;
        snap.ittage = ittage_f2_time == edge_time ? ittage_f2_read : null;
        if (snap.btb == null) f2_without_btb++;
        if (snap.tage != null && snap.btb != null && snap.tage.pc != block_address(snap.btb.pc))
          train_error($sformatf("block %s: BTB read of %h and TAGE read of %h answered at one F2",
                                ptr_str(snap.ptr), snap.btb.pc, snap.tage.pc));
        snapshot[f2_ptr_seen[PtrW-2:0]] = snap;
      end
      while (commit_stream.size() > 0) expect_training(commit_stream.pop_front());
    end
  end

endmodule
