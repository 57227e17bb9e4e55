`include "hf_defs.vh"

module hf_tage_bim (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire [`HF_BIM_ROW_W-3:0] init_addr,
    input wire rd_valid,
    input wire [`HF_BIM_ROW_W-1:0] rd_idx,
    output wire [3:0] rd_row,
    input wire wr_valid,
    input wire [`HF_BIM_ROW_W-1:0] wr_idx,
    input wire [3:0] wr_row
);

  localparam IDX_W = `HF_BIM_ROW_W;
  localparam BANK_W = IDX_W - 2;
  localparam [3:0] ROW_INIT = 4'b0101;

  wire [15:0] bank_data;

  // four banks by row bits 1:0, so that the sweep covers 4,096 rows in 1,024 cycles
  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      // the bimodal has no usefulness planes, so written rows need no tracking
      /* verilator lint_off PINCONNECTEMPTY */
      hf_tage_bank #(
          .ADDR_W(BANK_W),
          .DATA_W(4)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .init_valid   (init_valid),
          .init_addr    (init_addr),
          .init_data    (ROW_INIT),
          .rd_valid     (rd_valid && rd_idx[1:0] == b),
          .rd_addr      (rd_idx[IDX_W-1:2]),
          .rd_bypass    (),
          .rd_data      (bank_data[4*b+:4]),
          .wr_valid     (wr_valid && wr_idx[1:0] == b),
          .wr_addr      (wr_idx[IDX_W-1:2]),
          .wr_data      (wr_row),
          .clear_valid  (1'b0),
          .clear_mask   (4'b0000),
          .written_valid(),
          .written_addr ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  reg [1:0] bank_reg;
  always @(posedge clk) begin
    if (rd_valid) begin
      bank_reg <= rd_idx[1:0];
    end
  end

  assign rd_row = bank_data[4*bank_reg+:4];

endmodule
