`include "hf_defs.vh"

module hf_tage_checker (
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
    input wire decay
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

endmodule

module hf_tage_bank_checker #(
    parameter ADDR_W = 8,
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
    input wire [DEPTH-1:0] valid_reg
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

  // coverage of a full queue
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

endmodule

bind hf_tage hf_tage_checker u_tage_checker (.*);
bind hf_tage_bank hf_tage_bank_checker #(
    .ADDR_W(ADDR_W),
    .DEPTH (DEPTH)
) u_bank_checker (.*);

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
