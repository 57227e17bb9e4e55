`include "hf_defs.vh"

// +ptw_lat_max=<n>      largest response delay in cycles after acceptance (default 24)
// +ptw_ready_pct=<p>    percentage of cycles with m_ptw_req_ready high (default 80)
// +ptw_pf_page=<hex>    VPN answered with a page fault
// +ptw_af_page=<hex>    VPN answered with an access fault
// +ptw_nox_page=<hex>   VPN mapped without X, so the ITLB must raise a page fault
// +ptw_superpage=1      map the program window with 2 MiB leaves
// +ptw_user=1           map every page with U set, for fetch in user mode
// +ptw_align=1          answer a walk accepted during a rename stall within two cycles of its end
module hf_tb_ptw (
    input  logic                 clk,
    input  logic                 rst_n,
    // only MODE is used, the ASID and root PPN do not change the mapping
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         63:0] satp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 m_ptw_req_valid,
    output logic                 m_ptw_req_ready,
    input  logic                 m_ptw_req_id,
    input  logic [`HF_VPN_W-1:0] m_ptw_req_vpn,
    output logic                 s_ptw_rsp_valid,
    output logic                 s_ptw_rsp_id,
    output logic [          1:0] s_ptw_rsp_status,
    output logic [          1:0] s_ptw_rsp_level,
    output logic [         63:0] s_ptw_rsp_pte
);
  import hf_tb_pkg::*;

  localparam logic [1:0] LEVEL_4K = 2'd0;
  localparam logic [1:0] LEVEL_2M = 2'd1;
  localparam logic [1:0] LEVEL_NONE = 2'd3;

  // leaf entries keyed by the vpn with the bits below the leaf level cleared
  hf_tb_map_t table_map[logic [35:0]];
  logic [1:0] fault_map[logic [35:0]];

  int lat_max = 24;
  int ready_pct = 80;
  bit superpage = 1'b0;
  bit user_pages = 1'b0;
  bit align_release = 1'b0;

  // pages mapped although their VPN is not valid for the mode, to catch fetches that should fault
  bit force_valid[logic [35:0]];
  // with spaces on, ASID 5 + n maps the window into address space n
  bit spaces = 1'b0;
  int stale_answers;

  // one slot per request tag
  logic [63:0] slot_satp[2];
  bit slot_busy[2];
  logic [35:0] slot_vpn[2];
  logic [3:0] slot_mode[2];
  longint slot_due[2];
  longint slot_order[2];
  longint cycle;
  longint walk_count;

  // statistics read by tests
  int walks_accepted;
  int responses_sent;
  int reordered_responses;

  initial begin
    logic [35:0] vpn;
    void'($value$plusargs("ptw_lat_max=%d", lat_max));
    void'($value$plusargs("ptw_ready_pct=%d", ready_pct));
    void'($value$plusargs("ptw_superpage=%d", superpage));
    void'($value$plusargs("ptw_user=%d", user_pages));
    void'($value$plusargs("ptw_align=%d", align_release));
    build_map(superpage);
    if ($value$plusargs("ptw_pf_page=%h", vpn)) fault_map[vpn] = `HF_PTW_PF;
    if ($value$plusargs("ptw_af_page=%h", vpn)) fault_map[vpn] = `HF_PTW_AF;
    if ($value$plusargs("ptw_nox_page=%h", vpn)) begin
      hf_tb_map_t entry;
      entry = lookup(vpn);
      entry.perm[PTE_X] = 1'b0;
      table_map[superpage?vpn&~36'h1ff : vpn] = entry;
    end
  end

  function automatic logic [7:0] leaf_perm();
    logic [7:0] perm;
    perm = '0;
    perm[PTE_V] = 1'b1;
    perm[PTE_R] = 1'b1;
    perm[PTE_X] = 1'b1;
    perm[PTE_A] = 1'b1;
    perm[PTE_U] = user_pages;
    return perm;
  endfunction

  // map the whole program window
  task automatic build_map(input bit use_superpages);
    table_map.delete();
    superpage = use_superpages;
    for (int page = 0; page < WINDOW_PAGES; page++) begin
      logic [35:0] vpn;
      vpn = PROG_VPN + 36'(page);
      if (!use_superpages)
        table_map[vpn] = '{ppn: page_scramble(vpn), level: LEVEL_4K, perm: leaf_perm()};
      else if (vpn[8:0] == 0)
        table_map[vpn] = '{ppn: superpage_scramble(vpn), level: LEVEL_2M, perm: leaf_perm()};
    end
  endtask

  task automatic map_page(input logic [35:0] vpn, input hf_tb_map_t entry);
    table_map[vpn] = entry;
  endtask

  task automatic unmap_page(input logic [35:0] vpn);
    table_map.delete(vpn);
  endtask

  task automatic inject_fault(input logic [35:0] vpn, input logic [1:0] status);
    fault_map[vpn] = status;
  endtask

  task automatic clear_faults();
    fault_map.delete();
  endtask

  // leaf for vpn at 4 KiB, then at 2 MiB
  function automatic hf_tb_map_t lookup(input logic [35:0] vpn);
    hf_tb_map_t miss;
    miss = '{ppn: '0, level: LEVEL_NONE, perm: '0};
    if (table_map.exists(vpn) && table_map[vpn].level == LEVEL_4K) return table_map[vpn];
    if (table_map.exists(vpn & ~36'h1ff) && table_map[vpn&~36'h1ff].level == LEVEL_2M)
      return table_map[vpn&~36'h1ff];
    return miss;
  endfunction

  // Sv39 only translates VPNs whose bits 35:27 repeat bit 26
  function automatic bit vpn_valid(input logic [9:0] vpn_high, input logic [3:0] mode);
    if (mode == `HF_SATP_SV48) return 1'b1;
    if (mode == `HF_SATP_SV39) return vpn_high[9:1] == {9{vpn_high[0]}};
    return 1'b0;
  endfunction

  // A response set at an edge is seen at the next one, so it is set one edge ahead of the
  // offset (-2 to 2) from the end of the stall. A walk accepted too late for that keeps due.
  function automatic longint release_due(input longint due);
    longint ahead;
    ahead = longint'(rename_release_edge) + longint'($urandom_range(4)) - 3 -
        longint'(clock_edges + 1);
    return ahead >= 0 ? cycle + ahead : due;
  endfunction

  function automatic int pick_slot();
    int ready_slots[$];
    for (int tag = 0; tag < 2; tag++)
    if (slot_busy[tag] && slot_due[tag] <= cycle) ready_slots.push_back(tag);
    if (ready_slots.size() == 0) return -1;
    return ready_slots[$urandom_range(ready_slots.size()-1)];
  endfunction

  // blocking updates, so that the answer below sees a walk accepted in this cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      foreach (slot_busy[i]) slot_busy[i] = 1'b0;
      m_ptw_req_ready <= 1'b0;
      s_ptw_rsp_valid <= 1'b0;
      s_ptw_rsp_id <= 1'b0;
      s_ptw_rsp_status <= '0;
      s_ptw_rsp_level <= '0;
      s_ptw_rsp_pte <= '0;
    end else begin
      int tag;
      hf_tb_map_t entry;
      cycle++;

      // remaps of the program's sfence.vma
      while (remap_queue.size() > 0) begin
        logic [71:0] remap;
        remap = remap_queue.pop_front();
        table_map[remap[71:36]] = lookup(remap[35:0]);
      end

      // accept a walk
      if (m_ptw_req_valid && m_ptw_req_ready) begin
        slot_busy[m_ptw_req_id]  = 1'b1;
        slot_vpn[m_ptw_req_id]   = m_ptw_req_vpn;
        slot_mode[m_ptw_req_id]  = satp[63:60];
        slot_satp[m_ptw_req_id]  = satp;
        slot_due[m_ptw_req_id]   = cycle + longint'($urandom_range(lat_max));
        if (align_release) slot_due[m_ptw_req_id] = release_due(slot_due[m_ptw_req_id]);
        slot_order[m_ptw_req_id] = walk_count++;
        walks_accepted++;
      end
      m_ptw_req_ready <= $urandom_range(99) < ready_pct;

      // answer one due walk, chosen at random
      tag = pick_slot();
      if (tag >= 0) begin
        if (slot_busy[1-tag] && slot_order[1-tag] < slot_order[tag]) reordered_responses++;
        entry = lookup(slot_vpn[tag]);
        if (spaces && entry.level == LEVEL_4K && space_of({entry.ppn, 12'h0}) == 0) begin
          int space;
          space = space_of_asid(slot_satp[tag][59:44]);
          entry.ppn = entry.ppn + 32'(space) * SPACE_STRIDE;
        end
        if (slot_satp[tag] != satp) stale_answers++;
        s_ptw_rsp_valid <= 1'b1;
        s_ptw_rsp_id <= tag[0];
        s_ptw_rsp_level <= '0;
        s_ptw_rsp_pte <= '0;
        if (fault_map.exists(slot_vpn[tag])) begin
          s_ptw_rsp_status <= fault_map[slot_vpn[tag]];
        end else if ((!vpn_valid(slot_vpn[tag][35:26], slot_mode[tag]) &&
                      !force_valid.exists(slot_vpn[tag])) || entry.level == LEVEL_NONE) begin
          s_ptw_rsp_status <= `HF_PTW_PF;
        end else begin
          s_ptw_rsp_status <= `HF_PTW_OK;
          s_ptw_rsp_level <= entry.level;
          s_ptw_rsp_pte <= make_pte(entry.ppn, entry.perm);
        end
        slot_busy[tag] = 1'b0;
        responses_sent++;
      end else begin
        s_ptw_rsp_valid <= 1'b0;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // handshake checks on the requester
  a_req_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_ptw_req_valid && m_ptw_req_ready |-> !slot_busy[m_ptw_req_id])
  else $error("hf_tb_ptw: second walk on tag %0d", m_ptw_req_id);

  a_req_translated :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_ptw_req_valid && m_ptw_req_ready |->
      satp[63:60] == `HF_SATP_SV39 || satp[63:60] == `HF_SATP_SV48)
  else $error("hf_tb_ptw: walk requested with satp mode %0d", satp[63:60]);

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_ptw_req_valid))
  else $error("hf_tb_ptw: m_ptw_req_valid unknown");

  a_req_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_ptw_req_valid |-> !$isunknown(
      {m_ptw_req_id, m_ptw_req_vpn}
  ))
  else $error("hf_tb_ptw: walk request payload unknown");

  // a synchronous reset clears a registered valid one cycle late
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !m_ptw_req_valid)
  else $error("hf_tb_ptw: m_ptw_req_valid high in reset");

  // own response
  a_rsp_success_leaf :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_ptw_rsp_valid && s_ptw_rsp_status == `HF_PTW_OK |-> s_ptw_rsp_pte[PTE_V])
  else $error("hf_tb_ptw: successful response without V");

endmodule
