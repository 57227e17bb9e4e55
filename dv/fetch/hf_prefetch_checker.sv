`include "hf_defs.vh"

module hf_prefetch_checker (
    input wire clk,
    input wire rst_n,
    input wire probe_valid,
    input wire cmp_probe,
    input wire demand_read,
    input wire demand_compare,
    input wire rd_ready,
    input wire walk_start
);

  // tag port and lookup sharing
  a_probe_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> !demand_read && rd_ready);
  a_probe_compare_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_probe |-> !demand_compare);
  a_probe_no_walk :
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> !walk_start);

endmodule
