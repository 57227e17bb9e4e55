`timescale 1ns / 1ps
`include "hf_defs.vh"

module tb_fetch;

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam WATCHDOG = 20000;
  localparam WIN = `HF_WIN_BYTES;
  localparam PARCELS = `HF_PARCELS;
  localparam OFF_W = `HF_OFF_W;
  // blocks of one window each that cover eight lines
  localparam LINE_BLOCKS = 512 / WIN;
  // address step between lines of the same set
  localparam SET_SPAN = `HF_IC_SETS * 64;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic [1:0] priv;
  logic [63:0] satp;
  logic fq_valid;
  wire fq_ready;
  logic [PTR_W-1:0] fq_ptr;
  logic [VA_W-1:0] fq_start_pc;
  logic fq_va_bad;
  logic [OFF_W-1:0] fq_end;
  logic fq_taken;
  logic [VA_W-1:0] fq_target;
  logic fq_way_valid;
  logic [1:0] fq_way;
  logic rd_valid, rd_all, rd_keep, rd_flush_self;
  logic [PTR_W-1:0] rd_ptr;
  wire hw_valid;
  wire [PTR_W-1:0] hw_ptr;
  wire [1:0] hw_way;
  wire fp_valid;
  logic fp_ready;
  wire [PTR_W-1:0] fp_ptr;
  wire [VA_W-1:0] fp_pc;
  wire [WIN*8-1:0] fp_data;
  wire fp_fault;
  wire [3:0] fp_cause;
  wire [OFF_W-1:0] fp_end;
  wire fp_taken;
  wire [VA_W-1:0] fp_target;
  logic fence_hold, ic_inv_all, ic_nofill_all;
  logic tlb_flush_valid, tlb_flush_addr_valid, tlb_flush_asid_valid;
  logic [VA_W-1:0] tlb_flush_addr;
  logic [15:0] tlb_flush_asid;
  logic [31:0] cfg_ctrl;

  // prefetch port: blocks of the queue ahead of its head, pf_next counted from the head
  logic pf_valid;
  logic [VA_W-1:0] pf_start_pc;
  wire pf_ready;
  int pf_next;
  int prefetches;
  wire m_ptw_req_valid;
  logic m_ptw_req_ready;
  wire m_ptw_req_id;
  wire [35:0] m_ptw_req_vpn;
  logic s_ptw_rsp_valid;
  logic s_ptw_rsp_id;
  logic [1:0] s_ptw_rsp_status;
  logic [1:0] s_ptw_rsp_level;
  logic [63:0] s_ptw_rsp_pte;
  wire m_axi_arvalid;
  logic m_axi_arready;
  wire [2:0] m_axi_arid;
  wire [43:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  wire m_axi_rready;
  logic [2:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  wire [7:0] events;

  // micro-op cache lookup and delivery stage, off unless a test turns them on
  bit uc_on;
  bit uc_pc[bit [47:0]];
  wire [VA_W-1:0] uc_lk_va;
  logic uc_lk_hit;
  wire uc_rd_valid;
  logic uc_cmp_ok;
  wire uc_take;
  wire [PTR_W-1:0] uc_take_ptr;
  wire outq_busy;
  logic stage_valid;
  logic [PTR_W-1:0] stage_ptr;
  logic uc_pop;
  bit stage_release;
  bit release_random;
  int uc_delivered;

  function automatic bit uc_holds(input bit [47:0] va);
    return uc_on && uc_pc.exists(va);
  endfunction

  always_comb uc_lk_hit = uc_holds(uc_lk_va);

  hf_fetch dut (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .fq_valid(fq_valid),
      .fq_ready(fq_ready),
      .fq_ptr(fq_ptr),
      .fq_start_pc(fq_start_pc),
      .fq_va_bad(fq_va_bad),
      .fq_end(fq_end),
      .fq_taken(fq_taken),
      .fq_target(fq_target),
      .fq_final(1'b1),
      .fq_in_f2(1'b0),
      .fq_way_valid(fq_way_valid),
      .fq_way(fq_way),
      .pf_valid(pf_valid),
      .pf_start_pc(pf_start_pc),
      .pf_ready(pf_ready),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .ovr_pending(1'b0),
      .ovr_shape(1'b0),
      .ovr_ptr({`HF_FTQ_PTR_W{1'b0}}),
      .ovr_end({`HF_OFF_W{1'b0}}),
      .ovr_taken(1'b0),
      .hw_valid(hw_valid),
      .hw_ptr(hw_ptr),
      .hw_way(hw_way),
      .fp_valid(fp_valid),
      .fp_ready(fp_ready),
      .fp_ptr(fp_ptr),
      .fp_pc(fp_pc),
      .fp_data(fp_data),
      .fp_fault(fp_fault),
      .fp_cause(fp_cause),
      .fp_end(fp_end),
      .fp_taken(fp_taken),
      .fp_target(fp_target),
      .fp_skip(),
      .uc_lk_va(uc_lk_va),
      .uc_lk_end(),
      .uc_lk_hit(uc_lk_hit),
      .uc_lk_way(3'd0),
      .uc_lk_pair(1'b0),
      .uc_lk_pair_way(3'd0),
      .uc_supply(1'b0),
      .uc_rd_valid(uc_rd_valid),
      .uc_rd_set(),
      .uc_rd_way(),
      .uc_rd_pair(),
      .uc_rd_pair_way(),
      .uc_if2_va(),
      .uc_cmp_ok(uc_cmp_ok),
      .uc_cmp_dangle(1'b0),
      .uc_take_open(1'b0),
      .uc_take(uc_take),
      .uc_take_ptr(uc_take_ptr),
      .uc_take_end(),
      .uc_head_skip(),
      .outq_busy(outq_busy),
      .uc_busy(stage_valid),
      .uc_wait(stage_valid && !uc_pop),
      .uc_pop(uc_pop),
      .uc_pop_known(1'b0),
      .uc_fail(1'b0),
      .uc_dangle(1'b0),
      .fence_hold(fence_hold),
      .ic_inv_all(ic_inv_all),
      .ic_nofill_all(ic_nofill_all),
      .tlb_flush_valid(tlb_flush_valid),
      .tlb_flush_addr_valid(tlb_flush_addr_valid),
      .tlb_flush_addr(tlb_flush_addr),
      .tlb_flush_asid_valid(tlb_flush_asid_valid),
      .tlb_flush_asid(tlb_flush_asid),
      .cfg_ctrl(cfg_ctrl),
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
      .events(events)
  );

  // memory and page table models
  function automatic [15:0] parcel(input [43:0] pa);
    parcel = pa[16:1] ^ {pa[24:17], pa[32:25]} ^ 16'h3c5a;
  endfunction

  function automatic [31:0] ppn_of(input [35:0] vpn);
    ppn_of = vpn[31:0] ^ 32'h0000_5a50;
  endfunction

  bit page_fault[bit [35:0]];
  bit page_access_fault[bit [35:0]];
  bit page_user[bit [35:0]];
  bit error_line[bit [37:0]];
  int ar_count[bit [37:0]];

  function automatic bit translating();
    translating = priv != 2'd3 && (satp[63:60] == 4'd8 || satp[63:60] == 4'd9);
  endfunction

  // expected window: fault, cause and data
  task automatic expect_window(input [47:0] va, output bit fault, output [3:0] cause,
                               output [WIN*8-1:0] data);
    bit [43:0] pa;
    bit [35:0] vpn;
    vpn   = va[47:12];
    fault = 0;
    cause = 0;
    data  = '0;
    if (translating()) begin
      if (page_fault.exists(vpn) || (page_user.exists(vpn) && priv == 2'd1)) begin
        fault = 1;
        cause = 4'd12;
        return;
      end
      if (page_access_fault.exists(vpn)) begin
        fault = 1;
        cause = 4'd1;
        return;
      end
      pa = {ppn_of(vpn), va[11:0]};
    end else begin
      pa = va[43:0];
    end
    pa = pa & ~44'(WIN - 1);
    if (error_line.exists(pa[43:6])) begin
      fault = 1;
      cause = 4'd1;
      return;
    end
    for (int i = 0; i < PARCELS; i++) data[16*i+:16] = parcel(pa + 44'(2 * i));
  endtask

  // ftq model
  typedef struct {
    bit [PTR_W-1:0] ptr;
    bit [47:0] pc;
    bit va_bad;
    bit way_valid;
    bit [1:0] way;
  } block_t;

  block_t ftq[$];
  bit force_way_valid;
  bit [1:0] force_way;
  int walks_started;
  block_t expected[$];
  bit [PTR_W-1:0] next_ptr;
  int delivered;
  int errors;

  function automatic bit [PTR_W-1:0] ptr_inc(input bit [PTR_W-1:0] p);
    ptr_inc = (p[5:0] == 6'd47) ? {~p[6], 6'd0} : p + 7'd1;
  endfunction

  function automatic bit younger(input bit [PTR_W-1:0] a, input bit [PTR_W-1:0] b);
    younger = (a[6] != b[6]) ? a[5:0] < b[5:0] : a[5:0] > b[5:0];
  endfunction

  task automatic push_block(input [47:0] pc);
    block_t b;
    b.ptr = next_ptr;
    b.pc = pc;
    b.va_bad = 0;
    b.way_valid = force_way_valid;
    b.way = force_way;
    ftq.push_back(b);
    next_ptr = ptr_inc(next_ptr);
  endtask

  task automatic push_bad_block(input [47:0] pc);
    push_block(pc);
    ftq[$].va_bad = 1;
  endtask

  // The invalid block is the youngest of each round, and a redirect that discards nothing ends
  // the round, as the backend does after the fault micro-op.
  task automatic bad_address_rounds(input [47:0] base, input int rounds);
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < r % 3; i++) push_block(base + 48'(WIN * (2 * r + i)));
      push_bad_block(48'h8000_0000_0000 | base | 48'(WIN * r));
      drain("bad_address");
      redirect(next_ptr, 1'b0, 1'b1);
    end
  endtask

  // bus and walker models
  typedef struct {
    bit [2:0] id;
    bit [43:0] addr;
    int beat;
    int delay;
  } burst_t;

  typedef struct {
    bit id;
    bit [35:0] vpn;
    int delay;
  } walk_t;

  burst_t bursts[$];
  walk_t walks[$];
  int r_pick;
  int w_pick;
  int interleaves;
  int last_rid;
  int last_driven;
  int merges;
  int protect_waits;
  int way_replays;
  int max_walks;
  bit walk_lifo;
  bit walk_hold;
  bit walk_answer_now;
  int walk_order[$];
  int rand_ready;
  bit [1:0] last_hw_way;

  always @(posedge clk) if (hw_valid) last_hw_way <= hw_way;

  always @(negedge clk) begin
    #2;
    m_axi_arready <= ($urandom % 4) != 0;
    m_ptw_req_ready <= ($urandom % 3) != 0;
    fp_ready <= rand_ready ? (($urandom % 3) != 0) : 1'b1;

    // one R beat from a random burst whose delay has run out
    m_axi_rvalid <= 1'b0;
    r_pick = -1;
    for (int i = 0; i < bursts.size(); i++) begin
      if (bursts[i].delay <= 0 && (r_pick < 0 || bursts[i].id != last_driven)) r_pick = i;
    end
    if (r_pick >= 0) last_driven = bursts[r_pick].id;
    if (r_pick >= 0 && rst_n) begin
      bit [43:0] beat_addr;
      beat_addr = bursts[r_pick].addr + 44'(16 * bursts[r_pick].beat);
      m_axi_rvalid <= 1'b1;
      m_axi_rid <= bursts[r_pick].id;
      for (int k = 0; k < 8; k++) m_axi_rdata[16*k+:16] <= parcel(beat_addr + 44'(2 * k));
      m_axi_rresp <= (error_line.exists(
          bursts[r_pick].addr[43:6]
      ) && bursts[r_pick].beat == 2) ? 2'b10 : 2'b00;
      m_axi_rlast <= bursts[r_pick].beat == 3;
    end

    // walker response
    s_ptw_rsp_valid <= 1'b0;
    w_pick = -1;
    if (walk_lifo) begin
      if (walks.size() == 2 && walks[1].delay <= 0) w_pick = 1;
      else if (walks.size() == 1 && walks[0].delay <= -40) w_pick = 0;
    end else begin
      for (int i = 0; i < walks.size(); i++) if (walks[i].delay <= 0 && w_pick < 0) w_pick = i;
    end
    // a held walk is answered only when the test asks
    if (walk_hold) w_pick = (walk_answer_now && walks.size() != 0) ? 0 : -1;
    if (w_pick >= 0 && rst_n) begin
      bit [35:0] vpn;
      vpn = walks[w_pick].vpn;
      s_ptw_rsp_valid <= 1'b1;
      s_ptw_rsp_id <= walks[w_pick].id;
      s_ptw_rsp_level <= 2'd0;
      s_ptw_rsp_status <= page_fault.exists(
          vpn
      ) ? 2'd1 : page_access_fault.exists(
          vpn
      ) ? 2'd2 : 2'd0;
      s_ptw_rsp_pte <= {
        10'd0, 12'd0, ppn_of(vpn), 2'b00, 2'b11, 1'b0, page_user.exists(vpn) ? 1'b1 : 1'b0, 4'b1011
      };
    end

    // the stage writes its block once the test releases it and older blocks have left fetch
    if (release_random) stage_release = ($urandom % 3) != 0;
    uc_pop <= stage_valid && stage_release && !outq_busy && rst_n;

    // prefetch block
    pf_valid <= pf_next < ftq.size() && pf_next < 16 && rst_n;
    if (pf_next < ftq.size()) pf_start_pc <= ftq[pf_next].pc;

    // ftq head
    fq_valid <= ftq.size() != 0 && rst_n;
    if (ftq.size() != 0) begin
      fq_ptr <= ftq[0].ptr;
      fq_start_pc <= ftq[0].pc;
      fq_va_bad <= ftq[0].va_bad;
      fq_way_valid <= ftq[0].way_valid;
      fq_way <= ftq[0].way;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      uc_cmp_ok <= 1'b0;
    end else begin
      uc_cmp_ok <= uc_rd_valid;
      if (uc_take) begin
        stage_valid <= 1'b1;
        stage_ptr <= uc_take_ptr;
      end else if (uc_pop || (rd_valid && rd_all)) begin
        stage_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      walks.delete();
    end else begin
      for (int i = 0; i < bursts.size(); i++) bursts[i].delay--;
      for (int i = 0; i < walks.size(); i++) walks[i].delay--;
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        if ($test$plusargs("trace"))
          $display("%0t AR id %0d addr %h", $time, m_axi_arid, m_axi_araddr);
        b.id = m_axi_arid;
        b.addr = m_axi_araddr;
        b.beat = 0;
        b.delay = 2 + ($urandom % 10);
        bursts.push_back(b);
        ar_count[m_axi_araddr[43:6]] = ar_count[m_axi_araddr[43:6]] + 1;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        int idx;
        if ($test$plusargs("trace"))
          $display("%0t R id %0d last %0d", $time, m_axi_rid, m_axi_rlast);
        idx = -1;
        for (int i = 0; i < bursts.size(); i++) if (bursts[i].id == m_axi_rid) idx = i;
        if (last_rid >= 0 && last_rid != m_axi_rid) begin
          for (int i = 0; i < bursts.size(); i++)
          if (bursts[i].id == last_rid && bursts[i].beat != 0) interleaves++;
        end
        last_rid = m_axi_rid;
        bursts[idx].beat++;
        if (bursts[idx].beat == 4) begin
          bursts.delete(idx);
          last_rid = -1;
          last_driven = -1;
          force_way_valid = 0;
          force_way = 0;
        end
      end
      if (m_ptw_req_valid && m_ptw_req_ready) begin
        walk_t w;
        w.id = m_ptw_req_id;
        w.vpn = m_ptw_req_vpn;
        w.delay = 3 + ($urandom % 6);
        walks.push_back(w);
        walks_started++;
        if (walks.size() > max_walks) max_walks = walks.size();
      end
      if (s_ptw_rsp_valid) begin
        for (int i = 0; i < walks.size(); i++)
        if (walks[i].id == s_ptw_rsp_id) begin
          walk_order.push_back(int'(walks[i].vpn));
          walks.delete(i);
          break;
        end
      end
      if (dut.u_icache.ms_merge_demand) merges++;
      if (dut.u_icache.rd_protect && dut.u_icache.u_mshr.queue_valid_reg[0] &&
          !dut.u_icache.done_valid)
        protect_waits++;
      if (events[`HF_EVF_WAY_REPLAY]) way_replays++;

      // ftq dequeue
      if (pf_valid && pf_ready) pf_next++;
      if (fq_valid && fq_ready) begin
        expected.push_back(ftq.pop_front());
        if (pf_next > 0) pf_next--;
      end
      if (dut.ic_ev_pf_issue) prefetches++;

      // scoreboard; predecode drops a block taken in the cycle of a backend redirect
      if (uc_pop) begin
        if (expected.size() == 0 || expected[0].ptr != stage_ptr) begin
          $display("ERROR: micro-op cache block ptr %0d delivered out of order", stage_ptr);
          errors++;
        end else begin
          void'(expected.pop_front());
          uc_delivered++;
        end
      end
      if (fp_valid && fp_ready && !(rd_valid && rd_all)) begin
        bit fault;
        bit [3:0] cause;
        bit [WIN*8-1:0] data;
        if (expected.size() == 0) begin
          $display("ERROR: unexpected block ptr %0d pc %h", fp_ptr, fp_pc);
          errors++;
        end else begin
          block_t b;
          b = expected.pop_front();
          expect_window(b.pc, fault, cause, data);
          if (b.va_bad) begin
            fault = 1;
            cause = translating() ? 4'd12 : 4'd1;
          end
          if (fp_ptr != b.ptr || fp_pc != b.pc || fp_fault != fault ||
              (fault && fp_cause != cause) || (!fault && fp_data != data)) begin
            $display(
                "ERROR: block ptr %0d pc %h fault %0d cause %0d, expected ptr %0d pc %h fault %0d cause %0d%s",
                fp_ptr, fp_pc, fp_fault, fp_cause, b.ptr, b.pc, fault, cause,
                (!fault && fp_data != data) ? " (data differs)" : "");
            errors++;
          end
          delivered++;
        end
      end
    end
  end

  // An icache block that reaches IF2 while the delivery stage holds a block fails there and
  // is issued again. The stage of this testbench never stays with its wait flag low, so no
  // such failure is allowed. Holds of an icache block right behind a micro-op cache block in
  // IF2 are counted from the pipeline registers.
  int behind_fails;
  int behind_holds;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.head_fail && !dut.u_track.if2_uc_reg && stage_valid) begin
        $display("ERROR: icache block ptr %0d failed in IF2 while the delivery stage holds ptr %0d",
                 dut.if2_ptr_reg, stage_ptr);
        behind_fails++;
        errors++;
      end
      if (dut.u_issue.if1_valid_reg && !dut.if1_uc && !dut.if1_advance && !dut.if1_kill &&
          dut.if2_valid_reg && dut.u_track.if2_uc_reg && dut.if1_ptr_reg == ptr_inc(dut.if2_ptr_reg) &&
          !(stage_valid && !uc_pop))
        behind_holds++;
    end
  end

  // fetch blocks that a redirect discards
  task automatic redirect(input bit [PTR_W-1:0] ptr, input bit keep, input bit flush_self);
    @(negedge clk);
    #1;
    rd_valid <= 1;
    rd_all <= 0;
    rd_keep <= keep;
    rd_flush_self <= flush_self;
    rd_ptr <= ptr;
    for (int i = expected.size() - 1; i >= 0; i--)
      if (younger(expected[i].ptr, ptr) || (expected[i].ptr == ptr && (!keep || flush_self)))
        expected.delete(i);
    for (int i = ftq.size() - 1; i >= 0; i--)
      if (younger(ftq[i].ptr, ptr) || (ftq[i].ptr == ptr && !keep)) ftq.delete(i);
    if (pf_next > ftq.size()) pf_next = ftq.size();
    next_ptr = keep ? ptr_inc(ptr) : ptr;
    @(negedge clk);
    #1;
    rd_valid <= 0;
  endtask

  // a backend redirect drops every block in fetch
  task automatic backend_redirect(input bit [PTR_W-1:0] ptr);
    @(negedge clk);
    #1;
    rd_valid <= 1;
    rd_all <= 1;
    rd_keep <= 1;
    rd_flush_self <= 0;
    rd_ptr <= ptr;
    expected.delete();
    for (int i = ftq.size() - 1; i >= 0; i--) if (younger(ftq[i].ptr, ptr)) ftq.delete(i);
    if (pf_next > ftq.size()) pf_next = ftq.size();
    next_ptr = ptr_inc(ptr);
    @(negedge clk);
    #1;
    rd_valid <= 0;
    rd_all <= 0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n <= 0;
    ftq.delete();
    expected.delete();
    pf_next = 0;
    repeat (4) @(negedge clk);
    rst_n <= 1;
    next_ptr = 0;
  endtask

  task automatic drain(input string name);
    int cycles;
    cycles = 0;
    while ((ftq.size() != 0 || expected.size() != 0) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) begin
      $display("ERROR: %s: watchdog, %0d blocks outstanding", name, expected.size() + ftq.size());
      errors++;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic report(input string name, input int errors_before);
    if (errors == errors_before) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors - errors_before);
  endtask

  // array reads, lookups and walks while the delivery stage holds its block
  bit hold_count;
  int hold_accesses;
  int hold_way_reads;
  int hold_lookups;
  int hold_walks;
  int report_at_release;
  bit [35:0] hold_vpn;

  always @(posedge clk) begin
    if (hold_count) begin
      if (events[`HF_EVF_IC_ACCESS]) hold_accesses++;
      if (events[`HF_EVF_WAY1]) hold_way_reads++;
      if (events[`HF_EVF_WAY4]) hold_way_reads += 4;
      if (dut.u_itlb.lk_valid) hold_lookups++;
      if (m_ptw_req_valid && m_ptw_req_ready && m_ptw_req_vpn == hold_vpn) hold_walks++;
      if (uc_pop && dut.wk_done) report_at_release++;
    end
  end

  // A block of a page missing from the ITLB behind a micro-op cache block that the delivery
  // stage holds for 300 cycles, right behind it or behind a second cached block held in IF2.
  // While the stage holds, the block reads no icache way, looks its page up once and again
  // only after a successful walk, and its page is walked once. With timed, the walker answers
  // so that wk_done falls in the cycle the stage writes its block.
  task automatic hold_case(input string name, input bit [35:0] vpn, input bit fault,
                           input bit timed, input bit behind_uc);
    int e_case;
    e_case = errors;
    if (fault) page_fault[vpn] = 1;
    uc_on = 1;
    uc_pc.delete();
    uc_pc[48'h1002] = 1;
    uc_pc[48'h1022] = 1;
    stage_release = 0;
    walk_hold = timed;
    hold_vpn = vpn;
    hold_accesses = 0;
    hold_way_reads = 0;
    hold_lookups = 0;
    hold_walks = 0;
    report_at_release = 0;
    push_block(48'h1002);
    if (behind_uc) push_block(48'h1022);
    for (int i = 0; i < 50 && !stage_valid; i++) @(negedge clk);
    if (!stage_valid) begin
      $display("ERROR: %s: the delivery stage took no block", name);
      errors++;
    end
    @(negedge clk);
    hold_count = 1;
    push_block({vpn, 12'h040});
    if (timed) begin
      repeat (200) @(negedge clk);
      walk_answer_now = 1;
      @(negedge clk);
      walk_answer_now = 0;
    end else begin
      repeat (300) @(negedge clk);
    end
    stage_release = 1;
    @(negedge clk);
    hold_count = 0;
    if (hold_accesses != 0 || hold_way_reads != 0) begin
      $display("ERROR: %s: %0d icache accesses and %0d data-way reads while the stage holds",
               name, hold_accesses, hold_way_reads);
      errors++;
    end
    if (hold_lookups != ((fault || timed) ? 1 : 2)) begin
      $display("ERROR: %s: %0d ITLB lookups while the stage holds, expected %0d", name,
               hold_lookups, (fault || timed) ? 1 : 2);
      errors++;
    end
    walk_hold = 0;
    hold_count = 1;
    drain(name);
    hold_count = 0;
    if (hold_walks != 1) begin
      $display("ERROR: %s: page %h walked %0d times, expected once", name, vpn, hold_walks);
      errors++;
    end
    if (timed && report_at_release != 1) begin
      $display("ERROR: %s: the walk report did not come in the cycle the stage wrote its block",
               name);
      errors++;
    end
    stage_release = 0;
    uc_on = 0;
    report(name, e_case);
  endtask

  int failures;
  int e0;

  initial begin
    rst_n = 0;
    priv = 2'd3;
    satp = 64'd0;
    fq_valid = 0;
    pf_valid = 0;
    pf_next = 0;
    fq_end = OFF_W'(PARCELS - 1);
    fq_taken = 0;
    fq_target = '0;
    fq_way_valid = 0;
    fq_way = 0;
    rd_valid = 0;
    rd_all = 0;
    rd_keep = 0;
    rd_flush_self = 0;
    rd_ptr = 0;
    fence_hold = 0;
    ic_inv_all = 0;
    ic_nofill_all = 0;
    tlb_flush_valid = 0;
    tlb_flush_addr_valid = 0;
    tlb_flush_asid_valid = 0;
    tlb_flush_addr = 0;
    tlb_flush_asid = 0;
    cfg_ctrl = `HF_CTRL_RESET;
    s_ptw_rsp_valid = 0;
    m_axi_rvalid = 0;
    last_rid = -1;
    last_driven = -1;
    force_way_valid = 0;
    force_way = 0;
    errors = 0;
    failures = 0;
    rand_ready = 0;

    // misses, merges and interleaved beats, then hits
    do_reset();
    e0 = errors;
    rand_ready = 1;
    // two blocks a line in both builds, so that refills overlap and their beats interleave
    for (int i = 0; i < 16; i++) push_block(48'h1000 + 48'(32 * i));
    drain("miss_merge");
    for (int i = 0; i < 8; i++) begin
      if (ar_count[38'(('h1000+64*i)>>6)] != 1) begin
        $display("ERROR: line %0d fetched %0d times", i, ar_count[38'(('h1000+64*i)>>6)]);
        errors++;
      end
    end
    if (merges == 0) begin
      $display("ERROR: no miss merged into a busy buffer");
      errors++;
    end
    if (interleaves == 0) begin
      $display("ERROR: no interleaved R beats seen");
      errors++;
    end
    // every window of the eight lines
    for (int i = 0; i < LINE_BLOCKS; i++) push_block(48'h1000 + 48'(WIN * i));
    drain("miss_merge refetch");
    for (int i = 0; i < 8; i++)
    if (ar_count[38'(('h1000+64*i)>>6)] != 1) begin
      $display("ERROR: line %0d fetched again on a hit", i);
      errors++;
    end
    report("miss_merge", e0);

    // wrong predicted way: replay from the hit way
    e0 = errors;
    begin
      int replays;
      replays = way_replays;
      force_way_valid = 1;
      force_way = 2'd3;
      for (int i = 0; i < 6; i++) push_block(48'h1000 + 48'(WIN * i));
      drain("way_replay");
      force_way_valid = 0;
      if (way_replays - replays < 6) begin
        $display("ERROR: %0d way replays, expected 6", way_replays - replays);
        errors++;
      end
      if (ar_count[38'('h1000>>6)] != 1) begin
        $display("ERROR: way replay fetched the line again");
        errors++;
      end
    end
    report("way_replay", e0);

    // Sequential blocks through a line held in way 3 and the next line, held in way 0. Once
    // both are cached, every predicted way is right: the same-line rule, the next-line table
    // and the set table each name the way that holds the window.
    e0 = errors;
    begin
      int replays;
      for (int k = 1; k <= 3; k++) push_block(48'h5400 + 48'(k * SET_SPAN));
      drain("way_sequence fill");
      for (int i = 0; i < 128 / WIN; i++) push_block(48'h5400 + 48'(WIN * i));
      drain("way_sequence first");
      replays = way_replays;
      repeat (2) begin
        for (int i = 0; i < 128 / WIN; i++) push_block(48'h5400 + 48'(WIN * i));
      end
      drain("way_sequence again");
      if (way_replays != replays) begin
        $display("ERROR: %0d way replays on cached sequential lines", way_replays - replays);
        errors++;
      end
    end
    report("way_sequence", e0);

    // error response: faults, nothing installed
    e0 = errors;
    error_line[38'('h8000>>6)] = 1;
    push_block(48'h8000);
    push_block(48'h8020);
    push_block(48'h8040);
    drain("axi_error");
    push_block(48'h8000);
    drain("axi_error refetch");
    if (ar_count[38'('h8000>>6)] != 2) begin
      $display("ERROR: error line fetched %0d times, expected 2", ar_count[38'('h8000>>6)]);
      errors++;
    end
    report("axi_error", e0);

    // fence.i with a miss outstanding
    e0 = errors;
    push_block(48'hc000);
    wait (m_axi_arvalid && m_axi_araddr == 44'hc000);
    @(negedge clk);
    fence_hold <= 1;
    @(negedge clk);
    ic_inv_all <= 1;
    ic_nofill_all <= 1;
    @(negedge clk);
    ic_inv_all <= 0;
    ic_nofill_all <= 0;
    expected.delete();
    repeat (3) @(negedge clk);
    fence_hold <= 0;
    redirect(next_ptr, 1'b0, 1'b1);
    push_block(48'hc000);
    push_block(48'h1000);
    drain("fence_nofill");
    if (ar_count[38'('hc000>>6)] != 2) begin
      $display("ERROR: line after fence fetched %0d times, expected 2", ar_count[38'('hc000>>6)]);
      errors++;
    end
    if (ar_count[38'('h1000>>6)] != 2) begin
      $display("ERROR: line invalidated by fence.i fetched %0d times, expected 2",
               ar_count[38'('h1000>>6)]);
      errors++;
    end
    report("fence_nofill", e0);

    // redirect discards younger blocks
    e0 = errors;
    for (int i = 0; i < 10; i++) push_block(48'h2000 + 48'(WIN * i));
    repeat (6) @(posedge clk);
    redirect(ptr_inc(ptr_inc(expected.size() ? expected[0].ptr : next_ptr)), 1'b1, 1'b0);
    for (int i = 0; i < 4; i++) push_block(48'h3000 + 48'(WIN * i));
    drain("redirect");
    report("redirect", e0);

    // Backend redirects behind blocks whose refills are still in flight, so that installs meet
    // the IF1 reads of the first blocks after the redirect and must wait for them.
    e0 = errors;
    begin
      int waits_before;
      waits_before = protect_waits;
      for (int round = 0; round < 64; round++) begin
        int seen;
        bit [PTR_W-1:0] kept;
        kept = next_ptr;
        seen = delivered;
        push_block(48'h3000);
        for (int i = 0; i < 6; i++) push_block(48'h5_0000 + 48'(round * 'h200) + 48'(64 * i));
        wait (delivered > seen);
        repeat (1 + round % 13) @(posedge clk);
        backend_redirect(kept);
        for (int i = 1; i < 4; i++) push_block(48'h3000 + 48'(WIN * i));
        drain("backend_redirect");
      end
      if (protect_waits - waits_before < 10) begin
        $display("ERROR: backend_redirect: %0d cycles of a completion waiting for a protected read, expected at least 10",
                 protect_waits - waits_before);
        errors++;
      end
      $display("tb_fetch: %0d cycles of a completion waiting for a protected read",
               protect_waits - waits_before);
    end
    report("backend_redirect", e0);

    // A redirect that keeps the block rereading its way in IF2 drops the block behind it in
    // IF1, and the FTQ offers a new block under the dropped pointer in the same cycle.
    e0 = errors;
    begin
      bit [PTR_W-1:0] kept;
      bit [1:0] way;
      int cycles;
      push_block(48'h7000);
      drain("reread_redirect fill");
      way = last_hw_way;
      force_way_valid = 1;
      force_way = way + 2'd1;
      push_block(48'h7000);
      kept = ftq[$].ptr;
      force_way_valid = 0;
      push_block(48'h7000 + 48'(WIN));
      cycles = 0;
      @(negedge clk);
      while (!(dut.reread && dut.u_issue.if1_valid_reg && dut.if1_ptr_reg == ptr_inc(kept) &&
               dut.if2_ptr_reg == kept) && cycles < 50) begin
        @(negedge clk);
        cycles++;
      end
      if (cycles >= 50) begin
        $display("ERROR: reread_redirect: no reread with the next block in IF1");
        errors++;
      end else begin
        rd_valid <= 1;
        rd_all <= 0;
        rd_keep <= 1;
        rd_flush_self <= 0;
        rd_ptr <= kept;
        for (int i = expected.size() - 1; i >= 0; i--)
          if (younger(expected[i].ptr, kept)) expected.delete(i);
        next_ptr = ptr_inc(kept);
        push_block(48'h7000 + 48'(2 * WIN) + 48'h400);
        fq_valid <= 1;
        fq_ptr <= ftq[0].ptr;
        fq_start_pc <= ftq[0].pc;
        fq_va_bad <= 0;
        fq_way_valid <= 0;
        @(negedge clk);
        rd_valid <= 0;
      end
      drain("reread_redirect");
    end
    report("reread_redirect", e0);

    // invalid fetch addresses among good blocks
    e0 = errors;
    rand_ready = 1;
    bad_address_rounds(48'h1000, 9);
    report("bad_address_bare", e0);

    // translation: two walks answered out of order, faults
    do_reset();
    e0 = errors;
    priv = 2'd1;
    satp = {4'd8, 16'h0042, 44'd0};
    page_fault[36'h00004] = 1;
    page_user[36'h00005] = 1;
    page_access_fault[36'h00006] = 1;
    walk_lifo = 1;
    walk_order.delete();
    push_block(48'h0000_1000);
    push_block(48'h0000_2040);
    drain("tlb_walks");
    if (max_walks < 2) begin
      $display("ERROR: never two walks outstanding");
      errors++;
    end
    if (walk_order.size() < 2 || walk_order[0] != 'h2 || walk_order[1] != 'h1) begin
      $display("ERROR: walks not answered out of order");
      errors++;
    end
    walk_lifo = 0;
    push_block(48'h0000_1020);
    push_block(48'h0000_4000);
    push_block(48'h0000_5000);
    push_block(48'h0000_6000);
    push_block(48'h0000_3000);
    drain("tlb_faults");
    report("tlb_walks", e0);

    // sfence.vma by address drops the entry, then a new walk
    e0 = errors;
    begin
      int walks_before;
      walks_before = walks_started;
      push_block(48'h0000_1040);
      drain("sfence warm");
      if (walks_started != walks_before) begin
        $display("ERROR: walk on a page already in the ITLB");
        errors++;
      end
      @(negedge clk);
      tlb_flush_valid <= 1;
      tlb_flush_addr_valid <= 1;
      tlb_flush_addr <= 48'h0000_1abc;
      @(negedge clk);
      tlb_flush_valid <= 0;
      tlb_flush_addr_valid <= 0;
      push_block(48'h0000_2060);
      push_block(48'h0000_1060);
      drain("sfence");
      if (walks_started != walks_before + 1) begin
        $display("ERROR: %0d walks after sfence.vma by address, expected 1",
                 walks_started - walks_before);
        errors++;
      end
    end
    report("sfence_addr", e0);

    e0 = errors;
    bad_address_rounds(48'h0000_1000, 9);
    report("bad_address_sv39", e0);

    // blocks held behind the micro-op cache delivery stage
    hold_case("hold_walk", 36'h00010, 1'b0, 1'b0, 1'b0);
    hold_case("hold_fault", 36'h00011, 1'b1, 1'b0, 1'b0);
    hold_case("hold_walk_behind_uc", 36'h00012, 1'b0, 1'b0, 1'b1);
    hold_case("hold_fault_behind_uc", 36'h00013, 1'b1, 1'b0, 1'b1);
    hold_case("hold_walk_report_at_release", 36'h00014, 1'b0, 1'b1, 1'b0);
    hold_case("hold_fault_report_at_release", 36'h00015, 1'b1, 1'b1, 1'b0);
    hold_case("hold_fault_report_at_release_behind_uc", 36'h00016, 1'b1, 1'b1, 1'b1);

    // Runs of micro-op cache blocks with icache blocks between them, the stage writing after
    // random delays. An icache block right behind a cached block waits in IF1 while that
    // block is handed over.
    e0 = errors;
    begin
      int holds_before;
      int cached_before;
      holds_before = behind_holds;
      cached_before = uc_delivered;
      uc_on = 1;
      uc_pc.delete();
      for (int i = 0; i < 8; i++) uc_pc[48'h1800 + 48'(WIN * i)] = 1;
      release_random = 1;
      for (int round = 0; round < 300; round++) begin
        int cached;
        int fetched;
        cached = 1 + $urandom % 3;
        fetched = 1 + $urandom % 2;
        for (int i = 0; i < cached; i++) push_block(48'h1800 + 48'(WIN * ($urandom % 8)));
        for (int i = 0; i < fetched; i++) push_block(48'h1000 + 48'(WIN * ($urandom % 16)));
        while (ftq.size() > 8) @(negedge clk);
      end
      drain("behind_uc");
      release_random = 0;
      stage_release = 0;
      uc_on = 0;
      $display("tb_fetch: %0d holds of an icache block behind a micro-op cache block in IF2, %0d cached blocks delivered",
               behind_holds - holds_before, uc_delivered - cached_before);
      if (behind_holds == holds_before || uc_delivered == cached_before) begin
        $display("ERROR: behind_uc: no hold behind a micro-op cache block in IF2");
        errors++;
      end
    end
    report("behind_uc", e0);

    failures = errors;
    $display("tb_fetch: %0d icache blocks failed in IF2 behind the delivery stage", behind_fails);
    $display("tb_fetch: %0d prefetches issued", prefetches);
    if (failures == 0) $display("PASS tb_fetch");
    else $display("FAIL tb_fetch (%0d errors)", failures);
    $finish;
  end

  // cycle watchdog over the whole run
  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL tb_fetch: watchdog");
    $fatal(1);
  end

  final begin
    if (errors != 0) $fatal(1, "tb_fetch failed");
  end

endmodule
