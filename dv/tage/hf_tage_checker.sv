`include "hf_defs.vh"

module hf_tage_checker #(
    parameter TABLES = 4,
    parameter SLOTS = 2,
    parameter IDX_W = 9
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire upd_valid,
    input wire [`HF_TAGE_META_W-1:0] resp_meta,
    input wire f2_valid_reg,
    input wire [7:0] fail_count_reg,
    input wire decay,
    input wire [TABLES-1:0] upd_write,
    input wire [SLOTS-1:0] upd_active,
    input wire [TABLES*SLOTS-1:0] upd_alloc_table
);

  // port rules
  a_no_req_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !req_valid);
  a_no_upd_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> !upd_valid);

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

  // A decay can meet an allocated row in the cycle the row is accepted, or in the next cycle,
  // when the write register writes it to the array.
  wire [TABLES-1:0] accept_alloc;
  reg [TABLES-1:0] write_alloc_reg;

  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_table
      assign accept_alloc[t] = upd_write[t] && |(upd_active & upd_alloc_table[SLOTS*t+:SLOTS]);

      c_decay_alloc_accept :
      cover property (@(posedge clk) disable iff (!rst_n) decay && accept_alloc[t]);
      c_decay_alloc_write :
      cover property (@(posedge clk) disable iff (!rst_n) decay && write_alloc_reg[t]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      write_alloc_reg <= '0;
    end else begin
      write_alloc_reg <= accept_alloc;
    end
  end

  // decays beside an allocated row, counted for the log
  integer decay_alloc_accept;
  integer decay_alloc_write;
  initial begin
    decay_alloc_accept = 0;
    decay_alloc_write = 0;
  end

  // A failing top-level run stops before its final blocks, so every decay prints the totals.
  always @(posedge clk) begin
    if (rst_n && decay) begin
      decay_alloc_accept = decay_alloc_accept + (|accept_alloc);
      decay_alloc_write = decay_alloc_write + (|write_alloc_reg);
      $display("COVER tage decay beside an allocated row: %0d in the acceptance cycle, %0d in the write cycle",
               decay_alloc_accept, decay_alloc_write);
    end
  end

  final begin
    $display("COVER tage decay beside an allocated row: %0d in the acceptance cycle, %0d in the write cycle",
             decay_alloc_accept, decay_alloc_write);
  end

endmodule

module hf_tage_bank_checker #(
    parameter ADDR_W = 8,
    parameter DATA_W = 36
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire init_valid,
    input wire [ADDR_W-1:0] init_addr,
    input wire rd_valid,
    input wire [ADDR_W-1:0] rd_addr,
    input wire wr_valid,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [DATA_W-1:0] wr_data,
    input wire clear_valid,
    input wire [DATA_W-1:0] clear_mask,
    input wire write_valid_reg,
    input wire [ADDR_W-1:0] write_addr_reg,
    input wire [DATA_W-1:0] write_data_reg,
    input wire ram_we,
    input wire [ADDR_W-1:0] ram_waddr,
    input wire [DATA_W-1:0] ram_wdata,
    input wire rd_bypass,
    input wire [DATA_W-1:0] rd_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_init_in_flush :
  assert property (init_valid |-> flush);
  a_read_not_in_init :
  assert property (init_valid |-> !rd_valid);
  a_no_write_in_flush :
  assert property (flush |-> !wr_valid);

  // an accepted row reaches the array in the next cycle, with the plane of a decay of its own
  // cycle cleared
  a_written_next_cycle :
  assert property (disable iff (!rst_n || flush) wr_valid ##1 !init_valid |->
      ram_we && ram_waddr == $past(wr_addr) &&
      ram_wdata == ($past(clear_valid) ? $past(wr_data) & ~$past(clear_mask) : $past(wr_data)));
  a_write_has_cause :
  assert property (ram_we |-> init_valid || $past(wr_valid));

  // a read of the row written in its cycle returns the written row in the next cycle
  a_bypass_row :
  assert property (rd_valid && ram_we && ram_waddr == rd_addr |=> rd_bypass &&
      rd_data == $past(ram_wdata));
  a_no_bypass_elsewhere :
  assert property (rd_valid && !(ram_we && ram_waddr == rd_addr) |=> !rd_bypass);

  c_bypass :
  cover property (rd_valid && ram_we && ram_waddr == rd_addr);
  c_write_beside_read :
  cover property (rd_valid && write_valid_reg && write_addr_reg != rd_addr);

endmodule

module hf_tage_table_checker #(
    parameter IDX_W = 9,
    parameter ROWS = 512
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire decay_valid,
    input wire decay_low,
    input wire row_written,
    input wire [IDX_W-1:0] written_addr,
    input wire [ROWS-1:0] high_reg,
    input wire [ROWS-1:0] low_reg,
    input wire pending_high_reg,
    input wire pending_low_reg
);

  // A row written to the array in the cycle of a decay holds the plane from before it, so it
  // must be flagged stale after that decay, or by the pending plane in the cycle after it.
  reg written_reg;
  reg plane_low_reg;
  reg [IDX_W-1:0] addr_reg;

  always @(posedge clk) begin
    written_reg <= decay_valid && row_written && !flush;
    plane_low_reg <= decay_low;
    addr_reg <= written_addr;
  end

  a_pending_high_set :
  assert property (@(posedge clk) disable iff (!rst_n) pending_high_reg |=> &high_reg);
  a_pending_low_set :
  assert property (@(posedge clk) disable iff (!rst_n) pending_low_reg |=> &low_reg);

  a_written_row_stale :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      written_reg |-> (plane_low_reg ? low_reg[addr_reg] || pending_low_reg :
      high_reg[addr_reg] || pending_high_reg));

endmodule

bind hf_tage hf_tage_checker #(
    .TABLES(TABLES),
    .SLOTS(SLOTS),
    .IDX_W(IDX_W)
) u_tage_checker (.*);
bind hf_tage_bank hf_tage_bank_checker #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
) u_bank_checker (.*);
bind hf_tage_table hf_tage_table_checker #(
    .IDX_W(IDX_W),
    .ROWS(ROWS)
) u_table_checker (.*);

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
