`include "hf_defs.vh"

module hf_itlb (
    input wire clk,
    input wire rst_n,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire lk_valid,
    input wire lk_load,
    input wire [`HF_VA_W-1:0] lk_va,
    output wire lk_hit,
    output wire lk_fault,
    output wire [`HF_XC_W-1:0] lk_cause,
    output wire [`HF_PPN_W-1:0] lk_ppn,
    output wire lk_wait,
    output wire lk_walk_id,
    output wire wk_done,
    output wire wk_done_id,
    output wire wk_done_fault,
    output wire [`HF_XC_W-1:0] wk_done_cause,
    input wire flush_valid,
    input wire flush_addr_valid,
    input wire [`HF_VA_W-1:0] flush_addr,
    input wire flush_asid_valid,
    input wire [`HF_ASID_W-1:0] flush_asid,
    output wire m_ptw_req_valid,
    input wire m_ptw_req_ready,
    output wire m_ptw_req_id,
    output wire [`HF_VPN_W-1:0] m_ptw_req_vpn,
    input wire s_ptw_rsp_valid,
    input wire s_ptw_rsp_id,
    input wire [1:0] s_ptw_rsp_status,
    input wire [1:0] s_ptw_rsp_level,
    input wire [63:0] s_ptw_rsp_pte,
    output wire ev_miss
);

  localparam ENTRIES = `HF_ITLB_ENTRIES;
  localparam IDX_W = 6;
  localparam VPN_W = `HF_VPN_W;
  localparam PPN_W = `HF_PPN_W;
  localparam ASID_W = `HF_ASID_W;
  localparam WALKS = 2;

  localparam PTE_X = 3;
  localparam PTE_U = 4;
  localparam PTE_G = 5;
  localparam PTE_PPN_LSB = 10;

  // entries
  reg [ENTRIES-1:0] valid_reg;
  reg [VPN_W-1:0] vpn_reg[0:ENTRIES-1];
  reg [1:0] level_reg[0:ENTRIES-1];
  reg [ASID_W-1:0] asid_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] global_reg;
  reg [ENTRIES-1:0] sv48_reg;
  reg [ENTRIES-1:0] exec_reg;
  reg [ENTRIES-1:0] user_reg;
  reg [PPN_W-1:0] ppn_reg[0:ENTRIES-1];
  reg [IDX_W-1:0] victim_reg;

  // walks
  reg [WALKS-1:0] walk_busy_reg;
  reg [WALKS-1:0] walk_stale_reg;
  reg [VPN_W-1:0] walk_vpn_reg[0:WALKS-1];
  reg [WALKS-1:0] req_queue_reg;
  reg req_pending_reg;
  reg req_id_reg;
  reg [VPN_W-1:0] req_vpn_reg;
  reg [3+ASID_W:0] space_last_reg;

  // translation mode
  wire [3:0] satp_mode = satp[63:60];
  wire [ASID_W-1:0] satp_asid = satp[59:44];
  wire mode_sv39 = satp_mode == `HF_SATP_SV39;
  wire mode_sv48 = satp_mode == `HF_SATP_SV48;
  wire translate = (priv != `HF_PRIV_M) && (mode_sv39 || mode_sv48);

  // A walk in flight across a change of MODE or ASID may have read the old tables, so
  // it is made stale like an sfence.vma, and a response in the cycle of the change is
  // dropped as well.
  wire space_switch = satp[63:44] != space_last_reg;
  wire walk_drop = flush_valid || space_switch;

  // page number compare at the entry's page size
  function automatic page_match;
    input [VPN_W-1:0] entry_vpn;
    input [1:0] entry_level;
    input [VPN_W-1:0] vpn;
    begin
      page_match = (entry_vpn[35:27] == vpn[35:27]) &&
          (entry_level == 2'd3 || entry_vpn[26:18] == vpn[26:18]) &&
          (entry_level >= 2'd2 || entry_vpn[17:9] == vpn[17:9]) &&
          (entry_level != 2'd0 || entry_vpn[8:0] == vpn[8:0]);
    end
  endfunction

  // lookup
  wire [VPN_W-1:0] lk_vpn = lk_va[`HF_VA_W-1:`HF_PAGE_OFF_W];
  wire canonical = !mode_sv39 || (&lk_va[47:38]) || !(|lk_va[47:38]);

  reg [ENTRIES-1:0] lk_match;
  reg [PPN_W-1:0] hit_ppn;
  reg [1:0] hit_level;
  reg hit_exec;
  reg hit_user;
  integer i;

  always @(*) begin
    hit_ppn   = {PPN_W{1'b0}};
    hit_level = 2'd0;
    hit_exec  = 1'b0;
    hit_user  = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      lk_match[i] = valid_reg[i] && (sv48_reg[i] == mode_sv48) &&
          (global_reg[i] || asid_reg[i] == satp_asid) &&
          page_match(vpn_reg[i], level_reg[i], lk_vpn);
      hit_ppn = hit_ppn | ({PPN_W{lk_match[i]}} & ppn_reg[i]);
      hit_level = hit_level | ({2{lk_match[i]}} & level_reg[i]);
      hit_exec = hit_exec | (lk_match[i] & exec_reg[i]);
      hit_user = hit_user | (lk_match[i] & user_reg[i]);
    end
  end

  wire entry_hit = |lk_match;
  wire perm_fault = !hit_exec || (priv == `HF_PRIV_U && !hit_user) ||
      (priv == `HF_PRIV_S && hit_user);

  reg [PPN_W-1:0] tlb_ppn;
  always @(*) begin
    case (hit_level)
      2'd0: tlb_ppn = hit_ppn;
      2'd1: tlb_ppn = {hit_ppn[31:9], lk_va[20:12]};
      2'd2: tlb_ppn = {hit_ppn[31:18], lk_va[29:12]};
      default: tlb_ppn = {hit_ppn[31:27], lk_va[38:12]};
    endcase
  end

  // walks covering the page
  wire [WALKS-1:0] rsp_now;
  wire [WALKS-1:0] walk_cover;
  genvar w;
  generate
    for (w = 0; w < WALKS; w = w + 1) begin : g_walk
      assign rsp_now[w] = s_ptw_rsp_valid && (s_ptw_rsp_id == w);
      assign walk_cover[w] = walk_busy_reg[w] && !walk_stale_reg[w] && !space_switch &&
          (walk_vpn_reg[w] == lk_vpn);
    end
  endgenerate

  wire cover_any = |walk_cover;
  wire cover_id = walk_cover[1];
  wire slot_free = !(&walk_busy_reg);
  wire free_id = walk_busy_reg[0];
  wire walk_start = lk_valid && translate && canonical && !entry_hit && !cover_any && slot_free;

  // lookup answer
  wire bare_fault = |lk_va[47:44];
  wire answer_hit = !translate || !canonical || entry_hit;
  wire answer_fault = translate ? (!canonical || perm_fault) : bare_fault;
  wire [`HF_XC_W-1:0] answer_cause = translate ? `HF_XC_IPF : `HF_XC_IAF;
  wire [PPN_W-1:0] answer_ppn = translate ? tlb_ppn : lk_va[`HF_PA_W-1:`HF_PAGE_OFF_W];
  // A walk whose response arrives in this cycle still answers with its tag, because
  // wk_done reports it in the next cycle, when the answer is first seen.
  wire answer_wait = translate && canonical && !entry_hit && (cover_any || walk_start);
  wire answer_walk_id = cover_any ? cover_id : free_id;

  // walk response
  wire rsp_stale = walk_drop || walk_stale_reg[s_ptw_rsp_id];
  wire rsp_fill = s_ptw_rsp_valid && !rsp_stale && s_ptw_rsp_status == `HF_PTW_OK;
  wire rsp_fault = s_ptw_rsp_valid && !rsp_stale && s_ptw_rsp_status != `HF_PTW_OK;

  // answer and walk report registers
  reg lk_hit_reg;
  reg lk_fault_reg;
  reg [`HF_XC_W-1:0] lk_cause_reg;
  reg [PPN_W-1:0] lk_ppn_reg;
  reg lk_wait_reg;
  reg lk_walk_id_reg;
  reg wk_done_reg;
  reg wk_done_id_reg;
  reg wk_done_fault_reg;
  reg [`HF_XC_W-1:0] wk_done_cause_reg;
  reg ev_miss_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_hit_reg  <= 1'b0;
      lk_wait_reg <= 1'b0;
    end else if (lk_load) begin
      lk_hit_reg  <= answer_hit;
      lk_wait_reg <= answer_wait;
    end
  end

  always @(posedge clk) begin
    if (lk_load) begin
      lk_fault_reg <= answer_fault;
      lk_cause_reg <= answer_cause;
      lk_ppn_reg <= answer_ppn;
      lk_walk_id_reg <= answer_walk_id;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wk_done_reg <= 1'b0;
      ev_miss_reg <= 1'b0;
    end else begin
      wk_done_reg <= s_ptw_rsp_valid;
      ev_miss_reg <= walk_start;
    end
  end

  always @(posedge clk) begin
    if (s_ptw_rsp_valid) begin
      wk_done_id_reg <= s_ptw_rsp_id;
      wk_done_fault_reg <= rsp_fault;
      wk_done_cause_reg <= (s_ptw_rsp_status == `HF_PTW_AF) ? `HF_XC_IAF : `HF_XC_IPF;
    end
  end

  assign lk_hit = lk_hit_reg;
  assign lk_fault = lk_fault_reg;
  assign lk_cause = lk_cause_reg;
  assign lk_ppn = lk_ppn_reg;
  assign lk_wait = lk_wait_reg;
  assign lk_walk_id = lk_walk_id_reg;
  assign wk_done = wk_done_reg;
  assign wk_done_id = wk_done_id_reg;
  assign wk_done_fault = wk_done_fault_reg;
  assign wk_done_cause = wk_done_cause_reg;

  // fill target
  wire [VPN_W-1:0] fill_vpn = walk_vpn_reg[s_ptw_rsp_id];
  reg [ENTRIES-1:0] fill_match;
  reg [IDX_W-1:0] fill_match_idx;
  reg [IDX_W-1:0] free_idx;
  integer j;

  always @(*) begin
    fill_match_idx = {IDX_W{1'b0}};
    free_idx = {IDX_W{1'b0}};
    for (j = ENTRIES - 1; j >= 0; j = j - 1) begin
      fill_match[j] = valid_reg[j] && (sv48_reg[j] == mode_sv48) &&
          (global_reg[j] || asid_reg[j] == satp_asid) &&
          page_match(vpn_reg[j], level_reg[j], fill_vpn);
      if (fill_match[j]) begin
        fill_match_idx = j[IDX_W-1:0];
      end
      if (!valid_reg[j]) begin
        free_idx = j[IDX_W-1:0];
      end
    end
  end

  wire fill_use_match = |fill_match;
  wire fill_use_free = !(&valid_reg);
  wire [IDX_W-1:0] fill_idx = fill_use_match ? fill_match_idx :
      fill_use_free ? free_idx : victim_reg;

  // sfence.vma selection
  reg [ENTRIES-1:0] flush_hit;
  integer k;

  always @(*) begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      flush_hit[k] = (!flush_addr_valid || page_match(vpn_reg[k], level_reg[k],
                                                      flush_addr[`HF_VA_W-1:`HF_PAGE_OFF_W])) &&
          (!flush_asid_valid || (!global_reg[k] && asid_reg[k] == flush_asid));
    end
  end

  // entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {IDX_W{1'b0}};
    end else begin
      if (flush_valid) begin
        valid_reg <= valid_reg & ~flush_hit;
      end else if (rsp_fill) begin
        valid_reg[fill_idx] <= 1'b1;
        if (!fill_use_match && !fill_use_free) begin
          victim_reg <= (victim_reg == ENTRIES - 1) ? {IDX_W{1'b0}} : victim_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_fill) begin
      vpn_reg[fill_idx] <= fill_vpn;
      level_reg[fill_idx] <= s_ptw_rsp_level;
      asid_reg[fill_idx] <= satp_asid;
      global_reg[fill_idx] <= s_ptw_rsp_pte[PTE_G];
      sv48_reg[fill_idx] <= mode_sv48;
      exec_reg[fill_idx] <= s_ptw_rsp_pte[PTE_X];
      user_reg[fill_idx] <= s_ptw_rsp_pte[PTE_U];
      ppn_reg[fill_idx] <= s_ptw_rsp_pte[PTE_PPN_LSB+PPN_W-1:PTE_PPN_LSB];
    end
  end

  // walk slots and the walker request
  wire [WALKS-1:0] start_slot = walk_start ? (free_id ? 2'b10 : 2'b01) : 2'b00;
  wire req_taken = req_pending_reg && m_ptw_req_ready;
  wire req_free = !req_pending_reg || m_ptw_req_ready;
  wire [WALKS-1:0] req_candidates = req_queue_reg | start_slot;
  wire req_next_id = !req_candidates[0];
  wire req_load = req_free && |req_candidates;

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg <= {WALKS{1'b0}};
      walk_stale_reg <= {WALKS{1'b0}};
      req_queue_reg <= {WALKS{1'b0}};
      req_pending_reg <= 1'b0;
      req_id_reg <= 1'b0;
    end else begin
      for (s = 0; s < WALKS; s = s + 1) begin
        if (start_slot[s]) begin
          walk_busy_reg[s]  <= 1'b1;
          walk_stale_reg[s] <= flush_valid;
        end else begin
          if (rsp_now[s]) begin
            walk_busy_reg[s] <= 1'b0;
          end
          if (walk_drop) begin
            walk_stale_reg[s] <= 1'b1;
          end
        end
      end
      if (req_load) begin
        req_pending_reg <= 1'b1;
        req_id_reg <= req_next_id;
        req_queue_reg <= req_candidates & ~(req_next_id ? 2'b10 : 2'b01);
      end else begin
        req_queue_reg <= req_candidates;
        if (req_taken) begin
          req_pending_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || space_switch) begin
      space_last_reg <= satp[63:44];
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      walk_vpn_reg[free_id] <= lk_vpn;
    end
    if (req_load) begin
      req_vpn_reg <= start_slot[req_next_id] ? lk_vpn : walk_vpn_reg[req_next_id];
    end
  end

  assign m_ptw_req_valid = req_pending_reg && rst_n;
  assign m_ptw_req_id = req_id_reg;
  assign m_ptw_req_vpn = req_vpn_reg;
  assign ev_miss = ev_miss_reg;

  // satp PPN, page offsets and the PTE bits other than X, U, G and PPN[31:0]
  wire unused_ok = &{1'b0, satp[43:0], s_ptw_rsp_pte[63:42], s_ptw_rsp_pte[9:6],
      s_ptw_rsp_pte[2:0], lk_va[11:0], flush_addr[11:0]};

endmodule
