module hf_ram_sp_asap7 #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter ADDR_W = 10
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [ADDR_W-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  // macro shapes
  localparam SHAPE_256X256 = 0;
  localparam SHAPE_256X128 = 1;
  localparam SHAPE_256X64 = 2;
  localparam SHAPE_256X34 = 3;
  localparam SHAPE_256X32 = 4;
  localparam SHAPE_2048X39 = 5;
  localparam SHAPE_64X256 = 6;
  localparam SHAPE_512X8 = 7;

  localparam SHAPE = (DEPTH <= 64 && WIDTH > 128) ? SHAPE_64X256 :
                     (DEPTH > 256 && WIDTH <= 8) ? SHAPE_512X8 :
                     (DEPTH > 256 && WIDTH <= 39) ? SHAPE_2048X39 :
                     (WIDTH > 128) ? SHAPE_256X256 :
                     (WIDTH > 64) ? SHAPE_256X128 :
                     (WIDTH > 34) ? SHAPE_256X64 :
                     (WIDTH > 32) ? SHAPE_256X34 : SHAPE_256X32;
  localparam MACRO_DEPTH = (SHAPE == SHAPE_2048X39) ? 2048 : (SHAPE == SHAPE_512X8) ? 512 :
                           (SHAPE == SHAPE_64X256) ? 64 : 256;
  localparam MACRO_ADDR_W = (SHAPE == SHAPE_2048X39) ? 11 : (SHAPE == SHAPE_512X8) ? 9 :
                            (SHAPE == SHAPE_64X256) ? 6 : 8;
  localparam MACRO_WIDTH = (SHAPE == SHAPE_256X256 || SHAPE == SHAPE_64X256) ? 256 :
                           (SHAPE == SHAPE_256X128) ? 128 :
                           (SHAPE == SHAPE_256X64) ? 64 :
                           (SHAPE == SHAPE_2048X39) ? 39 :
                           (SHAPE == SHAPE_256X34) ? 34 :
                           (SHAPE == SHAPE_512X8) ? 8 : 32;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? ADDR_W - MACRO_ADDR_W : 1;

  wire [COLS*MACRO_WIDTH-1:0] wdata_padded;
  wire [MACRO_ADDR_W-1:0] macro_addr;
  wire [ROW_W-1:0] row;
  reg [ROW_W-1:0] row_reg;
  wire [ROWS*COLS*MACRO_WIDTH-1:0] rdata_all;

  assign wdata_padded = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

  generate
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_row
      assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      assign row = 1'b0;
    end
  endgenerate

  // row of the last read selects the output
  always @(posedge clk) begin
    if (en && !we) begin
      row_reg <= row;
    end
  end

  genvar row_index;
  genvar col_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire row_enable = en && (row == row_index);
      for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
        wire [MACRO_WIDTH-1:0] tile_wdata = wdata_padded[col_index*MACRO_WIDTH+:MACRO_WIDTH];
        wire [MACRO_WIDTH-1:0] tile_rdata;
        assign rdata_all[(row_index*COLS+col_index)*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        if (SHAPE == SHAPE_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out(tile_rdata),
              .addr_in(macro_addr),
              .we_in(we),
              .wd_in(tile_wdata),
              .clk(clk),
              .ce_in(row_enable)
          );
        end else if (SHAPE == SHAPE_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .rd_out(tile_rdata),
              .addr_in(macro_addr),
              .we_in(we),
              .wd_in(tile_wdata),
              .clk(clk),
              .ce_in(row_enable)
          );
        end else if (SHAPE == SHAPE_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .rd_out(tile_rdata),
              .addr_in(macro_addr),
              .we_in(we),
              .wd_in(tile_wdata),
              .clk(clk),
              .ce_in(row_enable)
          );
        end else if (SHAPE == SHAPE_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .rd_out(tile_rdata),
              .addr_in(macro_addr),
              .we_in(we),
              .wd_in(tile_wdata),
              .clk(clk),
              .ce_in(row_enable)
          );
        end else if (SHAPE == SHAPE_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .rd_out(tile_rdata),
              .addr_in(macro_addr),
              .we_in(we),
              .wd_in(tile_wdata),
              .clk(clk),
              .ce_in(row_enable)
          );
        end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .rd_out(tile_rdata),
              .addr_in(macro_addr),
              .we_in(we),
              .wd_in(tile_wdata),
              .clk(clk),
              .ce_in(row_enable)
          );
        end else if (SHAPE == SHAPE_512X8) begin : g_512x8
          fakeram_512x8 u_macro (
              .rd_out(tile_rdata),
              .addr_in(macro_addr),
              .we_in(we),
              .wd_in(tile_wdata),
              .clk(clk),
              .ce_in(row_enable)
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .rd_out(tile_rdata),
              .addr_in(macro_addr),
              .we_in(we),
              .wd_in(tile_wdata),
              .clk(clk),
              .ce_in(row_enable)
          );
        end
      end
    end
  endgenerate

  assign rdata = rdata_all[row_reg*COLS*MACRO_WIDTH+:WIDTH];

endmodule
