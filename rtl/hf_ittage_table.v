`include "hf_defs.vh"

module hf_ittage_table #(
    parameter ENTRY_W = 59
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire [`HF_ITTAGE_ROW_W-1:0] init_addr,
    input wire rd_valid,
    input wire [`HF_ITTAGE_ROW_W-1:0] rd_idx,
    output wire [ENTRY_W-1:0] rd_entry,
    input wire wr_valid,
    input wire [`HF_ITTAGE_ROW_W-1:0] wr_idx,
    input wire [ENTRY_W-1:0] wr_entry
);

  // no usefulness planes live in these rows, so written rows need no tracking
  /* verilator lint_off PINCONNECTEMPTY */
  hf_tage_bank #(
      .ADDR_W(`HF_ITTAGE_ROW_W),
      .DATA_W(ENTRY_W)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .init_valid   (init_valid),
      .init_addr    (init_addr),
      .init_data    ({ENTRY_W{1'b0}}),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_idx),
      .rd_bypass    (),
      .rd_data      (rd_entry),
      .wr_valid     (wr_valid),
      .wr_addr      (wr_idx),
      .wr_data      (wr_entry),
      .clear_valid  (1'b0),
      .clear_mask   ({ENTRY_W{1'b0}}),
      .written_valid(),
      .written_addr ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
