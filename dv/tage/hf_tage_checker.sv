`include "hf_defs.vh"

module hf_tage_checker #(
    parameter TABLES = 4,
    parameter SLOTS = 2,
    parameter IDX_W = 9,
    parameter QUEUE_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire hold,
    input wire upd_valid,
    input wire upd_ready,
    input wire [`HF_BTB_SLOTS-1:0] upd_mask,
    input wire [`HF_BTB_SLOTS-1:0] upd_taken,
    input wire [`HF_TAGE_META_W-1:0] upd_meta,
    input wire [`HF_TAGE_META_W-1:0] resp_meta,
    input wire f2_valid_reg,
    input wire [7:0] fail_count_reg,
    input wire decay,
    input wire init_tables,
    input wire [TABLES*IDX_W-1:0] f0_idx,
    input wire [TABLES-1:0] upd_write,
    input wire [TABLES*IDX_W-1:0] upd_idx,
    input wire [SLOTS-1:0] upd_active,
    input wire [TABLES*SLOTS-1:0] upd_alloc_table,
    input wire [TABLES-1:0] table_full
);

  // port rules
  a_no_req_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !req_valid);
  a_no_upd_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !upd_valid);
  a_no_req_on_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !req_valid);
  a_upd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid && !upd_ready |=> upd_valid && $stable(
      upd_mask
  ) && $stable(
      upd_taken
  ) && $stable(
      upd_meta
  ));

  // response timing
  a_resp_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 (f2_valid_reg == $past(req_valid, 2)));
  a_meta_read_bit :
  assert property (@(posedge clk) disable iff (!rst_n) resp_meta[0] == f2_valid_reg);

  // failure counter
  a_fail_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) fail_count_reg != 8'd255);
  a_decay_from_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) decay |-> fail_count_reg >= 8'd253);
  a_ready_is_not_hold :
  assert property (@(posedge clk) disable iff (!rst_n) upd_ready == !hold);

  // shadow of the row write queues, one allocation bit per entry
  wire [TABLES-1:0] push_alloc;
  wire [2*TABLES-1:0] held_alloc;
  wire [2*TABLES-1:0] drain_alloc;

  genvar t;
  genvar b;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_table
      assign push_alloc[t] = upd_write[t] && |(upd_active & upd_alloc_table[SLOTS*t+:SLOTS]);
      wire [1:0] bank_full;

      for (b = 0; b < 2; b = b + 1) begin : g_bank
        reg [QUEUE_DEPTH-1:0] valid_reg;
        reg [QUEUE_DEPTH-1:0] alloc_reg;
        reg [QUEUE_DEPTH-1:0] valid_next;
        reg [QUEUE_DEPTH-1:0] alloc_next;
        reg [QUEUE_DEPTH-1:0] push_at;
        wire read = req_valid && f0_idx[IDX_W*t] == b;
        wire drain = valid_reg[0] && !read && !init_tables;
        wire push = upd_write[t] && upd_idx[IDX_W*t] == b;

        always @* begin
          valid_next = drain ? valid_reg >> 1 : valid_reg;
          alloc_next = drain ? alloc_reg >> 1 : alloc_reg;
          push_at = push ? (~valid_next & {valid_next[QUEUE_DEPTH-2:0], 1'b1}) : '0;
          valid_next = valid_next | push_at;
          alloc_next = (alloc_next & ~push_at) | (push_alloc[t] ? push_at : '0);
        end

        always @(posedge clk) begin
          if (!rst_n || sweep_valid) begin
            valid_reg <= '0;
            alloc_reg <= '0;
          end else begin
            valid_reg <= valid_next;
            alloc_reg <= alloc_next;
          end
        end

        assign bank_full[b] = valid_reg[QUEUE_DEPTH-1];
        assign held_alloc[2*t+b] = |(valid_reg & alloc_reg & ~{{(QUEUE_DEPTH - 1) {1'b0}}, drain});
        assign drain_alloc[2*t+b] = drain && alloc_reg[0];

        c_decay_alloc_queued :
        cover property (@(posedge clk) disable iff (!rst_n) decay && held_alloc[2*t+b]);
        c_decay_alloc_drain :
        cover property (@(posedge clk) disable iff (!rst_n) decay && drain_alloc[2*t+b]);
      end

      // the shadow follows the queue, seen through its full flag
      a_shadow_full :
      assert property (@(posedge clk) disable iff (!rst_n) table_full[t] == |bank_full);

      c_decay_alloc_push :
      cover property (@(posedge clk) disable iff (!rst_n) decay && push_alloc[t]);
    end
  endgenerate

  // decays beside an allocated row, counted for the log
  integer decay_alloc_push;
  integer decay_alloc_queued;
  integer decay_alloc_drain;
  initial begin
    decay_alloc_push = 0;
    decay_alloc_queued = 0;
    decay_alloc_drain = 0;
  end

  // A failing top-level run stops before its final blocks, so every decay prints the totals.
  always @(posedge clk) begin
    if (rst_n && decay) begin
      decay_alloc_push = decay_alloc_push + (|push_alloc);
      decay_alloc_queued = decay_alloc_queued + (|held_alloc);
      decay_alloc_drain = decay_alloc_drain + (|drain_alloc);
      $display("COVER tage decay beside an allocated row: %0d in the push cycle, %0d while queued, %0d in the drain cycle",
               decay_alloc_push, decay_alloc_queued, decay_alloc_drain);
    end
  end

  final begin
    $display("COVER tage decay beside an allocated row: %0d in the push cycle, %0d while queued, %0d in the drain cycle",
             decay_alloc_push, decay_alloc_queued, decay_alloc_drain);
  end

endmodule

module hf_tage_bank_checker #(
    parameter ADDR_W = 8,
    parameter DATA_W = 36,
    parameter DEPTH  = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire rd_valid,
    input wire wr_valid,
    input wire drain_valid,
    input wire full,
    input wire [DEPTH-1:0] valid_reg,
    input wire [DEPTH*DATA_W-1:0] data_reg,
    input wire clear_valid,
    input wire [DATA_W-1:0] clear_mask
);

  // queue invariants
  a_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_reg & (valid_reg + 1'b1)) == '0);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wr_valid |-> !full || drain_valid);
  a_drain_yields :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> !rd_valid && !init_valid);
  a_init_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> flush);
  a_read_not_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> !rd_valid);

  // a decay clears the plane in every queued row, including one pushed in its cycle
  genvar k;
  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_entry
      a_queued_row_cleared :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
          clear_valid |=> !valid_reg[k] || (data_reg[k*DATA_W+:DATA_W] & $past(clear_mask)) == '0);
    end
  endgenerate

  // coverage of a full queue
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

endmodule

module hf_tage_table_checker #(
    parameter BANK_W = 8,
    parameter BANK_ROWS = 256
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire decay_valid,
    input wire decay_low,
    input wire [1:0] bank_drain,
    input wire [2*BANK_W-1:0] bank_drain_addr,
    input wire [2*BANK_ROWS-1:0] stale_high_rows,
    input wire [2*BANK_ROWS-1:0] stale_low_rows,
    input wire pending_high_reg,
    input wire pending_low_reg
);

  // A row that drains in the cycle of a decay must still be read with the plane cleared,
  // because the array holds the value from before the decay. A read takes the flags of a
  // decay in the cycle before it from the pending plane. The drained row is kept in
  // registers because $past of a generate-local wire returns the first bank's value here.
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire [BANK_ROWS-1:0] high = stale_high_rows[b*BANK_ROWS+:BANK_ROWS];
      wire [BANK_ROWS-1:0] low = stale_low_rows[b*BANK_ROWS+:BANK_ROWS];
      reg drained_reg;
      reg plane_low_reg;
      reg [BANK_W-1:0] addr_reg;

      always @(posedge clk) begin
        drained_reg <= decay_valid && bank_drain[b] && !flush;
        plane_low_reg <= decay_low;
        addr_reg <= bank_drain_addr[b*BANK_W+:BANK_W];
      end

      a_pending_high_set :
      assert property (@(posedge clk) disable iff (!rst_n) pending_high_reg |=> &high);
      a_pending_low_set :
      assert property (@(posedge clk) disable iff (!rst_n) pending_low_reg |=> &low);

      a_drained_row_stale :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
          drained_reg |-> (plane_low_reg ? low[addr_reg] || pending_low_reg :
          high[addr_reg] || pending_high_reg));
    end
  endgenerate

endmodule

bind hf_tage hf_tage_checker #(
    .TABLES(TABLES),
    .SLOTS(SLOTS),
    .IDX_W(IDX_W),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_tage_checker (.*);
bind hf_tage_bank hf_tage_bank_checker #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
) u_bank_checker (.*);
bind hf_tage_table hf_tage_table_checker #(
    .BANK_W(BANK_W),
    .BANK_ROWS(BANK_ROWS)
) u_table_checker (
    .*,
    .stale_high_rows({g_stale[1].high_reg, g_stale[0].high_reg}),
    .stale_low_rows({g_stale[1].low_reg, g_stale[0].low_reg})
);

module hf_tage_sc_checker (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire upd_valid,
    input wire upd_write,
    input wire init,
    input wire [7:0] theta_reg
);

  // corrector arrays are enabled only for a read, an update write or the sweep
  a_write_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) upd_write |-> upd_valid && !sweep_valid);
  a_no_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) init |-> !req_valid);

  c_theta_moved :
  cover property (@(posedge clk) disable iff (!rst_n) theta_reg != `HF_SC_THETA_INIT);

endmodule

bind hf_tage_sc hf_tage_sc_checker u_sc_checker (.*);
