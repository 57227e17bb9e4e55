`include "hf_defs.vh"

module hf_ubtb_mon (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire lk_valid,
    input wire [`HF_VA_W-1:0] lk_pc,
    input wire lk_hit,
    input wire [`HF_OFF_W-1:0] lk_end,
    input wire lk_taken,
    input wire [`HF_VA_W-1:0] lk_target,
    input wire [`HF_CFI_W-1:0] lk_cfi,
    input wire [1:0] lk_hcnt,
    input wire [1:0] lk_hbits,
    input wire lk_way_valid,
    input wire [1:0] lk_way,
    input wire lk_has_br,
    input wire lk_has_ind,
    input wire lk_has_ret,
    input wire wr_valid,
    input wire [`HF_VA_W-1:0] wr_pc,
    input wire [`HF_OFF_W-1:0] wr_end,
    input wire wr_taken,
    input wire [`HF_VA_W-1:0] wr_target,
    input wire [`HF_CFI_W-1:0] wr_cfi,
    input wire [1:0] wr_hcnt,
    input wire [1:0] wr_hbits,
    input wire wr_way_valid,
    input wire [1:0] wr_way,
    input wire wr_has_br,
    input wire wr_has_ind,
    input wire wr_has_ret,
    input wire wt_valid,
    input wire [`HF_VA_W-1:0] wt_pc,
    input wire [1:0] wt_way
);
  import hf_tlm_pkg::*;

  hf_ubtb_model model = new();

  task automatic report(string text);
    mon_errors++;
    $error("%m: %s", text);
  endtask

  task automatic check();
    int index = model.find(lk_pc);
    hf_ubtb_entry entry;
    mon_checks++;
    if (lk_hit !== (index >= 0)) begin
      report($sformatf("pc %h: hit %b, model %b", lk_pc, lk_hit, index >= 0));
      return;
    end
    if (index < 0) return;
    entry = model.entries[index];
    if (lk_end !== entry.block_end || lk_taken !== entry.taken || lk_target !== entry.target ||
        lk_cfi !== entry.cfi || lk_hcnt !== entry.hcnt || lk_hbits !== entry.hbits)
      report($sformatf(
             "pc %h: end %0d taken %b target %h kind %0d bits %0d/%b, model %0d %b %h %0d %0d/%b",
             lk_pc,
             lk_end,
             lk_taken,
             lk_target,
             lk_cfi,
             lk_hcnt,
             lk_hbits,
             entry.block_end,
             entry.taken,
             entry.target,
             entry.cfi,
             entry.hcnt,
             entry.hbits
             ));
    if (lk_has_br !== entry.has_br || lk_has_ind !== entry.has_ind || lk_has_ret !== entry.has_ret)
      report($sformatf(
             "pc %h: flags %b%b%b, model %b%b%b",
             lk_pc,
             lk_has_br,
             lk_has_ind,
             lk_has_ret,
             entry.has_br,
             entry.has_ind,
             entry.has_ret
             ));
    if (entry.way_known && (lk_way_valid !== entry.way_valid ||
                            (entry.way_valid && lk_way !== entry.way)))
      report(
          $sformatf(
          "pc %h: way %b/%0d, model %b/%0d", lk_pc, lk_way_valid, lk_way, entry.way_valid, entry.way
          ));
  endtask

  always @(posedge clk) begin
    int index;
    if (!rst_n) model.reset();
    else begin
      // lookups see writes of earlier cycles only
      if (lk_valid) check();
      if (wr_valid)
        model.write(wr_pc, wr_end, wr_taken, wr_target, wr_cfi, wr_hcnt, wr_hbits, wr_way_valid,
                    wr_way, wr_has_br, wr_has_ind, wr_has_ret);
      if (wt_valid) begin
        model.set_way(wt_pc, wt_way);
        // a write and a way update of one entry in one cycle leave the way open
        index = model.find(wt_pc);
        if (index >= 0) model.entries[index].way_known = !(wr_valid && wr_pc[24:1] == wt_pc[24:1]);
      end
      if (clear) model.reset();
    end
  end

endmodule
