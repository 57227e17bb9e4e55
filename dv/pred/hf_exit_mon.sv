`include "hf_defs.vh"

module hf_exit_mon (
    input wire clk,
    input wire rst_n,
    input wire f2_valid,
    input wire [`HF_FTQ_PTR_W-1:0] f2_ptr,
    input wire [`HF_VA_W-1:0] f2_pc,
    input wire [`HF_OFF_W-1:0] f2_end,
    input wire f2_taken,
    input wire [`HF_VA_W-1:0] f2_target,
    input wire [`HF_CFI_W-1:0] f2_cfi,
    input wire [`HF_VA_W-1:0] ras_top,
    input wire ras_live
);
  import hf_tlm_pkg::*;

  hf_pred_build build = hf_pred_build::native();
  realtime edge_time;
  bit seen;
  ptr_t ptr_seen;
  va_t pc_seen;
  int end_seen;
  va_t target_seen;
  bit [2:0] cfi_seen;
  va_t top_seen;
  bit live_seen;

  // taken exits checked by kind, and taken exits without a BTB slot behind them
  int unsigned checked[8];
  int unsigned without_slot;

  task automatic report(string text);
    mon_errors++;
    $error("%m: %s", text);
  endtask

  // the BTB monitor publishes the read of the same F2 at this edge
  always @(posedge clk) begin
    edge_time = $realtime;
    seen = rst_n && f2_valid && f2_taken;
    ptr_seen = f2_ptr;
    pc_seen = f2_pc;
    end_seen = f2_end;
    target_seen = f2_target;
    cfi_seen = f2_cfi;
    top_seen = ras_top;
    live_seen = ras_live;
  end

  always @(negedge clk) begin
    if (seen) begin
      hf_btb_read r;
      int k;
      va_t expected;
      string source;
      r = btb_f2_time == edge_time ? btb_f2_read : null;
      if (r == null) report($sformatf("block %s: taken F2 of %h without a BTB read", ptr_str(ptr_seen),
                                      pc_seen));
      else if (r.pc != pc_seen)
        report($sformatf("block %s: F2 of %h, BTB read of %h", ptr_str(ptr_seen), pc_seen, r.pc));
      else if (!r.ambiguous) begin
        k = exit_slot(r, end_seen, cfi_seen);
        if (k < 0) without_slot++;
        else begin
          expected = exit_target(build, r.entry.slot[k], live_seen, top_seen, null);
          source = cfi_seen == `HF_CFI_RET && live_seen ? "stack top" : "BTB slot";
          mon_checks++;
          checked[cfi_seen]++;
          // the first exit of each kind is named, as runs that fail elsewhere end without the summary
          if (checked[cfi_seen] == 1)
            $display("EXIT MONITOR %m: first exit of kind %0d at %0t, block %s at %h to %h (%s)",
                     cfi_seen, $time, ptr_str(ptr_seen), pc_seen, target_seen, source);
          if (r.entry.slot[k].target_known && target_seen !== expected)
            report($sformatf("block %s at %h: exit kind %0d at parcel %0d targets %h, model %h (%s)",
                             ptr_str(ptr_seen), pc_seen, cfi_seen, end_seen, target_seen, expected,
                             source));
        end
      end
    end
  end

  final
    $display("EXIT MONITOR %m: taken exits checked BR %0d JAL %0d CALL %0d JALR %0d ICALL %0d RET %0d, without a slot %0d",
             checked[`HF_CFI_BR], checked[`HF_CFI_JAL], checked[`HF_CFI_CALL], checked[`HF_CFI_JALR],
             checked[`HF_CFI_ICALL], checked[`HF_CFI_RET], without_slot);

endmodule
