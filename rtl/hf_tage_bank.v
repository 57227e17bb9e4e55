module hf_tage_bank #(
    parameter ADDR_W = 8,
    parameter DATA_W = 36
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire [ADDR_W-1:0] init_addr,
    input wire [DATA_W-1:0] init_data,
    input wire rd_valid,
    input wire [ADDR_W-1:0] rd_addr,
    output wire rd_bypass,
    output wire [DATA_W-1:0] rd_data,
    input wire wr_valid,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [DATA_W-1:0] wr_data,
    input wire clear_valid,
    input wire [DATA_W-1:0] clear_mask,
    output wire written_valid,
    output wire [ADDR_W-1:0] written_addr
);

  localparam ROWS = 1 << ADDR_W;

  // An accepted row waits one cycle in the write register, so that a read in its own cycle
  // finds the old row. A decay of that cycle clears its plane here, after the row's own write.
  reg write_valid_reg;
  reg [ADDR_W-1:0] write_addr_reg;
  reg [DATA_W-1:0] write_data_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= wr_valid;
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      write_addr_reg <= wr_addr;
      write_data_reg <= clear_valid ? wr_data & ~clear_mask : wr_data;
    end
  end

  // The sweep has the write port. Its multiplexer also keeps the write pins one gate away
  // from the write register, which the macros' hold time at the fast corner needs.
  wire ram_we = init_valid || write_valid_reg;
  wire [ADDR_W-1:0] ram_waddr = init_valid ? init_addr : write_addr_reg;
  wire [DATA_W-1:0] ram_wdata = init_valid ? init_data : write_data_reg;
  wire [DATA_W-1:0] ram_rdata;

  // The read address passes a gate of the bank, so that the flow buffers the net to the macro
  // pins here. An address taken straight from an input, as the bimodal row is, would drive the
  // pins of every bank from that input.
  wire [ADDR_W-1:0] ram_raddr = rd_addr & {ADDR_W{rd_valid}};

  hf_ram_1r1w #(
      .DEPTH (ROWS),
      .WIDTH (DATA_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .re   (rd_valid),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  assign written_valid = ram_we;
  assign written_addr  = ram_waddr;

  // a read of the row being written takes the written row
  wire same_row = ram_we && ram_waddr == rd_addr;
  reg bypass_reg;
  reg [DATA_W-1:0] bypass_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_reg <= 1'b0;
    end else if (rd_valid) begin
      bypass_reg <= same_row;
    end
  end

  always @(posedge clk) begin
    if (rd_valid && same_row) begin
      bypass_data_reg <= ram_wdata;
    end
  end

  assign rd_bypass = bypass_reg;
  assign rd_data   = bypass_reg ? bypass_data_reg : ram_rdata;

endmodule
