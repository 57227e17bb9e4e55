`include "hf_defs.vh"

module hf_ittage_table #(
    parameter ENTRY_W = 59,
    parameter DEPTH   = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire [`HF_ITTAGE_ROW_W-2:0] init_addr,
    input wire rd_valid,
    input wire [`HF_ITTAGE_ROW_W-1:0] rd_idx,
    output wire [ENTRY_W-1:0] rd_entry,
    input wire wr_valid,
    input wire [`HF_ITTAGE_ROW_W-1:0] wr_idx,
    input wire [ENTRY_W-1:0] wr_entry,
    output wire full
);

  localparam IDX_W = `HF_ITTAGE_ROW_W;
  localparam BANK_W = IDX_W - 1;

  wire [1:0] bank_full;
  wire [2*ENTRY_W-1:0] bank_data;

  // banks by index bit 0
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      // no usefulness planes live in these rows, so drains need no tracking
      /* verilator lint_off PINCONNECTEMPTY */
      hf_tage_bank #(
          .ADDR_W(BANK_W),
          .DATA_W(ENTRY_W),
          .DEPTH (DEPTH)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (flush),
          .init_valid (init_valid),
          .init_addr  (init_addr),
          .init_data  ({ENTRY_W{1'b0}}),
          .rd_valid   (rd_valid && rd_idx[0] == b),
          .rd_addr    (rd_idx[IDX_W-1:1]),
          .rd_fwd     (),
          .rd_data    (bank_data[b*ENTRY_W+:ENTRY_W]),
          .wr_valid   (wr_valid && wr_idx[0] == b),
          .wr_addr    (wr_idx[IDX_W-1:1]),
          .wr_data    (wr_entry),
          .clear_valid(1'b0),
          .clear_mask ({ENTRY_W{1'b0}}),
          .drain_valid(),
          .drain_addr (),
          .full       (bank_full[b])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  assign full = |bank_full;

  reg bank_reg;
  always @(posedge clk) begin
    if (rd_valid) begin
      bank_reg <= rd_idx[0];
    end
  end

  assign rd_entry = bank_reg ? bank_data[ENTRY_W+:ENTRY_W] : bank_data[0+:ENTRY_W];

endmodule
