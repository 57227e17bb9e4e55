module fakeram7_256x256 (
    output reg [255:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [255:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [255:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram_256x128 (
    output reg [127:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [127:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [127:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram_256x64 (
    output reg [63:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [63:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [63:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_256x34 (
    output reg [33:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [33:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [33:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_256x32 (
    output reg [31:0] rd_out,
    input wire [7:0] addr_in,
    input wire we_in,
    input wire [31:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [31:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_2048x39 (
    output reg [38:0] rd_out,
    input wire [10:0] addr_in,
    input wire we_in,
    input wire [38:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [38:0] mem[0:2047];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeram7_64x256 (
    output reg [255:0] rd_out,
    input wire [5:0] addr_in,
    input wire we_in,
    input wire [255:0] wd_in,
    input wire clk,
    input wire ce_in
);

  reg [255:0] mem[0:63];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

module fakeregfile_64x64 (
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output reg [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  reg [63:0] mem[0:63];

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule

module fakeregfile_128x64 (
    input wire rclk,
    input wire ren_in,
    input wire [6:0] raddr_in,
    output reg [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  reg [63:0] mem[0:127];

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
