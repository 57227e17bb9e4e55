`include "hf_defs.vh"

module hf_tage_table #(
    parameter TAG_W = 8,
    parameter ENTRY_W = TAG_W + `HF_TAGE_CTR_W + `HF_TAGE_U_W,
    parameter ROW_BITS = 2 * ENTRY_W
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire [`HF_TAGE_ROW_W-1:0] init_addr,
    input wire rd_valid,
    input wire [`HF_TAGE_ROW_W-1:0] rd_idx,
    output wire [ROW_BITS-1:0] rd_row,
    input wire wr_valid,
    input wire [`HF_TAGE_ROW_W-1:0] wr_idx,
    input wire [ROW_BITS-1:0] wr_row,
    input wire decay_valid,
    input wire decay_low
);

  localparam IDX_W = `HF_TAGE_ROW_W;
  localparam ROWS = `HF_TAGE_ROWS;
  localparam [ENTRY_W-1:0] ENTRY_INIT = {{TAG_W{1'b0}}, 3'd3, 2'd0};
  localparam [ENTRY_W-1:0] ENTRY_U_HIGH = {{(TAG_W + 3) {1'b0}}, 2'b10};
  localparam [ENTRY_W-1:0] ENTRY_U_LOW = {{(TAG_W + 3) {1'b0}}, 2'b01};
  localparam [ROW_BITS-1:0] ROW_INIT = {ENTRY_INIT, ENTRY_INIT};
  localparam [ROW_BITS-1:0] ROW_U_HIGH = {ENTRY_U_HIGH, ENTRY_U_HIGH};
  localparam [ROW_BITS-1:0] ROW_U_LOW = {ENTRY_U_LOW, ENTRY_U_LOW};

  wire read_bypass;
  wire [ROW_BITS-1:0] read_data;
  wire row_written;
  wire [IDX_W-1:0] written_addr;
  wire [ROW_BITS-1:0] clear_mask = decay_low ? ROW_U_LOW : ROW_U_HIGH;

  hf_tage_bank #(
      .ADDR_W(IDX_W),
      .DATA_W(ROW_BITS)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .init_valid   (init_valid),
      .init_addr    (init_addr),
      .init_data    (ROW_INIT),
      .rd_valid     (rd_valid),
      .rd_addr      (rd_idx),
      .rd_bypass    (read_bypass),
      .rd_data      (read_data),
      .wr_valid     (wr_valid),
      .wr_addr      (wr_idx),
      .wr_data      (wr_row),
      .clear_valid  (decay_valid),
      .clear_mask   (clear_mask),
      .written_valid(row_written),
      .written_addr (written_addr)
  );

  // Stale u planes per row, set in every row by a decay and cleared when the row is
  // written to the array. The sweep writes every row, so the flags need no reset.
  wire decay_high = decay_valid && !decay_low && !flush;
  wire decay_plane_low = decay_valid && decay_low && !flush;

  // A decay sets the flags one cycle late, so that the set of every row is not on the update
  // path, and a read in that cycle takes the pending plane with the flags. A row written in
  // that cycle is then flagged too, which is harmless because it is the row of the update
  // that triggered the decay and already lost the plane in the write register.
  reg pending_high_reg;
  reg pending_low_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_high_reg <= 1'b0;
      pending_low_reg  <= 1'b0;
    end else begin
      pending_high_reg <= decay_high;
      pending_low_reg  <= decay_plane_low;
    end
  end

  reg [ROWS-1:0] high_reg;
  reg [ROWS-1:0] low_reg;
  reg [ROWS-1:0] high_next;
  reg [ROWS-1:0] low_next;

  always @* begin
    high_next = high_reg;
    low_next  = low_reg;
    if (row_written) begin
      high_next[written_addr] = 1'b0;
      low_next[written_addr]  = 1'b0;
    end
    if (pending_high_reg) begin
      high_next = {ROWS{1'b1}};
    end
    if (pending_low_reg) begin
      low_next = {ROWS{1'b1}};
    end
  end

  always @(posedge clk) begin
    high_reg <= high_next;
    low_reg  <= low_next;
  end

  // flags are sampled with the read so that a decay in the read cycle is not seen
  reg stale_high_f1_reg;
  reg stale_low_f1_reg;
  always @(posedge clk) begin
    if (rd_valid) begin
      stale_high_f1_reg <= high_reg[rd_idx] || pending_high_reg;
      stale_low_f1_reg  <= low_reg[rd_idx] || pending_low_reg;
    end
  end

  // the written row already carries every decay before its acceptance
  wire [ROW_BITS-1:0] read_mask = read_bypass ? {ROW_BITS{1'b0}} :
      ((stale_high_f1_reg ? ROW_U_HIGH : {ROW_BITS{1'b0}}) |
       (stale_low_f1_reg ? ROW_U_LOW : {ROW_BITS{1'b0}}));

  assign rd_row = read_data & ~read_mask;

endmodule
