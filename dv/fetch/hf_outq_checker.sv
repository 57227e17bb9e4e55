`include "hf_defs.vh"

module hf_outq_checker (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire push_hint,
    input wire flush,
    input wire [2:0] survive,
    input wire [2:0] count_reg
);

  // a push lands in the slot written after the tail
  a_push_behind_survivors :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> push_hint && !flush && survive == count_reg && count_reg < 3'd4);

endmodule
