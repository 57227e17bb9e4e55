`include "hf_defs.vh"

module hf_tage_table #(
    parameter TAG_W = 8,
    parameter DEPTH = 4,
    parameter ENTRY_W = TAG_W + `HF_TAGE_CTR_W + `HF_TAGE_U_W,
    parameter ROW_BITS = 2 * ENTRY_W
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire [`HF_TAGE_ROW_W-2:0] init_addr,
    input wire rd_valid,
    input wire [`HF_TAGE_ROW_W-1:0] rd_idx,
    output wire [ROW_BITS-1:0] rd_row,
    input wire wr_valid,
    input wire [`HF_TAGE_ROW_W-1:0] wr_idx,
    input wire [ROW_BITS-1:0] wr_row,
    input wire decay_valid,
    input wire decay_low,
    output wire full
);

  localparam IDX_W = `HF_TAGE_ROW_W;
  localparam BANK_W = IDX_W - 1;
  localparam BANK_ROWS = `HF_TAGE_ROWS / 2;
  localparam [ENTRY_W-1:0] ENTRY_INIT = {{TAG_W{1'b0}}, 3'd3, 2'd0};
  localparam [ENTRY_W-1:0] ENTRY_U_HIGH = {{(TAG_W + 3) {1'b0}}, 2'b10};
  localparam [ENTRY_W-1:0] ENTRY_U_LOW = {{(TAG_W + 3) {1'b0}}, 2'b01};
  localparam [ROW_BITS-1:0] ROW_INIT = {ENTRY_INIT, ENTRY_INIT};
  localparam [ROW_BITS-1:0] ROW_U_HIGH = {ENTRY_U_HIGH, ENTRY_U_HIGH};
  localparam [ROW_BITS-1:0] ROW_U_LOW = {ENTRY_U_LOW, ENTRY_U_LOW};

  wire [1:0] bank_fwd;
  wire [2*ROW_BITS-1:0] bank_data;
  wire [1:0] bank_drain;
  wire [2*BANK_W-1:0] bank_drain_addr;
  wire [1:0] bank_full;
  wire [ROW_BITS-1:0] clear_mask = decay_low ? ROW_U_LOW : ROW_U_HIGH;

  // banks by row bit 0
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      hf_tage_bank #(
          .ADDR_W(BANK_W),
          .DATA_W(ROW_BITS),
          .DEPTH (DEPTH)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (flush),
          .init_valid (init_valid),
          .init_addr  (init_addr),
          .init_data  (ROW_INIT),
          .rd_valid   (rd_valid && rd_idx[0] == b),
          .rd_addr    (rd_idx[IDX_W-1:1]),
          .rd_fwd     (bank_fwd[b]),
          .rd_data    (bank_data[b*ROW_BITS+:ROW_BITS]),
          .wr_valid   (wr_valid && wr_idx[0] == b),
          .wr_addr    (wr_idx[IDX_W-1:1]),
          .wr_data    (wr_row),
          .clear_valid(decay_valid),
          .clear_mask (clear_mask),
          .drain_valid(bank_drain[b]),
          .drain_addr (bank_drain_addr[b*BANK_W+:BANK_W]),
          .full       (bank_full[b])
      );
    end
  endgenerate

  assign full = |bank_full;

  // Stale u planes per row, set in every row by a decay and cleared when the row is
  // written to the array. The sweep writes every row, so the flags need no reset.
  wire decay_high = decay_valid && !decay_low && !flush;
  wire decay_plane_low = decay_valid && decay_low && !flush;

  // A decay sets the flags one cycle late, so that the set of every row is not on the update
  // path, and a read in that cycle takes the pending plane with the flags. A row drained in
  // that cycle is then flagged too, which is harmless because the decay has already cleared
  // the plane in every queued row.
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
  wire [1:0] stale_high;
  wire [1:0] stale_low;
  wire read_bank = rd_idx[0];
  wire [BANK_W-1:0] read_row = rd_idx[IDX_W-1:1];

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_stale
      reg [BANK_ROWS-1:0] high_reg;
      reg [BANK_ROWS-1:0] low_reg;
      wire row_written = init_valid || bank_drain[b];
      wire [BANK_W-1:0] written_addr = init_valid ? init_addr : bank_drain_addr[b*BANK_W+:BANK_W];
      reg [BANK_ROWS-1:0] high_next;
      reg [BANK_ROWS-1:0] low_next;

      always @* begin
        high_next = high_reg;
        low_next  = low_reg;
        if (row_written) begin
          high_next[written_addr] = 1'b0;
          low_next[written_addr]  = 1'b0;
        end
        if (pending_high_reg) begin
          high_next = {BANK_ROWS{1'b1}};
        end
        if (pending_low_reg) begin
          low_next = {BANK_ROWS{1'b1}};
        end
      end

      always @(posedge clk) begin
        high_reg <= high_next;
        low_reg  <= low_next;
      end

      assign stale_high[b] = high_reg[read_row];
      assign stale_low[b]  = low_reg[read_row];
    end
  endgenerate

  // flags are sampled with the read so that a decay in the read cycle is not seen
  reg bank_reg;
  reg stale_high_f1_reg;
  reg stale_low_f1_reg;
  always @(posedge clk) begin
    if (rd_valid) begin
      bank_reg <= read_bank;
      stale_high_f1_reg <= stale_high[read_bank] || pending_high_reg;
      stale_low_f1_reg <= stale_low[read_bank] || pending_low_reg;
    end
  end

  // queued rows already carry every decay
  wire read_fwd = bank_reg ? bank_fwd[1] : bank_fwd[0];
  wire [ROW_BITS-1:0] read_data = bank_reg ? bank_data[ROW_BITS+:ROW_BITS] : bank_data[0+:ROW_BITS];
  wire [ROW_BITS-1:0] read_mask = read_fwd ? {ROW_BITS{1'b0}} :
      ((stale_high_f1_reg ? ROW_U_HIGH : {ROW_BITS{1'b0}}) |
       (stale_low_f1_reg ? ROW_U_LOW : {ROW_BITS{1'b0}}));

  assign rd_row = read_data & ~read_mask;

endmodule
