// stand-ins for the platform macros, which are black boxes in the PDK
module hf_fake_sp_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter ADDR_W = 8
) (
    output reg [WIDTH-1:0] rd_out,
    input wire [ADDR_W-1:0] addr_in,
    input wire we_in,
    input wire [WIDTH-1:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module hf_fake_rf_model #(
    parameter DEPTH = 64,
    parameter ADDR_W = 6
) (
    input wire rclk,
    input wire ren_in,
    input wire [ADDR_W-1:0] raddr_in,
    output reg [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [ADDR_W-1:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  reg [63:0] mem[0:DEPTH-1];

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && waddr_in == raddr_in) ? 64'bx : mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule

module fakeram7_256x256 (
    output wire [255:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [255:0] wd_in,
    input wire clk,
    input wire ce_in
);
  hf_fake_sp_model #(.DEPTH(256), .WIDTH(256), .ADDR_W(8)) u_model (.*);
endmodule

module fakeram_256x128 (
    output wire [127:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [127:0] wd_in,
    input wire clk,
    input wire ce_in
);
  hf_fake_sp_model #(.DEPTH(256), .WIDTH(128), .ADDR_W(8)) u_model (.*);
endmodule

module fakeram_256x64 (
    output wire [63:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [63:0] wd_in,
    input wire clk,
    input wire ce_in
);
  hf_fake_sp_model #(.DEPTH(256), .WIDTH(64), .ADDR_W(8)) u_model (.*);
endmodule

module fakeram7_256x34 (
    output wire [33:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [33:0] wd_in,
    input wire clk,
    input wire ce_in
);
  hf_fake_sp_model #(.DEPTH(256), .WIDTH(34), .ADDR_W(8)) u_model (.*);
endmodule

module fakeram7_256x32 (
    output wire [31:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [31:0] wd_in,
    input wire clk,
    input wire ce_in
);
  hf_fake_sp_model #(.DEPTH(256), .WIDTH(32), .ADDR_W(8)) u_model (.*);
endmodule

module fakeram7_2048x39 (
    output wire [38:0] rd_out,
    input wire [10:0] addr_in,
    input wire we_in,
    input wire [38:0] wd_in,
    input wire clk,
    input wire ce_in
);
  hf_fake_sp_model #(.DEPTH(2048), .WIDTH(39), .ADDR_W(11)) u_model (.*);
endmodule

module fakeram_512x8 (
    output wire [7:0] rd_out,
    input wire [8:0] addr_in,
    input wire we_in,
    input wire [7:0] wd_in,
    input wire clk,
    input wire ce_in
);
  hf_fake_sp_model #(.DEPTH(512), .WIDTH(8), .ADDR_W(9)) u_model (.*);
endmodule

module fakeram7_64x256 (
    output wire [255:0] rd_out,
    input wire [5:0] addr_in,
    input wire we_in,
    input wire [255:0] wd_in,
    input wire clk,
    input wire ce_in
);
  hf_fake_sp_model #(.DEPTH(64), .WIDTH(256), .ADDR_W(6)) u_model (.*);
endmodule

module fakeregfile_64x64 (
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output wire [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);
  hf_fake_rf_model #(.DEPTH(64), .ADDR_W(6)) u_model (.*);
endmodule

module fakeregfile_128x64 (
    input wire rclk,
    input wire ren_in,
    input wire [6:0] raddr_in,
    output wire [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);
  hf_fake_rf_model #(.DEPTH(128), .ADDR_W(7)) u_model (.*);
endmodule
