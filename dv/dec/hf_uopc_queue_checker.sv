`include "hf_defs.vh"

module hf_uopc_queue_checker (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic rd_all,
    input logic rd_flush_self,
    input logic [5:0] count_reg,
    input logic [5:0] survivors,
    input logic take,
    input logic [3:0] group
);

  // early redirects and overrides name blocks that have not reached the queue
  a_soft_redirect_spares_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_all && !rd_flush_self |-> survivors == count_reg);
  a_take_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> group <= count_reg);

endmodule
