module hf_ram_1r1w #(
    parameter DEPTH = 48,
    parameter WIDTH = 64,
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

  // Arrays of 2,048 bits and more map onto ASAP7 macros in synthesis. The limit is
  // half that of hf_ram_sp because a flop array with a separate read and write port
  // costs about 5.6 cells a bit (17,178 cells for a 128 x 24 corrector table).
`ifdef HF_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH >= 2048);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef HF_ASAP7_MACROS
      hf_ram_1r1w_asap7 #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .ADDR_W(ADDR_W)
      ) u_tiles (
          .clk(clk),
          .re(re),
          .raddr(raddr),
          .rdata(rdata),
          .we(we),
          .waddr(waddr),
          .wdata(wdata)
      );
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // A read of the row written in the same cycle is undefined on the macros,
      // so the model returns X for it rather than the old or the new word.
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= (we && waddr == raddr) ? {WIDTH{1'bx}} : mem[raddr];
        end
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
