`include "hf_defs.vh"

module hf_tage_train #(
    parameter TABLE = 0,
    parameter TAG_W = 8,
    parameter ENTRY_W = TAG_W + `HF_TAGE_CTR_W + `HF_TAGE_U_W,
    parameter ROW_BITS = 2 * ENTRY_W
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire [`HF_BTB_SLOTS-1:0] upd_active,
    input wire [`HF_BTB_SLOTS-1:0] upd_taken,
    input wire [`HF_BTB_SLOTS-1:0] upd_prov_hit,
    input wire [`HF_BTB_SLOTS*3-1:0] upd_prov_table,
    input wire [`HF_BTB_SLOTS-1:0] upd_pred,
    input wire [`HF_BTB_SLOTS-1:0] upd_alt_pred,
    input wire [`HF_BTB_SLOTS-1:0] upd_dir,
    input wire [`HF_TAGE_ROW_W-1:0] upd_idx,
    input wire [TAG_W-1:0] upd_tag,
    input wire [ROW_BITS-1:0] upd_row_read,
    output wire [`HF_BTB_SLOTS-1:0] cand,
    output wire [`HF_BTB_SLOTS-1:0] free,
    input wire [`HF_BTB_SLOTS-1:0] alloc,
    input wire [`HF_BTB_SLOTS-1:0] fail,
    input wire decay,
    input wire decay_low,
    output wire wr_valid,
    output wire [ROW_BITS-1:0] wr_row
);

  localparam SLOTS = `HF_BTB_SLOTS;
  localparam FWD_DEPTH = 8;

  function [2:0] ctr_step(input [2:0] ctr, input taken);
    begin
      if (taken) begin
        ctr_step = (ctr == 3'd7) ? ctr : ctr + 3'd1;
      end else begin
        ctr_step = (ctr == 3'd0) ? ctr : ctr - 3'd1;
      end
    end
  endfunction

  function [1:0] two_bit_step(input [1:0] value, input up);
    begin
      if (up) begin
        two_bit_step = (value == 2'd3) ? value : value + 2'd1;
      end else begin
        two_bit_step = (value == 2'd0) ? value : value - 2'd1;
      end
    end
  endfunction

  // rows written since the prediction read are taken from the recent writes
  wire fwd_hit;
  wire [ROW_BITS-1:0] fwd_row;
  wire [ROW_BITS-1:0] row_new;

  hf_tage_fwd #(
      .IDX_W (`HF_TAGE_ROW_W),
      .DATA_W(ROW_BITS),
      .DEPTH (FWD_DEPTH)
  ) u_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push_valid(wr_valid),
      .push_idx(upd_idx),
      .push_data(row_new),
      .clear_valid(decay),
      .clear_mask (decay_low ? {2{{(ENTRY_W - 2) {1'b0}}, 2'b01}} :
                               {2{{(ENTRY_W - 2) {1'b0}}, 2'b10}}),
      .look_idx(upd_idx),
      .look_hit(fwd_hit),
      .look_data(fwd_row)
  );

  wire [ROW_BITS-1:0] row_old = fwd_hit ? fwd_row : upd_row_read;
  wire [SLOTS-1:0] touch;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire taken = upd_taken[s];
      wire [ENTRY_W-1:0] old = row_old[ENTRY_W*s+:ENTRY_W];
      wire [1:0] old_u = old[1:0];
      wire [2:0] old_ctr = old[4:2];
      wire provider = upd_prov_hit[s] && upd_prov_table[3*s+:3] == TABLE;
      wire above;
      if (TABLE == 0) begin : g_first
        assign above = !upd_prov_hit[s];
      end else begin : g_upper
        assign above = !upd_prov_hit[s] || upd_prov_table[3*s+:3] < TABLE;
      end

      assign cand[s] = (upd_dir[s] != taken) && above;
      assign free[s] = (upd_dir[s] != taken) && above && old_u == 2'd0;

      reg [ENTRY_W-1:0] new_entry;
      always @* begin
        if (provider) begin
          new_entry = {
            old[ENTRY_W-1:5],
            ctr_step(old_ctr, taken),
            (upd_alt_pred[s] != upd_pred[s]) ? two_bit_step(old_u, upd_pred[s] == taken) : old_u
          };
        end else if (alloc[s]) begin
          new_entry = {upd_tag, taken ? 3'd4 : 3'd3, 2'd0};
        end else begin
          new_entry = {old[ENTRY_W-1:2], two_bit_step(old_u, 1'b0)};
        end
      end

      assign touch[s] = upd_active[s] && (provider || alloc[s] || (fail[s] && cand[s]));
      assign row_new[ENTRY_W*s+:ENTRY_W] = touch[s] ? new_entry : old;
    end
  endgenerate

  assign wr_valid = |touch;
  assign wr_row   = row_new;

endmodule
