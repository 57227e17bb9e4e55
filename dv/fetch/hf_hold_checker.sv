`include "hf_defs.vh"

module hf_hold_checker (
    input wire clk,
    input wire rst_n,
    input wire if1_load,
    input wire if1_icache,
    input wire if1_enter_if2,
    input wire if1_leave,
    input wire if1_stay,
    input wire stage_wait,
    input wire own_hold,
    input wire [`HF_FTQ_PTR_W-1:0] if1_ptr,
    input wire [`HF_VPN_W-1:0] if1_vpn,
    input wire if2_valid,
    input wire if2_uc,
    input wire [`HF_FTQ_PTR_W-1:0] if2_ptr,
    input wire demand_read,
    input wire lk_valid,
    input wire lk_load,
    input wire lk_wait,
    input wire lk_walk_id,
    input wire walk_start,
    input wire [`HF_VPN_W-1:0] walk_vpn,
    input wire m_ptw_req_valid,
    input wire m_ptw_req_ready,
    input wire m_ptw_req_id,
    input wire [`HF_VPN_W-1:0] m_ptw_req_vpn,
    input wire s_ptw_rsp_valid,
    input wire s_ptw_rsp_id,
    input wire wk_done,
    input wire wk_done_id,
    input wire wk_done_fault
);

  localparam VPN_W = `HF_VPN_W;
  localparam PTR_W = `HF_FTQ_PTR_W;

  function automatic [PTR_W-1:0] ptr_next(input [PTR_W-1:0] ptr);
    ptr_next = ptr[PTR_W-2:0] == `HF_FTQ_DEPTH - 1 ? {~ptr[PTR_W-1], {(PTR_W - 1) {1'b0}}} :
        ptr + 1'b1;
  endfunction

  // page of every walk, from the request port
  reg [VPN_W-1:0] req_vpn[0:1];
  reg [VPN_W-1:0] rsp_vpn;

  always @(posedge clk) begin
    if (m_ptw_req_valid && m_ptw_req_ready) req_vpn[m_ptw_req_id] <= m_ptw_req_vpn;
    if (s_ptw_rsp_valid) rsp_vpn <= req_vpn[s_ptw_rsp_id];
  end

  // IF1 block, from the loads of the IF1 registers
  reg answered;
  reg looked;
  reg [1:0] woken;
  reg faulted;

  wire if1_answer = if1_icache && lk_load;
  wire fault_here = answered && wk_done && wk_done_fault && rsp_vpn == if1_vpn;
  wire [1:0] woken_now = woken | ({2{answered && wk_done}} & (2'b01 << wk_done_id));

  always @(posedge clk) begin
    if (!rst_n || if1_load) begin
      answered <= 1'b0;
      looked <= 1'b0;
      woken <= 2'b00;
      faulted <= 1'b0;
    end else begin
      if (if1_answer) begin
        answered <= 1'b1;
        woken <= 2'b00;
      end else begin
        woken <= woken_now;
      end
      if (wk_done) looked <= 1'b0;
      else if (if1_answer && lk_valid) looked <= 1'b1;
      if (fault_here) faulted <= 1'b1;
    end
  end

  // The compare of a read follows it in the next cycle, so no macro output is used after
  // an idle cycle. A lookup is made again only after a walk report.
  a_read_leaves_if1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      demand_read |=> if2_valid && if2_ptr == $past(if1_ptr));

  a_lookup_once :
  assert property (@(posedge clk) disable iff (!rst_n) looked |-> !lk_valid);

  a_no_walk_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      (faulted || fault_here) && walk_start |-> walk_vpn != if1_vpn);

  a_report_not_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      if1_enter_if2 && answered && !if1_answer && lk_wait |-> !woken_now[lk_walk_id]);

  // An icache or fault block never follows its FTQ predecessor out of IF1 while that block
  // is a micro-op cache block in IF2, and it stays in IF1 with the stage's wait low only
  // behind such a block or for an install, a reread or a walk report. In E it waits behind
  // a loop-buffer block only when the block's record ends with the first half of a 32-bit
  // instruction, so the first rule is left out there.
  wire behind_uc = if2_valid && if2_uc && if1_ptr == ptr_next(if2_ptr);

  generate
    if (`HF_LB_UOPS == 0) begin : g_wait_behind
      a_behind_uc_waits :
      assert property (@(posedge clk) disable iff (!rst_n) if1_leave |-> !behind_uc);
    end
  endgenerate

  a_hold_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      if1_stay && !stage_wait && !own_hold |-> behind_uc);

  c_behind_uc_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      if1_stay && !stage_wait && !own_hold && behind_uc);

endmodule
