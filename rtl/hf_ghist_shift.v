module hf_ghist_shift #(
    parameter LEN   = 4,
    parameter IDX_W = 9,
    parameter TAG_W = 8,
    parameter WIDTH = IDX_W + 2 * TAG_W - 1
) (
    input wire [WIDTH-1:0] folds_in,
    input wire [1:0] cnt,
    input wire [1:0] bits,
    input wire [1:0] evict,
    output wire [WIDTH-1:0] folds_out
);

  hf_ghist_fold #(
      .LEN  (LEN),
      .WIDTH(IDX_W)
  ) u_index (
      .fold_in (folds_in[IDX_W-1:0]),
      .cnt     (cnt),
      .bits    (bits),
      .evict   (evict),
      .fold_out(folds_out[IDX_W-1:0])
  );

  hf_ghist_fold #(
      .LEN  (LEN),
      .WIDTH(TAG_W)
  ) u_tag1 (
      .fold_in (folds_in[IDX_W+:TAG_W]),
      .cnt     (cnt),
      .bits    (bits),
      .evict   (evict),
      .fold_out(folds_out[IDX_W+:TAG_W])
  );

  hf_ghist_fold #(
      .LEN  (LEN),
      .WIDTH(TAG_W - 1)
  ) u_tag2 (
      .fold_in (folds_in[IDX_W+TAG_W+:TAG_W-1]),
      .cnt     (cnt),
      .bits    (bits),
      .evict   (evict),
      .fold_out(folds_out[IDX_W+TAG_W+:TAG_W-1])
  );

endmodule
