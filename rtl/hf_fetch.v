`include "hf_defs.vh"

module hf_fetch (
    input wire clk,
    input wire rst_n,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire fq_valid,
    output wire fq_ready,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire [`HF_VA_W-1:0] fq_start_pc,
    input wire fq_va_bad,
    input wire [`HF_OFF_W-1:0] fq_end,
    input wire fq_taken,
    input wire [`HF_VA_W-1:0] fq_target,
    input wire fq_way_valid,
    input wire [1:0] fq_way,
    input wire pf_valid,
    input wire [`HF_VA_W-1:0] pf_start_pc,
    output wire pf_ready,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    output wire hw_valid,
    output wire [`HF_FTQ_PTR_W-1:0] hw_ptr,
    output wire [1:0] hw_way,
    output wire fp_valid,
    input wire fp_ready,
    output wire [`HF_FTQ_PTR_W-1:0] fp_ptr,
    output wire [`HF_VA_W-1:0] fp_pc,
    output wire [`HF_WIN_BYTES*8-1:0] fp_data,
    output wire fp_fault,
    output wire [`HF_XC_W-1:0] fp_cause,
    output wire [`HF_OFF_W-1:0] fp_end,
    output wire fp_taken,
    output wire [`HF_VA_W-1:0] fp_target,
    output wire fp_skip,
    output wire [`HF_VA_W-1:0] uc_lk_va,
    output wire [`HF_OFF_W-1:0] uc_lk_end,
    input wire uc_lk_hit,
    input wire [`HF_UC_WAY_W-1:0] uc_lk_way,
    input wire uc_lk_pair,
    input wire [`HF_UC_WAY_W-1:0] uc_lk_pair_way,
    output wire uc_rd_valid,
    output wire [`HF_UC_SET_W-1:0] uc_rd_set,
    output wire [`HF_UC_WAY_W-1:0] uc_rd_way,
    output wire uc_rd_pair,
    output wire [`HF_UC_WAY_W-1:0] uc_rd_pair_way,
    output wire [`HF_VA_W-1:0] uc_if2_va,
    input wire uc_cmp_ok,
    output wire uc_take,
    output wire [`HF_FTQ_PTR_W-1:0] uc_take_ptr,
    output wire [`HF_OFF_W-1:0] uc_take_end,
    output wire uc_head_skip,
    output wire outq_busy,
    input wire uc_busy,
    input wire uc_pop,
    input wire uc_fail,
    input wire uc_dangle,
    input wire fence_hold,
    input wire ic_inv_all,
    input wire ic_nofill_all,
    input wire tlb_flush_valid,
    input wire tlb_flush_addr_valid,
    input wire [`HF_VA_W-1:0] tlb_flush_addr,
    input wire tlb_flush_asid_valid,
    input wire [`HF_ASID_W-1:0] tlb_flush_asid,
    input wire [31:0] cfg_ctrl,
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
    output wire [`HF_EV_W-1:0] events
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam XC_W = `HF_XC_W;
  localparam WIN_W = `HF_WIN_BYTES * 8;
  localparam PPN_W = `HF_PPN_W;
  localparam ID_W = `HF_AXI_ID_W;
  localparam WAYS = `HF_IC_WAYS;
  localparam WIN_MSB = VA_W - `HF_WIN_OFF_W - 1;
  localparam SETS = `HF_IC_SETS;
  localparam NL_LINES = SETS * `HF_IC_WAYS;

  // fetch buffer
  localparam FB_DEPTH = 4;
  localparam FB_W = 2;
  localparam EPOCH_W = 2;

  // block status in the fetch buffer
  localparam [1:0] ST_READY = 2'd0;
  localparam [1:0] ST_WAIT_TLB = 2'd1;
  localparam [1:0] ST_WAIT_MISS = 2'd2;
  localparam [1:0] ST_FAULT = 2'd3;

  localparam OUT_DEPTH = 4;
  localparam OUT_W = 2 * VA_W + WIN_W + XC_W + OFF_W + 3;
  localparam UC_WAY_W = `HF_UC_WAY_W;
  localparam UC_SET_W = `HF_UC_SET_W;

  wire way_pred_en = cfg_ctrl[`HF_CTRL_WAYPRED_EN];
  wire [3:0] satp_mode = satp[63:60];
  wire translate = (priv != `HF_PRIV_M) &&
      (satp_mode == `HF_SATP_SV39 || satp_mode == `HF_SATP_SV48);

  // redirect kill by ftq age
  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // fetch buffer state
  reg [FB_W-1:0] fb_head_reg;
  reg [2:0] fb_count_reg;
  reg [2:0] fb_issue_reg;
  reg [PTR_W-1:0] fb_ptr_reg[0:FB_DEPTH-1];
  reg [VA_W-1:0] fb_va_reg[0:FB_DEPTH-1];
  reg [OFF_W-1:0] fb_end_reg[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] fb_taken_reg;
  reg [VA_W-1:0] fb_target_reg[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] fb_way_valid_reg;
  reg [FB_DEPTH-1:0] fb_way_known_reg;
  reg [1:0] fb_way_reg[0:FB_DEPTH-1];
  reg [1:0] fb_status_reg[0:FB_DEPTH-1];
  reg [ID_W-1:0] fb_wait_id_reg[0:FB_DEPTH-1];
  reg [XC_W-1:0] fb_cause_reg[0:FB_DEPTH-1];
  reg [EPOCH_W-1:0] fb_epoch_reg[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] fb_no_uc_reg;

  // IF1
  reg if1_valid_reg;
  reg [FB_W-1:0] if1_slot_reg;
  reg [EPOCH_W-1:0] if1_epoch_reg;
  reg [PTR_W-1:0] if1_ptr_reg;
  reg [VA_W-1:0] if1_va_reg;
  reg if1_one_way_reg;
  reg [1:0] if1_way_reg;
  reg if1_fault_reg;
  reg [XC_W-1:0] if1_cause_reg;
  reg if1_uc_reg;
  reg [UC_WAY_W-1:0] if1_uc_way_reg;
  reg if1_uc_pair_reg;
  reg [UC_WAY_W-1:0] if1_uc_pair_way_reg;

  // IF2
  reg if2_valid_reg;
  reg [FB_W-1:0] if2_slot_reg;
  reg [EPOCH_W-1:0] if2_epoch_reg;
  reg [PTR_W-1:0] if2_ptr_reg;
  reg [VA_W-1:0] if2_va_reg;
  reg if2_fault_reg;
  reg [XC_W-1:0] if2_cause_reg;
  reg if2_tlb_hit_reg;
  reg if2_tlb_fault_reg;
  reg [XC_W-1:0] if2_tlb_cause_reg;
  reg [PPN_W-1:0] if2_tlb_ppn_reg;
  reg if2_tlb_wait_reg;
  reg if2_tlb_walk_reg;
  reg if2_uc_reg;

  // last block delivered, for straddles across the two paths
  reg dl_valid_reg;
  reg dl_uc_reg;
  reg dl_dangle_reg;
  reg dl_taken_reg;
  reg [WIN_MSB:0] dl_next_win_reg;
  reg [PTR_W-1:0] dl_ptr_reg;

  // way prediction state
  reg last_valid_reg;
  reg [WIN_MSB:0] last_next_win_reg;
  reg last_taken_reg;
  reg [7:0] last_set_reg;
  reg last_way_valid_reg;
  reg [1:0] last_way_reg;
  reg del_valid_reg;
  reg [WIN_MSB:0] del_next_win_reg;
  reg del_taken_reg;
  reg [7:0] del_set_reg;
  reg [1:0] del_way_reg;
  reg [NL_LINES-1:0] nl_valid_reg;
  reg [1:0] nl_way_reg[0:NL_LINES-1];
  reg [SETS-1:0] set_valid_reg;
  reg [1:0] set_way_reg[0:SETS-1];

  // itlb and icache
  wire tlb_hit;
  wire tlb_fault;
  wire [XC_W-1:0] tlb_cause;
  wire [PPN_W-1:0] tlb_ppn;
  wire tlb_wait;
  wire tlb_walk_id;
  wire wk_done;
  wire wk_done_id;
  wire wk_done_fault;
  wire [XC_W-1:0] wk_done_cause;
  wire tlb_ev_miss;
  wire ic_rd_valid;
  wire ic_rd_ready;
  wire [WAYS-1:0] ic_rd_ways;
  wire ic_cmp_valid;
  wire ic_cmp_hit;
  wire [1:0] ic_cmp_way;
  wire ic_cmp_way_read;
  wire [WIN_W-1:0] ic_cmp_data;
  wire ic_cmp_wait;
  wire [ID_W-1:0] ic_cmp_id;
  wire ic_cmp_alloc;
  wire ic_fl_valid;
  wire [ID_W-1:0] ic_fl_id;
  wire ic_fl_install;
  wire [1:0] ic_fl_way;
  wire ic_fl_error;

  // IF2 outcome
  // A slot's epoch changes on every allocation, so a copy of an older block that
  // is still in IF1 or IF2 after its slot was reused is ignored.
  wire [FB_W-1:0] if2_offset = if2_slot_reg - fb_head_reg;
  wire if2_live = if2_valid_reg && ({1'b0, if2_offset} < fb_count_reg) &&
      fb_epoch_reg[if2_slot_reg] == if2_epoch_reg && !dropped(
      if2_ptr_reg
  ) && !fence_hold;
  wire if2_ic = !if2_uc_reg;
  wire if2_tlb_ok = if2_tlb_hit_reg && !if2_tlb_fault_reg;
  wire if2_fault = if2_ic && (if2_fault_reg || (if2_tlb_hit_reg && if2_tlb_fault_reg));
  wire [XC_W-1:0] if2_fault_cause = if2_fault_reg ? if2_cause_reg : if2_tlb_cause_reg;
  wire if2_data_ok = if2_ic && !if2_fault && if2_tlb_ok && ic_cmp_hit && ic_cmp_way_read;
  wire if2_way_miss = if2_ic && !if2_fault && if2_tlb_ok && ic_cmp_hit && !ic_cmp_way_read;

  // While the micro-op cache delivery stage holds the head, the block behind it may
  // only follow it into that stage, in the cycle the head leaves.
  wire [FB_W-1:0] head_after = fb_head_reg + 1'b1;
  wire if2_turn = uc_busy ? uc_pop && if2_slot_reg == head_after : if2_slot_reg == fb_head_reg;
  wire deliver = if2_live && if2_turn && !uc_busy && (if2_fault || if2_data_ok);
  // a copy issued before the delivery stage failed this block must not enter it again
  wire uc_take_now = if2_live && if2_uc_reg && if2_turn && uc_cmp_ok && !fb_no_uc_reg[if2_slot_reg];
  wire next_wait = if2_live && uc_busy && !uc_pop && !uc_fail && if2_slot_reg == head_after;
  wire head_fail = (if2_live && if2_turn && !deliver && !uc_take_now) || next_wait;
  wire pop = deliver || uc_pop;
  wire head_held = uc_busy && !uc_pop && !uc_fail;

  // IF1 progress
  wire if1_kill = dropped(if1_ptr_reg) || fence_hold;
  wire if1_read = if1_valid_reg && !if1_fault_reg && !if1_kill && !if1_uc_reg;
  wire if1_hold = if1_read && !ic_rd_ready;
  wire if1_advance = if1_valid_reg && !if1_hold;
  // a head block that hit in a way it did not read goes straight back to IF1
  wire replay_now = head_fail && if2_way_miss && !if1_hold;

  // IF0 selection
  wire [FB_W-1:0] issue_slot = fb_head_reg + fb_issue_reg[FB_W-1:0];
  wire issue_status_ok = fb_status_reg[issue_slot] == ST_READY ||
      fb_status_reg[issue_slot] == ST_FAULT;
  wire fb_candidate = fb_issue_reg < fb_count_reg && issue_status_ok && !dropped(
      fb_ptr_reg[issue_slot]
  );
  wire [2:0] out_count;
  wire [3:0] in_flight = {1'b0, out_count} + {3'd0, if1_valid_reg} + {3'd0, if2_valid_reg};
  wire can_issue = rst_n && !fence_hold && !if1_hold && !replay_now && in_flight < OUT_DEPTH;
  assign fq_ready = rst_n && !fence_hold && fb_count_reg < FB_DEPTH;
  wire new_alloc = fq_valid && fq_ready;
  wire issue_fb = can_issue && fb_candidate;
  // The FTQ already presents a surviving block in a redirect cycle, so the new
  // block is not checked against rd_*.
  wire issue_new = can_issue && !fb_candidate && new_alloc;
  wire streaming = fb_issue_reg == fb_count_reg;

  // predicted way of a new block
  wire seq_block = last_valid_reg && !last_taken_reg &&
      fq_start_pc[VA_W-1:`HF_WIN_OFF_W] == last_next_win_reg;
  wire same_line = fq_start_pc[`HF_WIN_OFF_W];
  wire [9:0] nl_index = {last_set_reg, last_way_reg};
  wire nl_hit = nl_valid_reg[nl_index];
  wire seq_way_valid = seq_block && last_way_valid_reg && (same_line || nl_hit);
  wire [1:0] seq_way = same_line ? last_way_reg : nl_way_reg[nl_index];
  wire [7:0] new_set = fq_start_pc[13:6];
  wire set_hit = set_valid_reg[new_set];
  wire new_way_valid = fq_way_valid || seq_way_valid || set_hit;
  wire [1:0] new_way = fq_way_valid ? fq_way : seq_way_valid ? seq_way : set_way_reg[new_set];
  wire [XC_W-1:0] bad_cause = translate ? `HF_XC_IPF : `HF_XC_IAF;

  // micro-op cache lookup of the block about to issue
  assign uc_lk_va  = fb_candidate ? fb_va_reg[issue_slot] : fq_start_pc;
  assign uc_lk_end = fb_candidate ? fb_end_reg[issue_slot] : fq_end;
  wire uc_allowed = fb_candidate ? !fb_no_uc_reg[issue_slot] &&
      fb_status_reg[issue_slot] == ST_READY : !fq_va_bad;
  wire issue_uc = uc_lk_hit && uc_allowed;

  // fetch buffer update
  reg [2:0] survive;
  reg fb_alive;
  reg [FB_W-1:0] fb_slot;
  integer i;

  always @(*) begin
    survive  = 3'd0;
    fb_alive = 1'b1;
    for (i = 0; i < FB_DEPTH; i = i + 1) begin
      fb_slot  = fb_head_reg + i[FB_W-1:0];
      fb_alive = fb_alive && (i < fb_count_reg) && !dropped(fb_ptr_reg[fb_slot]);
      if (fb_alive) begin
        survive = survive + 3'd1;
      end
    end
  end

  wire [2:0] kept = fence_hold ? 3'd0 : survive - {2'd0, pop};
  wire [FB_W-1:0] head_next = fb_head_reg + {{(FB_W - 1) {1'b0}}, pop};
  wire [FB_W-1:0] alloc_slot = head_next + kept[FB_W-1:0];
  wire [2:0] issue_a = uc_fail ? 3'd0 : head_fail ?
      {2'd0, pop} + {2'd0, head_held} + {2'd0, replay_now} : fb_issue_reg + {2'd0, issue_fb};
  wire [2:0] issue_b = fence_hold ? 3'd0 : (issue_a < survive ? issue_a : survive);
  wire [2:0] issue_c = issue_b + {2'd0, issue_new && streaming && !head_fail && !uc_fail};
  wire [2:0] issue_d = (pop && issue_c != 3'd0) ? issue_c - 3'd1 : issue_c;

  always @(posedge clk) begin
    if (!rst_n) begin
      fb_head_reg  <= {FB_W{1'b0}};
      fb_count_reg <= 3'd0;
      fb_issue_reg <= 3'd0;
    end else begin
      fb_head_reg  <= head_next;
      fb_count_reg <= kept + {2'd0, new_alloc};
      fb_issue_reg <= issue_d;
    end
  end

  // status of each buffered block
  integer s;
  reg [1:0] st_next[0:FB_DEPTH-1];
  reg [ID_W-1:0] st_id[0:FB_DEPTH-1];
  reg [XC_W-1:0] st_cause[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] st_known;
  reg [1:0] st_way[0:FB_DEPTH-1];
  reg [FB_DEPTH-1:0] st_no_uc;
  reg [FB_DEPTH-1:0] st_load;

  always @(*) begin
    for (s = 0; s < FB_DEPTH; s = s + 1) begin
      st_next[s] = fb_status_reg[s];
      st_id[s] = fb_wait_id_reg[s];
      st_cause[s] = fb_cause_reg[s];
      st_known[s] = fb_way_known_reg[s];
      st_way[s] = fb_way_reg[s];
      st_no_uc[s] = fb_no_uc_reg[s];
      st_load[s] = 1'b0;

      // a block the micro-op cache could not deliver goes through the icache next time
      if ((if2_live && if2_uc_reg && !uc_cmp_ok && if2_slot_reg == s[FB_W-1:0]) ||
          (uc_fail && fb_head_reg == s[FB_W-1:0])) begin
        st_no_uc[s] = 1'b1;
        st_load[s]  = 1'b1;
      end

      // IF2 result
      if (if2_live && if2_ic && !deliver && if2_slot_reg == s[FB_W-1:0]) begin
        st_load[s] = 1'b1;
        if (if2_fault) begin
          st_next[s]  = ST_FAULT;
          st_cause[s] = if2_fault_cause;
        end else if (!if2_tlb_hit_reg) begin
          st_next[s] = if2_tlb_wait_reg ? ST_WAIT_TLB : ST_READY;
          st_id[s]   = {{(ID_W - 1) {1'b0}}, if2_tlb_walk_reg};
        end else if (ic_cmp_hit) begin
          st_next[s]  = ST_READY;
          st_known[s] = 1'b1;
          st_way[s]   = ic_cmp_way;
        end else begin
          st_next[s] = ic_cmp_wait ? ST_WAIT_MISS : ST_READY;
          st_id[s]   = ic_cmp_id;
        end
      end

      // wake-ups
      if (st_next[s] == ST_WAIT_TLB && wk_done && st_id[s][0] == wk_done_id) begin
        st_load[s]  = 1'b1;
        st_next[s]  = wk_done_fault ? ST_FAULT : ST_READY;
        st_cause[s] = wk_done_cause;
      end
      if (st_next[s] == ST_WAIT_MISS && ic_fl_valid && st_id[s] == ic_fl_id) begin
        st_load[s]  = 1'b1;
        st_next[s]  = ic_fl_error ? ST_FAULT : ST_READY;
        st_cause[s] = `HF_XC_IAF;
        if (ic_fl_install) begin
          st_known[s] = 1'b1;
          st_way[s]   = ic_fl_way;
        end
      end

      // allocation
      if (new_alloc && alloc_slot == s[FB_W-1:0]) begin
        st_load[s]  = 1'b1;
        st_next[s]  = fq_va_bad ? ST_FAULT : ST_READY;
        st_cause[s] = bad_cause;
        st_known[s] = 1'b0;
        st_way[s]   = new_way;
        st_no_uc[s] = 1'b0;
      end
    end
  end

  integer t;
  always @(posedge clk) begin
    for (t = 0; t < FB_DEPTH; t = t + 1) begin
      if (st_load[t]) begin
        fb_status_reg[t] <= st_next[t];
        fb_wait_id_reg[t] <= st_id[t];
        fb_cause_reg[t] <= st_cause[t];
        fb_way_known_reg[t] <= st_known[t];
        fb_way_reg[t] <= st_way[t];
        fb_no_uc_reg[t] <= st_no_uc[t];
      end
      if (new_alloc && alloc_slot == t[FB_W-1:0]) begin
        fb_epoch_reg[t] <= fb_epoch_reg[t] + 1'b1;
        fb_ptr_reg[t] <= fq_ptr;
        fb_va_reg[t] <= fq_start_pc;
        fb_end_reg[t] <= fq_end;
        fb_taken_reg[t] <= fq_taken;
        fb_target_reg[t] <= fq_target;
        fb_way_valid_reg[t] <= new_way_valid;
      end else if (st_known[t]) begin
        fb_way_valid_reg[t] <= 1'b1;
      end
    end
  end

  // IF0 to IF1
  always @(posedge clk) begin
    if (!rst_n) begin
      if1_valid_reg <= 1'b0;
    end else if (replay_now) begin
      if1_valid_reg <= 1'b1;
    end else if (issue_fb || issue_new) begin
      if1_valid_reg <= 1'b1;
    end else if (!if1_hold) begin
      if1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (replay_now) begin
      if1_slot_reg <= if2_slot_reg;
      if1_epoch_reg <= if2_epoch_reg;
      if1_ptr_reg <= if2_ptr_reg;
      if1_va_reg <= if2_va_reg;
      if1_one_way_reg <= 1'b1;
      if1_way_reg <= ic_cmp_way;
      if1_fault_reg <= 1'b0;
      if1_cause_reg <= if2_cause_reg;
      if1_uc_reg <= 1'b0;
    end else if (issue_fb) begin
      if1_slot_reg <= issue_slot;
      if1_epoch_reg <= fb_epoch_reg[issue_slot];
      if1_ptr_reg <= fb_ptr_reg[issue_slot];
      if1_va_reg <= fb_va_reg[issue_slot];
      if1_one_way_reg <= fb_way_valid_reg[issue_slot] &&
          (fb_way_known_reg[issue_slot] || way_pred_en);
      if1_way_reg <= fb_way_reg[issue_slot];
      if1_fault_reg <= fb_status_reg[issue_slot] == ST_FAULT;
      if1_cause_reg <= fb_cause_reg[issue_slot];
      if1_uc_reg <= issue_uc;
    end else if (issue_new) begin
      if1_slot_reg <= alloc_slot;
      if1_epoch_reg <= fb_epoch_reg[alloc_slot] + 1'b1;
      if1_ptr_reg <= fq_ptr;
      if1_va_reg <= fq_start_pc;
      if1_one_way_reg <= new_way_valid && way_pred_en;
      if1_way_reg <= new_way;
      if1_fault_reg <= fq_va_bad;
      if1_cause_reg <= bad_cause;
      if1_uc_reg <= issue_uc;
    end
  end

  always @(posedge clk) begin
    if ((issue_fb || issue_new) && !replay_now && issue_uc) begin
      if1_uc_way_reg <= uc_lk_way;
      if1_uc_pair_reg <= uc_lk_pair;
      if1_uc_pair_way_reg <= uc_lk_pair_way;
    end
  end

  // last allocated block
  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else if (new_alloc) begin
      last_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (new_alloc) begin
      last_next_win_reg <= fq_start_pc[VA_W-1:`HF_WIN_OFF_W] + 1'b1;
      last_taken_reg <= fq_taken;
      last_set_reg <= fq_start_pc[13:6];
      last_way_valid_reg <= new_way_valid;
      last_way_reg <= new_way;
    end
  end

  // IF1 lookup and array read
  assign ic_rd_valid = if1_read;
  assign ic_rd_ways = if1_one_way_reg ? (4'b0001 << if1_way_reg) : 4'b1111;

  // micro-op cache data read in place of the icache and ITLB
  assign uc_rd_valid = if1_valid_reg && if1_uc_reg && !if1_kill;
  assign uc_rd_set = if1_va_reg[UC_SET_W+`HF_WIN_OFF_W-1:`HF_WIN_OFF_W];
  assign uc_rd_way = if1_uc_way_reg;
  assign uc_rd_pair = if1_uc_pair_reg;
  assign uc_rd_pair_way = if1_uc_pair_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      if2_valid_reg <= 1'b0;
    end else begin
      if2_valid_reg <= if1_advance && !if1_kill;
    end
  end

  always @(posedge clk) begin
    if (if1_advance) begin
      if2_slot_reg <= if1_slot_reg;
      if2_epoch_reg <= if1_epoch_reg;
      if2_ptr_reg <= if1_ptr_reg;
      if2_va_reg <= if1_va_reg;
      if2_fault_reg <= if1_fault_reg;
      if2_cause_reg <= if1_cause_reg;
      if2_uc_reg <= if1_uc_reg;
    end
    if (if1_advance && !if1_uc_reg) begin
      if2_tlb_hit_reg   <= tlb_hit;
      if2_tlb_fault_reg <= tlb_fault;
      if2_tlb_cause_reg <= tlb_cause;
      if2_tlb_ppn_reg   <= tlb_ppn;
      if2_tlb_wait_reg  <= tlb_wait;
      if2_tlb_walk_reg  <= tlb_walk_id;
    end
  end

  // IF2 compare and delivery
  assign ic_cmp_valid = if2_live && if2_ic && !if2_fault_reg && if2_tlb_ok;

  // hand-over to the micro-op cache delivery stage
  assign uc_if2_va = if2_va_reg;
  assign uc_take = uc_take_now;
  assign uc_take_ptr = if2_ptr_reg;
  assign uc_take_end = fb_end_reg[if2_slot_reg];
  assign outq_busy = out_count != 3'd0;

  // straddle continuation after a block from the micro-op cache
  wire [VA_W-1:0] head_va = fb_va_reg[fb_head_reg];
  wire head_seq = dl_valid_reg && !dl_taken_reg && head_va[VA_W-1:`HF_WIN_OFF_W] == dl_next_win_reg &&
      head_va[`HF_WIN_OFF_W-1:0] == {`HF_WIN_OFF_W{1'b0}};
  wire head_skip = head_seq && dl_uc_reg && dl_dangle_reg;
  assign uc_head_skip = head_skip;

  wire [PTR_W-1:0] head_ptr = fb_ptr_reg[fb_head_reg];
  wire dl_cut = rd_valid && (dropped(dl_ptr_reg) || rd_ptr == dl_ptr_reg);
  wire dl_new_cut = rd_valid && (dropped(head_ptr) || rd_ptr == head_ptr);

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      dl_valid_reg <= 1'b0;
    end else if (pop) begin
      dl_valid_reg <= !dl_new_cut;
    end else if (dl_cut) begin
      dl_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      dl_uc_reg <= uc_pop;
      dl_dangle_reg <= uc_pop && uc_dangle;
      dl_taken_reg <= fb_taken_reg[fb_head_reg];
      dl_next_win_reg <= head_va[VA_W-1:`HF_WIN_OFF_W] + 1'b1;
      dl_ptr_reg <= head_ptr;
    end
  end

  wire [FB_W-1:0] if2_slot = if2_slot_reg;
  wire [OUT_W-1:0] out_entry = {
    head_skip,
    if2_va_reg,
    if2_fault ? {WIN_W{1'b0}} : ic_cmp_data,
    if2_fault,
    if2_fault ? if2_fault_cause : {XC_W{1'b0}},
    fb_end_reg[if2_slot],
    fb_taken_reg[if2_slot],
    fb_target_reg[if2_slot]
  };

  wire [OUT_W-1:0] head_entry;
  wire out_head_valid;

  hf_fetch_outq #(
      .ENTRY_W(OUT_W)
  ) u_outq (
      .clk(clk),
      .rst_n(rst_n),
      .flush(fence_hold),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .push(deliver),
      .push_entry(out_entry),
      .push_ptr(if2_ptr_reg),
      .count(out_count),
      .head_valid(out_head_valid),
      .pop(fp_ready),
      .head_entry(head_entry),
      .head_ptr(fp_ptr)
  );

  assign fp_valid = out_head_valid;
  assign {fp_skip, fp_pc, fp_data, fp_fault, fp_cause, fp_end, fp_taken, fp_target} = head_entry;

  assign hw_valid = deliver && !if2_fault;
  assign hw_ptr = if2_ptr_reg;
  assign hw_way = ic_cmp_way;

  // next-line way table
  wire del_seq = del_valid_reg && !del_taken_reg &&
      if2_va_reg[VA_W-1:`HF_WIN_OFF_W] == del_next_win_reg && !if2_va_reg[`HF_WIN_OFF_W];
  wire nl_write = hw_valid && del_seq;
  wire [9:0] nl_write_index = {del_set_reg, del_way_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      nl_valid_reg  <= {NL_LINES{1'b0}};
      del_valid_reg <= 1'b0;
    end else begin
      if (nl_write) begin
        nl_valid_reg[nl_write_index] <= 1'b1;
      end
      if (deliver) begin
        del_valid_reg <= !if2_fault;
      end else if (uc_pop) begin
        del_valid_reg <= 1'b0;
      end
    end
  end

  // last hit way of each set
  wire [7:0] hw_set = if2_va_reg[13:6];

  always @(posedge clk) begin
    if (!rst_n) begin
      set_valid_reg <= {SETS{1'b0}};
    end else if (hw_valid) begin
      set_valid_reg[hw_set] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (hw_valid) begin
      set_way_reg[hw_set] <= ic_cmp_way;
    end
    if (nl_write) begin
      nl_way_reg[nl_write_index] <= ic_cmp_way;
    end
    if (deliver) begin
      del_next_win_reg <= if2_va_reg[VA_W-1:`HF_WIN_OFF_W] + 1'b1;
      del_taken_reg <= fb_taken_reg[if2_slot];
      del_set_reg <= if2_va_reg[13:6];
      del_way_reg <= ic_cmp_way;
    end
  end

  // prefetch probes use the lookup and tag port in cycles without a demand read
  wire pf_probe_valid;
  wire [VA_W-1:0] pf_probe_va;
  wire pf_cmp_probe;
  wire pf_cmp_valid;
  wire [PPN_W-1:0] pf_cmp_tag;
  wire ic_pf_room;
  wire ic_ev_pf_issue;
  wire ic_ev_pf_used;
  wire ic_ev_pf_evict;
  wire ic_ev_pf_drop;
  wire [VA_W-1:0] tlb_lk_va = if1_read ? if1_va_reg : pf_probe_va;

  hf_prefetch u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cfg_ctrl[`HF_CTRL_PREFETCH_EN]),
      .stop(rd_valid || fence_hold),
      .fq_valid(pf_valid),
      .fq_start_pc(pf_start_pc),
      .fq_ready(pf_ready),
      .port_free(!ic_rd_valid && ic_rd_ready),
      .room(ic_pf_room),
      .lk_hit(tlb_hit),
      .lk_fault(tlb_fault),
      .lk_ppn(tlb_ppn),
      .wk_done(wk_done),
      .probe_valid(pf_probe_valid),
      .probe_va(pf_probe_va),
      .cmp_probe(pf_cmp_probe),
      .cmp_valid(pf_cmp_valid),
      .cmp_tag(pf_cmp_tag)
  );

  // A block woken by an install keeps its miss buffer, which answers its next read,
  // until the block leaves the fetch buffer or waits for something else.
  reg [FB_DEPTH-1:0] fb_filled_reg;
  reg [`HF_IC_MSHR-1:0] ic_hold;
  integer h;

  always @(posedge clk) begin
    for (h = 0; h < FB_DEPTH; h = h + 1) begin
      if (!rst_n || (new_alloc && alloc_slot == h[FB_W-1:0])) begin
        fb_filled_reg[h] <= 1'b0;
      end else if (fb_status_reg[h] == ST_WAIT_MISS) begin
        fb_filled_reg[h] <= ic_fl_valid && ic_fl_install && fb_wait_id_reg[h] == ic_fl_id;
      end else if (fb_status_reg[h] != ST_READY) begin
        fb_filled_reg[h] <= 1'b0;
      end
    end
  end

  always @(*) begin
    ic_hold = {`HF_IC_MSHR{1'b0}};
    for (h = 0; h < FB_DEPTH; h = h + 1) begin
      if (fb_filled_reg[h] && fb_status_reg[h] == ST_READY &&
          {1'b0, h[FB_W-1:0] - fb_head_reg} < fb_count_reg) begin
        ic_hold[fb_wait_id_reg[h]] = 1'b1;
      end
    end
  end

  hf_itlb u_itlb (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .lk_valid(if1_read),
      .lk_va(tlb_lk_va),
      .lk_hit(tlb_hit),
      .lk_fault(tlb_fault),
      .lk_cause(tlb_cause),
      .lk_ppn(tlb_ppn),
      .lk_wait(tlb_wait),
      .lk_walk_id(tlb_walk_id),
      .wk_done(wk_done),
      .wk_done_id(wk_done_id),
      .wk_done_fault(wk_done_fault),
      .wk_done_cause(wk_done_cause),
      .flush_valid(tlb_flush_valid),
      .flush_addr_valid(tlb_flush_addr_valid),
      .flush_addr(tlb_flush_addr),
      .flush_asid_valid(tlb_flush_asid_valid),
      .flush_asid(tlb_flush_asid),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(s_ptw_rsp_valid),
      .s_ptw_rsp_id(s_ptw_rsp_id),
      .s_ptw_rsp_status(s_ptw_rsp_status),
      .s_ptw_rsp_level(s_ptw_rsp_level),
      .s_ptw_rsp_pte(s_ptw_rsp_pte),
      .ev_miss(tlb_ev_miss)
  );

  hf_icache u_icache (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(ic_rd_valid || pf_probe_valid),
      .rd_ready(ic_rd_ready),
      .rd_set(tlb_lk_va[13:6]),
      .rd_half(tlb_lk_va[`HF_WIN_OFF_W]),
      .rd_ways(ic_rd_ways),
      .rd_probe(!ic_rd_valid),
      .pf_room(ic_pf_room),
      .cmp_valid(pf_cmp_probe ? pf_cmp_valid : ic_cmp_valid),
      .cmp_tag(pf_cmp_probe ? pf_cmp_tag : if2_tlb_ppn_reg),
      .cmp_hit(ic_cmp_hit),
      .cmp_way(ic_cmp_way),
      .cmp_way_read(ic_cmp_way_read),
      .cmp_data(ic_cmp_data),
      .cmp_wait(ic_cmp_wait),
      .cmp_id(ic_cmp_id),
      .cmp_alloc(ic_cmp_alloc),
      .fl_valid(ic_fl_valid),
      .fl_id(ic_fl_id),
      .fl_install(ic_fl_install),
      .fl_way(ic_fl_way),
      .fl_error(ic_fl_error),
      .hold(ic_hold),
      .ev_pf_issue(ic_ev_pf_issue),
      .ev_pf_used(ic_ev_pf_used),
      .ev_pf_evict(ic_ev_pf_evict),
      .ev_pf_drop(ic_ev_pf_drop),
      .inv_all(ic_inv_all),
      .nofill_all(ic_nofill_all),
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
      .m_axi_rlast(m_axi_rlast)
  );

  // events
  wire ic_read = ic_rd_valid && ic_rd_ready;
  reg [`HF_EV_W-1:0] ev;
  always @(*) begin
    ev = {`HF_EV_W{1'b0}};
    ev[`HF_EVF_BLOCK] = new_alloc;
    ev[`HF_EVF_IC_ACCESS] = ic_read;
    ev[`HF_EVF_IC_MISS] = ic_cmp_alloc;
    ev[`HF_EVF_WAY1] = ic_read && if1_one_way_reg;
    ev[`HF_EVF_WAY4] = ic_read && !if1_one_way_reg;
    ev[`HF_EVF_TLB_MISS] = tlb_ev_miss;
    ev[`HF_EVF_WAY_REPLAY] = head_fail && if2_way_miss;
    ev[`HF_EVF_UC_MISS] = deliver && cfg_ctrl[`HF_CTRL_UC_EN];
    ev[`HF_EVF_PF_ISSUE] = ic_ev_pf_issue;
    ev[`HF_EVF_PF_USED] = ic_ev_pf_used;
    ev[`HF_EVF_PF_EVICT] = ic_ev_pf_evict;
    ev[`HF_EVF_PF_DROP] = ic_ev_pf_drop;
    ev[`HF_EVF_MISS_STALL] = fb_count_reg != 3'd0 && fb_status_reg[fb_head_reg] == ST_WAIT_MISS;
  end
  assign events = ev;

  wire unused_ok = &{1'b0, cfg_ctrl, satp[59:0]};

endmodule
