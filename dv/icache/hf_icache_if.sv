`include "hf_defs.vh"

interface hf_icache_if (
    input logic clk
);
  logic rst_n;

  logic rd_valid;
  logic rd_ready;
  logic [`HF_IC_SET_W-1:0] rd_set;
  logic [`HF_IC_WIN_W-1:0] rd_half;
  logic [`HF_IC_WAYS-1:0] rd_ways;
  logic rd_probe;
  logic rd_protect;
  logic pf_room;

  logic cmp_valid;
  logic [`HF_PPN_W-1:0] cmp_tag;
  logic cmp_hit;
  logic [1:0] cmp_way;
  logic cmp_way_read;
  logic [`HF_WIN_BYTES*8-1:0] cmp_data;
  logic cmp_wait;
  logic [`HF_AXI_ID_W-1:0] cmp_id;
  logic ev_miss;

  logic fl_valid;
  logic [`HF_AXI_ID_W-1:0] fl_id;
  logic fl_install;
  logic [1:0] fl_way;
  logic fl_error;
  logic [`HF_IC_MSHR-1:0] hold;
  logic ev_pf_issue;
  logic ev_pf_used;
  logic ev_pf_evict;
  logic ev_pf_drop;

  logic inv_all;
  logic nofill_all;

  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [`HF_AXI_ID_W-1:0] m_axi_arid;
  logic [`HF_PA_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [`HF_AXI_ID_W-1:0] m_axi_rid;
  logic [`HF_AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
endinterface
