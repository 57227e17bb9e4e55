module hf_tage_fwd #(
    parameter IDX_W  = 9,
    parameter DATA_W = 36,
    parameter DEPTH  = 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire push_valid,
    input wire [IDX_W-1:0] push_idx,
    input wire [DATA_W-1:0] push_data,
    input wire clear_valid,
    input wire [DATA_W-1:0] clear_mask,
    input wire [IDX_W-1:0] look_idx,
    output reg look_hit,
    output reg [DATA_W-1:0] look_data
);

  // recent row writes, newest at position 0
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH*IDX_W-1:0] idx_reg;
  reg [DEPTH*DATA_W-1:0] data_reg;

  // the newest write to the row wins, so the search runs oldest first
  always @* begin : search
    integer k;
    look_hit  = 1'b0;
    look_data = data_reg[DATA_W-1:0];
    for (k = DEPTH - 1; k >= 0; k = k - 1) begin
      if (valid_reg[k] && idx_reg[k*IDX_W+:IDX_W] == look_idx) begin
        look_hit  = 1'b1;
        look_data = data_reg[k*DATA_W+:DATA_W];
      end
    end
  end

  // push, then the plane clear of a decay
  reg [DEPTH*DATA_W-1:0] data_next;
  always @* begin : clear
    integer k;
    data_next = push_valid ? {data_reg[0+:(DEPTH-1)*DATA_W], push_data} : data_reg;
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (clear_valid) begin
        data_next[k*DATA_W+:DATA_W] = data_next[k*DATA_W+:DATA_W] & ~clear_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {DEPTH{1'b0}};
    end else if (push_valid) begin
      valid_reg <= {valid_reg[DEPTH-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      idx_reg <= {idx_reg[0+:(DEPTH-1)*IDX_W], push_idx};
    end
    // a clear alone loads only the bits of the plane
    if (push_valid) begin
      data_reg <= data_next;
    end else if (clear_valid) begin
      data_reg <= data_reg & ~{DEPTH{clear_mask}};
    end
  end

endmodule
