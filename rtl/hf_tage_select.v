module hf_tage_select #(
    parameter TABLES = 8
) (
    input wire [TABLES-1:0] hit,
    input wire [TABLES-1:0] ctr_taken,
    input wire [TABLES-1:0] entry_new,
    input wire bim_pred,
    output wire prov_hit,
    output wire [2:0] prov_table,
    output wire prov_pred,
    output wire prov_new,
    output wire alt_hit,
    output wire [2:0] alt_table,
    output wire alt_pred
);

  // The longest and second longest hits are found as one-hot vectors and read
  // through AND-OR selects, so that the depth after the tag compares grows with
  // the log of the table count rather than with a chain of multiplexers.
  wire [TABLES-1:0] above_one;
  wire [TABLES-1:0] above_two;
  wire [TABLES-1:0] prov_sel;
  wire [TABLES-1:0] alt_sel;

  genvar t;
  genvar b;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_rank
      if (t == TABLES - 1) begin : g_top
        assign above_one[t] = 1'b0;
        assign above_two[t] = 1'b0;
      end else begin : g_below
        assign above_one[t] = |hit[TABLES-1:t+1];
        assign above_two[t] = above_two[t+1] || (above_one[t+1] && hit[t+1]);
      end
    end
  endgenerate

  assign prov_sel = hit & ~above_one;
  assign alt_sel  = hit & above_one & ~above_two;

  // table numbers
  generate
    for (b = 0; b < 3; b = b + 1) begin : g_encode
      wire [TABLES-1:0] with_bit;
      for (t = 0; t < TABLES; t = t + 1) begin : g_table_bit
        localparam [2:0] NUM = t;
        assign with_bit[t] = NUM[b];
      end
      assign prov_table[b] = |(prov_sel & with_bit);
      assign alt_table[b]  = |(alt_sel & with_bit);
    end
  endgenerate

  assign prov_hit  = |hit;
  assign alt_hit   = |alt_sel;
  assign prov_pred = prov_hit ? |(prov_sel & ctr_taken) : bim_pred;
  assign alt_pred  = alt_hit ? |(alt_sel & ctr_taken) : bim_pred;
  assign prov_new  = |(prov_sel & entry_new);

endmodule
