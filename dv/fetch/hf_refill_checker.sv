`include "hf_defs.vh"

module hf_refill_checker #(
    parameter int BOUND = 12
) (
    input wire clk,
    input wire rst_n,
    input wire [1:0] fb_head,
    input wire [2:0] fb_count,
    input wire [1:0] head_status,
    input wire [`HF_AXI_ID_W-1:0] head_wait_id,
    input wire [1:0] head_epoch,
    input wire head_replaced,
    input wire fl_valid,
    input wire [`HF_AXI_ID_W-1:0] fl_id,
    input wire fl_install,
    input wire fence_hold,
    input wire fp_valid,
    input wire fp_ready,
    input wire stage_hold
);

  localparam logic [1:0] WaitTlb = 2'd1;
  localparam logic [1:0] WaitMiss = 2'd2;

  // Cycles from the last refill beat of the head block, not counting cycles in which
  // predecode holds the output queue or the micro-op cache delivery stage holds the block.
  // The stage waits there for older blocks and rename, not for fetch, and a block it fails
  // is fetched again and counted again.
  logic armed;
  int age;
  int worst;
  int waited;
  int worst_waited;
  logic [1:0] armed_head;
  logic [1:0] armed_epoch;

  wire woken = fb_count != 3'd0 && head_status == WaitMiss && fl_valid && fl_install &&
      fl_id == head_wait_id;
  wire left = fb_count == 3'd0 || fb_head != armed_head || head_epoch != armed_epoch ||
      fence_hold || head_status == WaitTlb || head_replaced;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      age <= 0;
      waited <= 0;
    end else if (woken) begin
      armed <= 1'b1;
      age <= 2;
      waited <= 2;
      armed_head <= fb_head;
      armed_epoch <= head_epoch;
    end else if (armed && left) begin
      armed <= 1'b0;
    end else if (armed && !(fp_valid && !fp_ready)) begin
      if (!stage_hold) age <= age + 1;
      waited <= waited + 1;
    end
  end

  // the same count with the delivery-stage cycles, for the tests that reach them
  always @(posedge clk) begin
    if (!rst_n) begin
      worst <= 0;
      worst_waited <= 0;
    end else if (armed) begin
      if (age > worst) worst <= age;
      if (waited > worst_waited) worst_waited <= waited;
    end
  end

  a_refill_delivery_bound :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> age <= BOUND);

  final
  if (worst > 0)
    $display("refill delivery: at most %0d cycles from the last beat, %0d with the delivery-stage wait",
             worst, worst_waited);

endmodule
