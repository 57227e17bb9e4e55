`include "hf_defs.vh"

module hf_uopc_checker (
    input logic clk,
    input logic rst_n,
    input logic pd_valid,
    input logic pd_ready,
    input logic [`HF_FTQ_PTR_W-1:0] pd_ptr,
    input logic rd_valid,
    input logic rd_all,
    input logic rd_keep,
    input logic rd_flush_self,
    input logic [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input logic ibuf_empty,
    input logic fence_hold,
    input logic [`HF_DEC_W-1:0] m_uop_valid,
    input logic m_uop_ready,
    input logic [`HF_DEC_W*`HF_UOP_W-1:0] m_uop_data,
    input logic [5:0] queue_count,
    input logic [3:0] d1_count,
    input logic [`HF_DEC_W-1:0] d1_valid_reg,
    input logic uc_wait,
    input logic uc_pop
);

  localparam int LANES = `HF_DEC_W;
  localparam int UOP_W = `HF_UOP_W;
  localparam int PTR_LSB = `HF_UOP_FTQ_LSB;

  function automatic bit younger(logic [6:0] a, logic [6:0] b);
    return a[6] != b[6] ? a[5:0] < b[5:0] : a[5:0] > b[5:0];
  endfunction

  // lanes ordered oldest first by ftq pointer
  logic order_ok;
  logic [LANES*UOP_W-1:0] valid_data;
  always_comb begin
    order_ok = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      valid_data[UOP_W*k+:UOP_W] = m_uop_valid[k] ? m_uop_data[UOP_W*k+:UOP_W] : '0;
    end
    for (int k = 1; k < LANES; k++) begin
      if (m_uop_valid[k] && younger(
              m_uop_data[UOP_W*(k-1)+PTR_LSB+:7], m_uop_data[UOP_W*k+PTR_LSB+:7]
          )) begin
        order_ok = 1'b0;
      end
    end
  end

  // nothing valid at rename in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet : assert (m_uop_valid == 0);
    end
  end

  // rename port
  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (m_uop_valid & (m_uop_valid + 1'b1)) == 0);
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_uop_valid != 0 && !m_uop_ready |=> $past(rd_valid) || rd_valid || fence_hold ||
      ($stable(
      m_uop_valid
  ) && $stable(
      valid_data
  )));
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  // D1's count is encoded from its last valid lane
  a_d1_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (d1_valid_reg & (d1_valid_reg + 1'b1)) == 0);

  // queue credit
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= `HF_UOPQ_DEPTH);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count + d1_count <= `HF_UOPQ_DEPTH + LANES);

  // fetch holds its IF2 block on the wait flag, which must never show in a delivery cycle
  a_wait_no_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) uc_wait |-> !uc_pop);

  // A predecode record that is the head of D0 while a redirect names and keeps it issues
  // nothing in that cycle and moves into the buffer.
  logic named_head;
  int named_heads;
  assign named_head = ibuf_empty && pd_valid && !fence_hold && rd_valid && !rd_all && rd_keep &&
      !rd_flush_self && pd_ptr == rd_ptr;
  a_named_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      named_head |=> d1_valid_reg == 0 && !ibuf_empty);

  initial named_heads = 0;
  always @(posedge clk) begin
    if (rst_n && named_head) named_heads <= named_heads + 1;
  end
  final $display("hf_uopc_checker %m: %0d record heads held by a redirect that keeps them",
                 named_heads);

endmodule
