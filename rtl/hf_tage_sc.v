`include "hf_defs.vh"

module hf_tage_sc (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire [9:0] sweep_idx,
    input wire req_valid,
    // the row hashes use fourteen block address bits above the window offset
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_VA_W-1:0] req_pc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [(`HF_SC_TABLES-1)*`HF_TAGE_ROW_W-1:0] req_fold,
    output wire [`HF_BTB_SLOTS*2*9-1:0] resp_sum,
    output wire [`HF_BTB_SLOTS*2-1:0] resp_flip,
    output wire [`HF_SC_META_W-1:0] resp_meta,
    input wire upd_valid,
    input wire [`HF_BTB_SLOTS-1:0] upd_mask,
    input wire [`HF_BTB_SLOTS-1:0] upd_taken,
    input wire [`HF_BTB_SLOTS-1:0] upd_pred,
    // the flip bits travel for the loop predictor
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`HF_SC_META_W-1:0] upd_meta
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam TABLES = `HF_SC_TABLES;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam ROW_W = `HF_SC_ROW_W;
  localparam CTR_W = `HF_SC_CTR_W;
  localparam ROWS = `HF_SC_ROWS;
  localparam FOLD_W = `HF_TAGE_ROW_W;
  localparam DATA_W = 2 * SLOTS * CTR_W;
  localparam SUM_W = 9;
  localparam SUMS = 2 * SLOTS;
  localparam FWD_DEPTH = 8;

  // metadata fields
  localparam META_IDX = 0;
  localparam META_ROW = META_IDX + TABLES * ROW_W;
  localparam META_FLIP = META_ROW + TABLES * DATA_W;

  function [CTR_W-1:0] ctr_step(input [CTR_W-1:0] value, input up);
    begin
      if (up) begin
        ctr_step = (value == 6'b011111) ? value : value + 6'd1;
      end else begin
        ctr_step = (value == 6'b100000) ? value : value - 6'd1;
      end
    end
  endfunction

  // F0: row hashes
  wire [13:0] block = req_pc[`HF_WIN_OFF_W+:14];
  wire [ROW_W-1:0] pc_hash = block[6:0] ^ block[13:7];
  wire [TABLES*ROW_W-1:0] f0_idx;
  assign f0_idx[0+:ROW_W] = pc_hash;

  genvar j;
  generate
    for (j = 1; j < TABLES; j = j + 1) begin : g_hash
      wire [FOLD_W-1:0] fold = req_fold[FOLD_W*(j-1)+:FOLD_W];
      wire [ROW_W-1:0] fold_high = {{(2 * ROW_W - FOLD_W) {1'b0}}, fold[FOLD_W-1:ROW_W]};
      assign f0_idx[ROW_W*j+:ROW_W] = pc_hash ^ fold[ROW_W-1:0] ^ fold_high;
    end
  endgenerate

  // threshold and its adaptation counter
  reg [7:0] theta_reg;
  reg [5:0] tc_reg;

  // update decode
  wire [TABLES*ROW_W-1:0] upd_idx = upd_meta[META_IDX+:TABLES*ROW_W];
  wire [TABLES*DATA_W-1:0] upd_rows = upd_meta[META_ROW+:TABLES*DATA_W];
  wire [SLOTS-1:0] train;
  wire [SLOTS-1:0] adapt;
  wire [SLOTS-1:0] adapt_up;
  wire [TABLES*DATA_W-1:0] old_rows;

  genvar k;
  generate
    for (k = 0; k < SLOTS; k = k + 1) begin : g_train
      wire [TABLES*CTR_W-1:0] ctrs;
      for (j = 0; j < TABLES; j = j + 1) begin : g_pick
        assign ctrs[CTR_W*j+:CTR_W] = upd_pred[k] ?
            upd_rows[DATA_W*j+2*CTR_W+CTR_W*k+:CTR_W] : upd_rows[DATA_W*j+CTR_W*k+:CTR_W];
      end
      wire [SUM_W-1:0] sum = 9'd4 + {{2{ctrs[5]}}, ctrs[5:0], 1'b0} +
          {{2{ctrs[11]}}, ctrs[11:6], 1'b0} + {{2{ctrs[17]}}, ctrs[17:12], 1'b0} +
          {{2{ctrs[23]}}, ctrs[23:18], 1'b0};
      // sums never reach -256, so eight bits hold the magnitude
      wire [SUM_W-2:0] mag = sum[SUM_W-1] ? ~sum[SUM_W-2:0] + 1'b1 : sum[SUM_W-2:0];
      wire sc_dir = !sum[SUM_W-1];
      assign train[k] = upd_valid && upd_mask[k] && (sc_dir != upd_taken[k] || mag < theta_reg);
      assign adapt[k] = upd_valid && upd_mask[k] && sc_dir != upd_pred[k];
      assign adapt_up[k] = sc_dir != upd_taken[k];
    end
  endgenerate

  // the sums use the counters read at prediction, the steps start from the old row
  reg [TABLES*DATA_W-1:0] new_rows;
  always @* begin : new_counters
    integer slot;
    integer tab;
    new_rows = old_rows;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (train[slot]) begin
        for (tab = 0; tab < TABLES; tab = tab + 1) begin
          new_rows[DATA_W*tab+2*CTR_W*upd_pred[slot]+CTR_W*slot+:CTR_W] = ctr_step(
              old_rows[DATA_W*tab+2*CTR_W*upd_pred[slot]+CTR_W*slot+:CTR_W], upd_taken[slot]);
        end
      end
    end
  end

  wire upd_write = |train;

  // rows written since the prediction read are taken from the recent writes
  generate
    for (j = 0; j < TABLES; j = j + 1) begin : g_fwd
      wire fwd_hit;
      wire [DATA_W-1:0] fwd_row;

      hf_tage_fwd #(
          .IDX_W (ROW_W),
          .DATA_W(DATA_W),
          .DEPTH (FWD_DEPTH)
      ) u_fwd (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (sweep_valid),
          .push_valid (upd_write),
          .push_idx   (upd_idx[ROW_W*j+:ROW_W]),
          .push_data  (new_rows[DATA_W*j+:DATA_W]),
          .clear_valid(1'b0),
          .clear_mask ({DATA_W{1'b0}}),
          .look_idx   (upd_idx[ROW_W*j+:ROW_W]),
          .look_hit   (fwd_hit),
          .look_data  (fwd_row)
      );

      assign old_rows[DATA_W*j+:DATA_W] = fwd_hit ? fwd_row : upd_rows[DATA_W*j+:DATA_W];
    end
  endgenerate

  // Update rows reach the arrays one cycle after acceptance, so that a prediction read in
  // the update's own cycle finds the old row. A read in the write cycle of its row takes the
  // written row from a register, because the array returns an undefined word for it.
  reg write_valid_reg;
  reg [TABLES*ROW_W-1:0] write_idx_reg;
  reg [TABLES*DATA_W-1:0] write_rows_reg;

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= upd_write;
    end
  end

  always @(posedge clk) begin
    if (upd_write) begin
      write_idx_reg  <= upd_idx;
      write_rows_reg <= new_rows;
    end
  end

  // tables
  wire init = sweep_valid && sweep_idx[9:ROW_W] == {(10 - ROW_W) {1'b0}};
  wire [TABLES*DATA_W-1:0] f1_rows;

  generate
    for (j = 0; j < TABLES; j = j + 1) begin : g_table
      wire ram_we = init || write_valid_reg;
      wire [ROW_W-1:0] ram_waddr = init ? sweep_idx[ROW_W-1:0] : write_idx_reg[ROW_W*j+:ROW_W];
      wire [DATA_W-1:0] ram_wdata = init ? {DATA_W{1'b0}} : write_rows_reg[DATA_W*j+:DATA_W];
      wire [DATA_W-1:0] ram_rdata;

      // The read address passes a gate of this unit, so that a row hash one gate after the
      // fold input still meets the macro's hold time at the fast corner.
      wire [ROW_W-1:0] read_idx = f0_idx[ROW_W*j+:ROW_W] & {ROW_W{req_valid}};

      hf_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (DATA_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .re   (req_valid),
          .raddr(read_idx),
          .rdata(ram_rdata),
          .we   (ram_we),
          .waddr(ram_waddr),
          .wdata(ram_wdata)
      );

      // read beside a write of its row
      wire same_row = ram_we && ram_waddr == f0_idx[ROW_W*j+:ROW_W];
      reg bypass_reg;
      reg [DATA_W-1:0] bypass_row_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          bypass_reg <= 1'b0;
        end else if (req_valid) begin
          bypass_reg <= same_row;
        end
      end

      always @(posedge clk) begin
        if (req_valid && same_row) begin
          bypass_row_reg <= ram_wdata;
        end
      end

      assign f1_rows[DATA_W*j+:DATA_W] = bypass_reg ? bypass_row_reg : ram_rdata;
    end
  endgenerate

  // F1: sums for both TAGE outcomes
  reg f1_valid_reg;
  reg [TABLES*ROW_W-1:0] f1_idx_reg;
  reg [7:0] f1_theta_reg;

  wire [SUMS*SUM_W-1:0] f1_sum;
  wire [SUMS*(SUM_W-1)-1:0] f1_mag;

  // index 2 * slot + outcome
  genvar m;
  generate
    for (m = 0; m < SUMS; m = m + 1) begin : g_sum
      localparam LSB = 2 * CTR_W * (m % 2) + CTR_W * (m / 2);
      wire [SUM_W-1:0] sum = 9'd4 +
          {{2{f1_rows[LSB+CTR_W-1]}}, f1_rows[LSB+:CTR_W], 1'b0} +
          {{2{f1_rows[DATA_W+LSB+CTR_W-1]}}, f1_rows[DATA_W+LSB+:CTR_W], 1'b0} +
          {{2{f1_rows[2*DATA_W+LSB+CTR_W-1]}}, f1_rows[2*DATA_W+LSB+:CTR_W], 1'b0} +
          {{2{f1_rows[3*DATA_W+LSB+CTR_W-1]}}, f1_rows[3*DATA_W+LSB+:CTR_W], 1'b0};
      assign f1_sum[SUM_W*m+:SUM_W] = sum;
      assign f1_mag[(SUM_W-1)*m+:SUM_W-1] = sum[SUM_W-1] ? ~sum[SUM_W-2:0] + 1'b1 : sum[SUM_W-2:0];
    end
  endgenerate

  // threshold compares, held for F2
  wire [SUMS-1:0] f1_flip;
  generate
    for (m = 0; m < SUMS; m = m + 1) begin : g_flip
      wire negative = f1_sum[SUM_W*m+SUM_W-1];
      wire outcome = (m % 2) == 1;
      assign f1_flip[m] = (negative == outcome) && f1_mag[(SUM_W-1)*m+:SUM_W-1] >= f1_theta_reg;
    end
  endgenerate

  // F2 registers
  reg [TABLES*ROW_W-1:0] f2_idx_reg;
  reg [TABLES*DATA_W-1:0] f2_rows_reg;
  reg [SUMS*SUM_W-1:0] f2_sum_reg;
  reg [SUMS-1:0] f2_flip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= req_valid;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      f1_idx_reg   <= f0_idx;
      f1_theta_reg <= theta_reg;
    end
    if (f1_valid_reg) begin
      f2_idx_reg  <= f1_idx_reg;
      f2_rows_reg <= f1_rows;
      f2_sum_reg  <= f1_sum;
      f2_flip_reg <= f1_flip;
    end
  end

  assign resp_flip = f2_flip_reg;

  assign resp_sum = f2_sum_reg;
  assign resp_meta[META_IDX+:TABLES*ROW_W] = f2_idx_reg;
  assign resp_meta[META_ROW+:TABLES*DATA_W] = f2_rows_reg;
  assign resp_meta[META_FLIP+:SUMS] = resp_flip;

  // threshold adaptation, slot 0 first
  reg [7:0] theta_next;
  reg [5:0] tc_next;
  always @* begin : adaptation
    integer slot;
    theta_next = theta_reg;
    tc_next = tc_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (adapt[slot]) begin
        if (adapt_up[slot]) begin
          if (tc_next == 6'b011111) begin
            tc_next = 6'd0;
            theta_next = (theta_next == 8'hff) ? theta_next : theta_next + 8'd1;
          end else begin
            tc_next = tc_next + 6'd1;
          end
        end else begin
          if (tc_next == 6'b100000) begin
            tc_next = 6'd0;
            theta_next = (theta_next == 8'h00) ? theta_next : theta_next - 8'd1;
          end else begin
            tc_next = tc_next - 6'd1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || sweep_valid) begin
      theta_reg <= `HF_SC_THETA_INIT;
      tc_reg <= 6'd0;
    end else begin
      theta_reg <= theta_next;
      tc_reg <= tc_next;
    end
  end

endmodule
