`include "hf_defs.vh"

interface hf_itlb_if (
    input logic clk
);
  logic rst_n;
  logic [1:0] priv;
  logic [63:0] satp;

  logic lk_valid;
  logic lk_load;
  logic [`HF_VA_W-1:0] lk_va;
  logic lk_hit;
  logic lk_fault;
  logic [`HF_XC_W-1:0] lk_cause;
  logic [`HF_PPN_W-1:0] lk_ppn;
  logic lk_wait;
  logic lk_walk_id;

  logic wk_done;
  logic wk_done_id;
  logic wk_done_fault;
  logic [`HF_XC_W-1:0] wk_done_cause;

  logic flush_valid;
  logic flush_addr_valid;
  logic [`HF_VA_W-1:0] flush_addr;
  logic flush_asid_valid;
  logic [`HF_ASID_W-1:0] flush_asid;

  logic m_ptw_req_valid;
  logic m_ptw_req_ready;
  logic m_ptw_req_id;
  logic [`HF_VPN_W-1:0] m_ptw_req_vpn;
  logic s_ptw_rsp_valid;
  logic s_ptw_rsp_id;
  logic [1:0] s_ptw_rsp_status;
  logic [1:0] s_ptw_rsp_level;
  logic [63:0] s_ptw_rsp_pte;

  logic ev_miss;
endinterface
