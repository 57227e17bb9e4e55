`include "hf_defs.vh"

module hf_itlb_checker (
    input wire clk,
    input wire rst_n,
    input wire [`HF_ITLB_ENTRIES-1:0] lk_match,
    input wire lk_load,
    input wire lk_hit,
    input wire lk_fault,
    input wire [`HF_XC_W-1:0] lk_cause,
    input wire [`HF_PPN_W-1:0] lk_ppn,
    input wire lk_wait,
    input wire lk_walk_id,
    input wire [1:0] walk_busy_reg,
    input wire m_ptw_req_valid,
    input wire m_ptw_req_ready,
    input wire m_ptw_req_id,
    input wire [`HF_VPN_W-1:0] m_ptw_req_vpn,
    input wire s_ptw_rsp_valid,
    input wire s_ptw_rsp_id
);

  // walks seen on the walker port
  reg [1:0] outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 2'b00;
    end else begin
      if (m_ptw_req_valid && m_ptw_req_ready) outstanding[m_ptw_req_id] <= 1'b1;
      if (s_ptw_rsp_valid) outstanding[s_ptw_rsp_id] <= 1'b0;
    end
  end

  // walker request
  a_req_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_ptw_req_valid);
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ptw_req_valid && !m_ptw_req_ready |=> m_ptw_req_valid && $stable(
      m_ptw_req_id
  ) && $stable(
      m_ptw_req_vpn
  ));
  a_req_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ptw_req_valid |-> !outstanding[m_ptw_req_id]);
  a_req_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ptw_req_valid |-> walk_busy_reg[m_ptw_req_id]);

  // walker response
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ptw_rsp_valid |-> outstanding[s_ptw_rsp_id]);

  // lookup
  a_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lk_match));
  // the answer registers load only with lk_load
  a_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lk_load |=> $stable({lk_hit, lk_fault, lk_cause, lk_ppn, lk_wait, lk_walk_id}));
  a_hit_or_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(lk_hit && lk_wait));

endmodule
