`include "hf_defs.vh"

// tb_top reads a few signals inside the rtl hierarchy, which the synthesized netlist does not
// have. They are held at zero here, so only a test that does not use them runs on the netlist.
module hf_ifu (
    input wire clk,
    input wire rst_n,

    input wire [63:0] reset_pc,

    output wire [`HF_DEC_W-1:0] m_uop_valid,
    input wire m_uop_ready,
    output wire [`HF_DEC_W*`HF_UOP_W-1:0] m_uop_data,

    input wire s_redirect_valid,
    input wire [`HF_RDK_W-1:0] s_redirect_kind,
    input wire [`HF_FTQ_PTR_W-1:0] s_redirect_ptr,
    input wire [`HF_OFF_W-1:0] s_redirect_offset,
    input wire s_redirect_rvc,
    input wire s_redirect_first,
    input wire [`HF_CFI_W-1:0] s_redirect_cfi,
    input wire s_redirect_taken,
    input wire [63:0] s_redirect_target,

    input wire s_commit_valid,
    input wire [`HF_FTQ_PTR_W-1:0] s_commit_ptr,

    input wire s_fence_valid,
    output wire s_fence_ready,
    input wire s_fence_kind,
    input wire s_fence_addr_valid,
    input wire [63:0] s_fence_addr,
    input wire s_fence_asid_valid,
    input wire [`HF_ASID_W-1:0] s_fence_asid,

    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire context_switch,

    output wire m_ptw_req_valid,
    input wire m_ptw_req_ready,
    output wire m_ptw_req_id,
    output wire [`HF_VPN_W-1:0] m_ptw_req_vpn,
    input wire s_ptw_rsp_valid,
    input wire s_ptw_rsp_id,
    input wire [1:0] s_ptw_rsp_status,
    input wire [1:0] s_ptw_rsp_level,
    input wire [63:0] s_ptw_rsp_pte,

    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`HF_AXI_ID_W-1:0] m_axi_arid,
    output wire [`HF_PA_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`HF_AXI_ID_W-1:0] m_axi_rid,
    input wire [`HF_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,

    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr
);

  hf_ifu_gatelib u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .reset_pc(reset_pc),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(m_uop_ready),
      .m_uop_data(m_uop_data),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_kind(s_redirect_kind),
      .s_redirect_ptr(s_redirect_ptr),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_rvc(s_redirect_rvc),
      .s_redirect_first(s_redirect_first),
      .s_redirect_cfi(s_redirect_cfi),
      .s_redirect_taken(s_redirect_taken),
      .s_redirect_target(s_redirect_target),
      .s_commit_valid(s_commit_valid),
      .s_commit_ptr(s_commit_ptr),
      .s_fence_valid(s_fence_valid),
      .s_fence_ready(s_fence_ready),
      .s_fence_kind(s_fence_kind),
      .s_fence_addr_valid(s_fence_addr_valid),
      .s_fence_addr(s_fence_addr),
      .s_fence_asid_valid(s_fence_asid_valid),
      .s_fence_asid(s_fence_asid),
      .priv(priv),
      .satp(satp),
      .context_switch(context_switch),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(s_ptw_rsp_valid),
      .s_ptw_rsp_id(s_ptw_rsp_id),
      .s_ptw_rsp_status(s_ptw_rsp_status),
      .s_ptw_rsp_level(s_ptw_rsp_level),
      .s_ptw_rsp_pte(s_ptw_rsp_pte),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // ftq allocation and the straddle watch
  wire alloc_valid = 1'b0;
  wire alloc_ready = 1'b0;
  wire uc_pop = 1'b0;
  wire [`HF_FTQ_PTR_W-1:0] fp_ptr = '0;

  hf_gate_fetch_probe u_fetch ();
  hf_gate_pdec_probe u_pdec ();
  hf_gate_uopc_probe u_uopc ();

endmodule

module hf_gate_fetch_probe;
  hf_gate_icache_probe u_icache ();
  hf_gate_refill_probe u_refill_checker ();
endmodule

module hf_gate_icache_probe;
  wire demand = 1'b0;
  wire cmp_hit = 1'b0;
endmodule

module hf_gate_refill_probe;
  int worst_waited = 0;
endmodule

module hf_gate_pdec_probe;
  wire accept = 1'b0;
endmodule

module hf_gate_uopc_probe;
  hf_gate_deliver_probe u_deliver ();
`ifndef HF_BUILD_E
  if (1) begin : g_cache
    hf_gate_cache_probe u_cache ();
  end
`endif
endmodule

module hf_gate_deliver_probe;
  wire [`HF_FTQ_PTR_W-1:0] ptr_reg = '0;
endmodule

module hf_gate_cache_probe;
  hf_gate_pair_probe u_pair_checker ();
endmodule

module hf_gate_pair_probe;
  int moved_pairs = 0;
endmodule
