module hf_tage_bank #(
    parameter ADDR_W = 8,
    parameter DATA_W = 36,
    parameter DEPTH  = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire [ADDR_W-1:0] init_addr,
    input wire [DATA_W-1:0] init_data,
    input wire rd_valid,
    input wire [ADDR_W-1:0] rd_addr,
    output wire rd_fwd,
    output wire [DATA_W-1:0] rd_data,
    input wire wr_valid,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [DATA_W-1:0] wr_data,
    input wire clear_valid,
    input wire [DATA_W-1:0] clear_mask,
    output wire drain_valid,
    output wire [ADDR_W-1:0] drain_addr,
    output wire full
);

  localparam ROWS = 1 << ADDR_W;

  // write queue, oldest entry at position 0
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH*ADDR_W-1:0] addr_reg;
  reg [DEPTH*DATA_W-1:0] data_reg;

  reg fwd_reg;
  reg [DATA_W-1:0] fwd_data_reg;

  // a prediction read has the array, a queued write waits
  assign drain_valid = valid_reg[0] && !rd_valid && !init_valid;
  assign drain_addr = addr_reg[ADDR_W-1:0];
  assign full = valid_reg[DEPTH-1];

  wire ram_en = init_valid || rd_valid || drain_valid;
  wire ram_we = init_valid || drain_valid;
  wire [ADDR_W-1:0] ram_addr = init_valid ? init_addr : (rd_valid ? rd_addr : drain_addr);
  wire [DATA_W-1:0] ram_wdata = init_valid ? init_data : data_reg[DATA_W-1:0];
  wire [DATA_W-1:0] ram_rdata;

  hf_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (DATA_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // youngest queued write to the row being read
  reg fwd_hit;
  reg [DATA_W-1:0] fwd_data;
  integer k;
  always @* begin
    fwd_hit  = 1'b0;
    fwd_data = data_reg[DATA_W-1:0];
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (valid_reg[k] && addr_reg[k*ADDR_W+:ADDR_W] == rd_addr) begin
        fwd_hit  = 1'b1;
        fwd_data = data_reg[k*DATA_W+:DATA_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_reg <= 1'b0;
    end else if (rd_valid) begin
      fwd_reg <= fwd_hit;
    end
  end

  always @(posedge clk) begin
    if (rd_valid && fwd_hit) begin
      fwd_data_reg <= fwd_data;
    end
  end

  assign rd_fwd  = fwd_reg;
  assign rd_data = fwd_reg ? fwd_data_reg : ram_rdata;

  // queue update: pop, push, then the plane clear of a decay
  reg [DEPTH-1:0] valid_next;
  reg [DEPTH*ADDR_W-1:0] addr_next;
  reg [DEPTH*DATA_W-1:0] data_next;
  reg [DEPTH-1:0] push_at;
  reg [DEPTH-1:0] entry_move;
  reg [DEPTH-1:0] entry_clear;
  always @* begin
    valid_next = valid_reg;
    addr_next  = addr_reg;
    data_next  = data_reg;
    if (drain_valid) begin
      valid_next = valid_reg >> 1;
      addr_next  = addr_reg >> ADDR_W;
      data_next  = data_reg >> DATA_W;
    end
    push_at = wr_valid ? (~valid_next & {valid_next[DEPTH-2:0], 1'b1}) : {DEPTH{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (push_at[k]) begin
        addr_next[k*ADDR_W+:ADDR_W] = wr_addr;
        data_next[k*DATA_W+:DATA_W] = wr_data;
      end
      if (clear_valid) begin
        data_next[k*DATA_W+:DATA_W] = data_next[k*DATA_W+:DATA_W] & ~clear_mask;
      end
    end
    valid_next = valid_next | push_at;

    // An entry loads only when a queued write moves into it or a decay clears it. A clear in
    // place loads only the bits of the plane, so the decay does not enable the whole row.
    entry_move = push_at | (drain_valid ? valid_reg >> 1 : {DEPTH{1'b0}});
    entry_clear = clear_valid ? valid_next & ~entry_move : {DEPTH{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (entry_move[entry]) begin
        addr_reg[entry*ADDR_W+:ADDR_W] <= addr_next[entry*ADDR_W+:ADDR_W];
        data_reg[entry*DATA_W+:DATA_W] <= data_next[entry*DATA_W+:DATA_W];
      end else if (entry_clear[entry]) begin
        data_reg[entry*DATA_W+:DATA_W] <= data_reg[entry*DATA_W+:DATA_W] & ~clear_mask;
      end
    end
  end

endmodule
