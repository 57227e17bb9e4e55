module hf_ram_1r1w_asap7 #(
    parameter DEPTH = 48,
    parameter WIDTH = 512,
    parameter ADDR_W = 6
) (
    input wire clk,
    input wire re,
    input wire [ADDR_W-1:0] raddr,
    output wire [WIDTH-1:0] rdata,
    input wire we,
    input wire [ADDR_W-1:0] waddr,
    input wire [WIDTH-1:0] wdata
);

  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;

  wire [COLS*MACRO_WIDTH-1:0] wdata_padded;
  wire [MACRO_ADDR_W-1:0] macro_raddr;
  wire [MACRO_ADDR_W-1:0] macro_waddr;
  wire [ROW_W-1:0] read_row;
  wire [ROW_W-1:0] write_row;
  reg [ROW_W-1:0] read_row_reg;
  wire [ROWS*COLS*MACRO_WIDTH-1:0] rdata_all;

  assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

  generate
    if (ROWS > 1) begin : g_rows
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_row
      assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
      assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
      assign read_row = 1'b0;
      assign write_row = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (re) begin
      read_row_reg <= read_row;
    end
  end

  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire read_enable = re && (read_row == row_index);
      wire write_enable = we && (write_row == row_index);
      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
        wire [MACRO_WIDTH-1:0] tile_rdata;
        assign rdata_all[(row_index*COLS+col_index)*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(read_enable),
              .raddr_in(macro_raddr),
              .rdata_out(tile_rdata),
              .wclk(clk),
              .wen_in(write_enable),
              .waddr_in(macro_waddr),
              .wdata_in(wdata_padded[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(read_enable),
              .raddr_in(macro_raddr),
              .rdata_out(tile_rdata),
              .wclk(clk),
              .wen_in(write_enable),
              .waddr_in(macro_waddr),
              .wdata_in(wdata_padded[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

  assign rdata = rdata_all[read_row_reg*COLS*MACRO_WIDTH+:WIDTH];

endmodule
