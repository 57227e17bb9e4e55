module hf_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [ADDR_W-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  // arrays of 4,096 bits and more map onto ASAP7 macros in synthesis
`ifdef HF_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH >= 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef HF_ASAP7_MACROS
      hf_ram_sp_asap7 #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk(clk),
          .en(en),
          .we(we),
          .addr(addr),
          .wdata(wdata),
          .rdata(rdata)
      );
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Read data holds while the array is idle. A write cycle leaves it X because
      // the macro port also reads the row it writes, and that read is undefined.
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
            rdata_reg <= {WIDTH{1'bx}};
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
