module hf_ghist_fold #(
    parameter LEN   = 4,
    parameter WIDTH = 9
) (
    input wire [WIDTH-1:0] fold_in,
    input wire [1:0] cnt,
    input wire [1:0] bits,
    input wire [1:0] evict,
    output reg [WIDTH-1:0] fold_out
);

  localparam OUT_LAST = LEN % WIDTH;
  localparam OUT_FIRST = (LEN + 1) % WIDTH;

  wire [WIDTH-1:0] rotate_one = {fold_in[WIDTH-2:0], fold_in[WIDTH-1]};
  wire [WIDTH-1:0] rotate_two = {fold_in[WIDTH-3:0], fold_in[WIDTH-1:WIDTH-2]};

  // evict[0] leaves with the first inserted bit, evict[1] with the second
  wire [WIDTH-1:0] insert_one = {{(WIDTH - 1) {1'b0}}, bits[0]};
  wire [WIDTH-1:0] insert_two = {{(WIDTH - 2) {1'b0}}, bits[0], bits[1]};
  wire [WIDTH-1:0] remove_one = {{(WIDTH - 1) {1'b0}}, evict[0]} << OUT_LAST;
  wire [WIDTH-1:0] remove_two = ({{(WIDTH - 1) {1'b0}}, evict[0]} << OUT_FIRST) ^
      ({{(WIDTH - 1) {1'b0}}, evict[1]} << OUT_LAST);

  always @* begin
    case (cnt)
      2'd0: fold_out = fold_in;
      2'd1: fold_out = rotate_one ^ insert_one ^ remove_one;
      default: fold_out = rotate_two ^ insert_two ^ remove_two;
    endcase
  end

endmodule
