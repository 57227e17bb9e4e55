`include "hf_defs.vh"

module hf_ittage_checker (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire upd_valid,
    input wire [`HF_ITTAGE_META_W-1:0] resp_meta,
    input wire f2_valid_reg,
    input wire [7:0] fail_count_reg,
    input wire decay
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
  assert property (@(posedge clk) disable iff (!rst_n) decay |-> fail_count_reg == 8'd254);

endmodule

// build E has no ITTAGE unit to bind to
`ifndef HF_BUILD_E
bind hf_ittage hf_ittage_checker u_ittage_checker (.*);
`endif
