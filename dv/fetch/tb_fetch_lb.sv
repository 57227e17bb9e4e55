`timescale 1ns / 1ps
`include "hf_defs.vh"

module tb_fetch_lb;

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam WAY_W = `HF_UC_WAY_W;
  localparam WIN_BYTES = `HF_WIN_BYTES;
  localparam WIN_W = WIN_BYTES * 8;
  localparam WATCHDOG = 60000;
  localparam RECORDS = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic fq_valid;
  wire fq_ready;
  logic [PTR_W-1:0] fq_ptr;
  logic [VA_W-1:0] fq_start_pc;
  logic [OFF_W-1:0] fq_end;
  logic fq_taken;
  logic [VA_W-1:0] fq_target;
  logic fq_final;
  logic fq_in_f2;
  logic uc_supply;
  logic rd_valid;
  logic rd_all;
  logic rd_keep;
  logic [PTR_W-1:0] rd_ptr;
  logic ovr_pending;
  logic ovr_shape;
  logic [OFF_W-1:0] ovr_end;
  logic ovr_taken;
  logic [VA_W-1:0] ovr_target;
  wire fp_valid;
  logic fp_ready;
  wire [PTR_W-1:0] fp_ptr;
  wire [VA_W-1:0] fp_pc;
  wire [WIN_W-1:0] fp_data;
  wire fp_fault;
  wire [VA_W-1:0] uc_lk_va;
  wire [OFF_W-1:0] uc_lk_end;
  wire uc_lk_taken;
  wire [VA_W-1:0] uc_lk_target;
  wire [PTR_W-1:0] uc_lk_ptr;
  wire uc_lk_issue;
  wire uc_lk_issue_lb;
  logic uc_lk_hit;
  logic uc_lk_start;
  logic [OFF_W-1:0] uc_lk_rec_end;
  logic uc_lk_rec_taken;
  logic [VA_W-1:0] uc_lk_rec_target;
  wire uc_lk_keep;
  wire uc_lk_drop;
  wire uc_lk_rejoin;
  logic [WAY_W-1:0] uc_lk_way;
  wire uc_rd_valid;
  wire [WAY_W-1:0] uc_rd_way;
  logic uc_cmp_ok;
  wire uc_take;
  wire [PTR_W-1:0] uc_take_ptr;
  wire outq_busy;
  logic uc_busy;
  logic uc_pop;
  logic uc_fail;
  logic uc_stay;
  wire m_axi_arvalid;
  logic m_axi_arready;
  wire [`HF_AXI_ID_W-1:0] m_axi_arid;
  wire [`HF_PA_W-1:0] m_axi_araddr;
  logic m_axi_rvalid;
  wire m_axi_rready;
  logic [`HF_AXI_ID_W-1:0] m_axi_rid;
  logic [`HF_AXI_DATA_W-1:0] m_axi_rdata;
  logic m_axi_rlast;
  logic [1:0] priv;
  logic [63:0] satp;
  wire [`HF_XC_W-1:0] fp_cause;
  wire m_ptw_req_valid;
  logic m_ptw_req_ready;
  wire m_ptw_req_id;
  wire [`HF_VPN_W-1:0] m_ptw_req_vpn;
  logic s_ptw_rsp_valid;
  logic s_ptw_rsp_id;
  logic [1:0] s_ptw_rsp_status;
  logic [63:0] s_ptw_rsp_pte;

  hf_fetch dut (
      .clk(clk),
      .rst_n(rst_n),
      .priv(priv),
      .satp(satp),
      .fq_valid(fq_valid),
      .fq_ready(fq_ready),
      .fq_ptr(fq_ptr),
      .fq_start_pc(fq_start_pc),
      .fq_va_bad(1'b0),
      .fq_end(fq_end),
      .fq_taken(fq_taken),
      .fq_target(fq_target),
      .fq_final(fq_final),
      .fq_in_f2(fq_in_f2),
      .fq_way_valid(1'b0),
      .fq_way(2'd0),
      .pf_valid(1'b0),
      .pf_start_pc({VA_W{1'b0}}),
      .pf_ready(),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(1'b0),
      .rd_ptr(rd_ptr),
      .ovr_pending(ovr_pending),
      .ovr_shape(ovr_shape),
      .ovr_ptr(rd_ptr),
      .ovr_end(ovr_end),
      .ovr_taken(ovr_taken),
      .ovr_target(ovr_target),
      .hw_valid(),
      .hw_ptr(),
      .hw_way(),
      .fp_valid(fp_valid),
      .fp_ready(fp_ready),
      .fp_ptr(fp_ptr),
      .fp_pc(fp_pc),
      .fp_data(fp_data),
      .fp_fault(fp_fault),
      .fp_cause(fp_cause),
      .fp_end(),
      .fp_taken(),
      .fp_target(),
      .fp_skip(),
      .uc_lk_va(uc_lk_va),
      .uc_lk_end(uc_lk_end),
      .uc_lk_taken(uc_lk_taken),
      .uc_lk_target(uc_lk_target),
      .uc_lk_ptr(uc_lk_ptr),
      .uc_lk_issue(uc_lk_issue),
      .uc_lk_issue_lb(uc_lk_issue_lb),
      .uc_lk_convert(),
      .uc_lk_rejoin(uc_lk_rejoin),
      .uc_lk_keep(uc_lk_keep),
      .uc_lk_drop(uc_lk_drop),
      .uc_lk_hit(uc_lk_hit),
      .uc_lk_start(uc_lk_start),
      .uc_lk_rec_end(uc_lk_rec_end),
      .uc_lk_rec_taken(uc_lk_rec_taken),
      .uc_lk_rec_target(uc_lk_rec_target),
      .uc_lk_way(uc_lk_way),
      .uc_lk_pair(1'b0),
      .uc_lk_pair_way({WAY_W{1'b0}}),
      .uc_supply(uc_supply),
      .uc_rd_valid(uc_rd_valid),
      .uc_rd_set(),
      .uc_rd_way(uc_rd_way),
      .uc_rd_pair(),
      .uc_rd_pair_way(),
      .uc_if2_va(),
      .uc_cmp_ok(uc_cmp_ok),
      .uc_cmp_dangle(1'b0),
      .uc_take_open(take_open),
      .uc_take(uc_take),
      .uc_take_ptr(uc_take_ptr),
      .uc_take_end(),
      .uc_head_skip(),
      .outq_busy(outq_busy),
      .uc_busy(uc_busy),
      .uc_wait(stage_valid && !uc_pop && !uc_fail && !uc_stay),
      .uc_pop(uc_pop),
      .uc_pop_known(uc_pop),
      .uc_fail(uc_fail),
      .uc_dangle(1'b0),
      .fence_hold(1'b0),
      .ic_inv_all(1'b0),
      .ic_nofill_all(1'b0),
      .tlb_flush_valid(1'b0),
      .tlb_flush_addr_valid(1'b0),
      .tlb_flush_addr({VA_W{1'b0}}),
      .tlb_flush_asid_valid(1'b0),
      .tlb_flush_asid({`HF_ASID_W{1'b0}}),
      .cfg_ctrl(32'h0000_0003),
      .m_ptw_req_valid(m_ptw_req_valid),
      .m_ptw_req_ready(m_ptw_req_ready),
      .m_ptw_req_id(m_ptw_req_id),
      .m_ptw_req_vpn(m_ptw_req_vpn),
      .s_ptw_rsp_valid(s_ptw_rsp_valid),
      .s_ptw_rsp_id(s_ptw_rsp_id),
      .s_ptw_rsp_status(s_ptw_rsp_status),
      .s_ptw_rsp_level(2'd0),
      .s_ptw_rsp_pte(s_ptw_rsp_pte),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(2'b00),
      .m_axi_rlast(m_axi_rlast),
      .events()
  );

  function automatic [15:0] parcel(input [`HF_PA_W-1:0] pa);
    parcel = pa[16:1] ^ {pa[24:17], pa[32:25]} ^ 16'h3c5a;
  endfunction

  // Sv39 pages: a scrambled physical page, and from 0x10000 up a page fault for every fourth
  // page
  function automatic [31:0] ppn_of(input [35:0] vpn);
    ppn_of = vpn[31:0] ^ 32'h0000_7a30;
  endfunction

  function automatic bit translating();
    translating = priv != `HF_PRIV_M;
  endfunction

  function automatic bit page_faults(input [VA_W-1:0] va);
    page_faults = translating() && va[13:12] == 2'd0 && va[47:16] != 32'd0;
  endfunction

  function automatic [`HF_PA_W-1:0] pa_of(input [VA_W-1:0] va);
    pa_of = translating() ? {ppn_of(va[47:12]), va[11:0]} : `HF_PA_W'(va);
  endfunction

  function automatic [PTR_W-1:0] ptr_next(input [PTR_W-1:0] ptr);
    ptr_next = ptr[PTR_W-2:0] == `HF_FTQ_DEPTH - 1 ? {~ptr[PTR_W-1], {(PTR_W - 1) {1'b0}}} :
        ptr + 1'b1;
  endfunction

  typedef struct {
    bit [PTR_W-1:0] ptr;
    bit [VA_W-1:0] pc;
    bit [OFF_W-1:0] last;
    bit taken;
    bit [VA_W-1:0] target;
  } block_t;

  // loop body of three records: a not-taken window, then two taken blocks back to the head
  block_t body[RECORDS];

  initial begin
    body[0] = '{ptr: 0, pc: 48'h0000_0000_1000, last: 3'd7, taken: 1'b0, target: 48'h0};
    body[1] = '{ptr: 0, pc: 48'h0000_0000_1010, last: 3'd5, taken: 1'b1, target: 48'h1044};
    body[2] = '{ptr: 0, pc: 48'h0000_0000_1044, last: 3'd3, taken: 1'b1, target: 48'h1000};
  end

  int leave_pct = 8;
  block_t ftq[$];

  // Blocks queued without their final prediction: the cycle of the F2 write and the shape it
  // writes. Until then the FTQ shows the block as queued, which can be another end.
  typedef struct {
    int at;
    block_t shape;
  } late_t;
  late_t late[bit [PTR_W-1:0]];
  block_t outstanding[$];
  bit [PTR_W-1:0] next_ptr;
  bit [PTR_W-1:0] last_ptr;
  int body_next;

  int errors;
  int cycle;
  int lookups;
  int lb_issues;
  int reuses;
  int second_reads;
  int lb_delivered;
  int ic_delivered;
  int fails;
  int discards;
  int restarts;
  int waits;
  int f2_takes;
  block_t pending_y;
  bit y_due;
  int f2_stale_takes;
  int wait_hits;
  int wait_rewrites;
  int start_early;
  int unarmed;
  int keeps;
  int keeps_named_lb;
  int keeps_after_end;
  int late_waits;
  int redirect_takes;
  bit pause_push;
  bit stayed;
  int stay_fails;
  int follows;
  int behind_fails;
  int behind_holds;

  // The model's stage decides at the clock edge whether its block leaves in the cycle, so
  // that decision is known from registers for the whole cycle and serves as pop_known. The
  // stage's forecast for a block in its hand-over cycle is drawn at random, so that the
  // icache block behind a loop-buffer block both waits in IF1 and reads at once.
  logic take_open;

  always @(negedge clk) take_open <= ($urandom % 4) != 0;

  task automatic error(input string what);
    $display("ERROR %0d: %s", cycle, what);
    errors++;
  endtask

  function automatic bit record_match(input int index, input bit [VA_W-1:0] va,
                                      input bit [OFF_W-1:0] last, input bit taken,
                                      input bit [VA_W-1:0] target);
    record_match = va[VA_W-1:1] == body[index].pc[VA_W-1:1] && last == body[index].last &&
        taken == body[index].taken &&
        (!taken || target[VA_W-1:1] == body[index].target[VA_W-1:1]);
  endfunction

  // next block of the stream: mostly the loop, sometimes a block that leaves it or
  // a block at the loop head with another end
  function automatic block_t make_block();
    block_t b;
    int pick;
    pick = $urandom % 100;
    if (pick < leave_pct) begin
      b = '{ptr: 0, pc: 48'h2000 + 48'(16 * ($urandom % 64)) + 48'(2 * ($urandom % 8)),
            last: 3'd7, taken: 1'b0, target: 48'h0};
      if (translating()) b.pc[23:12] = 12'(16 + $urandom % 256);
      body_next = 0;
    end else if (pick < leave_pct + 4) begin
      b = body[0];
      b.last = 3'd4;
      b.taken = 1'b1;
      b.target = 48'h1010;
      body_next = 1;
    end else begin
      b = body[body_next];
      body_next = (body_next + 1) % RECORDS;
    end
    b.ptr = next_ptr;
    last_ptr = next_ptr;
    next_ptr = ptr_next(next_ptr);
    return b;
  endfunction

  // loop-buffer model: a captured body and the expected record of the Build E rules
  bit captured;
  int expect_index;
  bit read_reg;
  int read_index_reg;
  bit [PTR_W-1:0] read_ptr_reg;
  int lb_index[bit [PTR_W-1:0]];

  always_comb begin
    uc_lk_hit = captured && record_match(expect_index, uc_lk_va, uc_lk_end, uc_lk_taken,
                                         uc_lk_target);
    uc_lk_start = captured && uc_lk_va[VA_W-1:1] == body[expect_index].pc[VA_W-1:1];
    uc_lk_rec_end = body[expect_index].last;
    uc_lk_rec_taken = body[expect_index].taken;
    uc_lk_rec_target = body[expect_index].target;
    uc_lk_way = WAY_W'(expect_index);
  end

  // Supply runs from an issue from the loop buffer to the next end of supply, as in Build E.
  // The override that keeps a block issued on trial does not end it, and a failed trial does.
  always @(posedge clk) begin
    if (!rst_n || (rd_valid && !uc_lk_keep) || uc_fail || !captured ||
        (uc_lk_issue && !uc_lk_issue_lb) || uc_lk_drop) begin
      uc_supply <= 1'b0;
    end else if (uc_lk_issue && uc_lk_issue_lb) begin
      uc_supply <= 1'b1;
    end
  end

  // The wait for the final prediction is armed by a redirect that keeps its block in a
  // supply, or by one that drops the block whose IF0 issue without a hit ended the supply in
  // the cycle before. armed_late marks an arming by the second kind alone.
  bit armed;
  bit armed_late;
  bit ended_by_issue;
  bit [PTR_W-1:0] ended_ptr;

  always @(posedge clk) begin
    if (!rst_n || (rd_valid && rd_all)) begin
      armed <= 1'b0;
      armed_late <= 1'b0;
    end else if (rd_valid && (uc_supply || (ended_by_issue && tb_dropped(ended_ptr)))) begin
      armed <= 1'b1;
      if (!armed && !uc_supply) armed_late <= 1'b1;
    end
    ended_by_issue <= rst_n && uc_supply && uc_lk_issue && !uc_lk_issue_lb && !rd_valid;
    ended_ptr <= uc_lk_ptr;
  end

  // F0 of the override phase: one block a cycle, written by F2 two cycles later, and an
  // override in the cycle after when F2 disagrees with F0. The override keeps its block and
  // drops the younger ones, and F0's next block is shown in its cycle.
  typedef struct {
    int at;
    block_t final_shape;
    bit differs;
    bit shape;
    int rec_after;
  } f2_t;
  f2_t f2_due[bit [PTR_W-1:0]];
  bit f0_on;
  int f0_left;
  bit f0_redirect;
  bit follow_target;
  int kept_outstanding;
  bit drop_pending;
  int overrides;
  int overrides_in_if1;
  int conversions;
  int convert_reads;
  int convert_delivered;
  int history_keeps;
  // blocks issued on trial and how their first IF1 cycle ended
  int trials;
  int trial_keeps;
  int trial_drops;
  int trial_redirects;
  int trial_ends;
  bit trial_new;
  bit trial_due;
  bit trial_now;
  bit trial_kept;
  bit [PTR_W-1:0] trial_new_ptr;
  bit [PTR_W-1:0] trial_due_ptr;
  int trial_new_index;
  int trial_due_index;
  bit converted[bit [PTR_W-1:0]];
  // shape that an override wrote into the fetch buffer for a block fetch has taken
  block_t rewritten[bit [PTR_W-1:0]];
  block_t rewrite_next;
  int rewritten_lookups;
  int rejoins;
  bit rewrite_due;

  // open icache block X issued in an override's cycle, then block Y at the next window's start
  int open_state;
  bit [PTR_W-1:0] open_x_ptr;
  bit [PTR_W-1:0] open_y_ptr;
  int open_in_redirect;
  int open_later;
  int open_checked;
  int open_hits_refused;

  // the block issued last and whether it went through the icache, and the final shape that
  // an override of that block gives it
  bit last_valid;
  bit last_icache;
  bit [PTR_W-1:0] last_issued;
  bit final_valid;
  // blocks issued since they were taken from the FTQ, and whether the last issue went
  // through the icache
  bit issued_path[bit [PTR_W-1:0]];
  bit final_open;
  bit [PTR_W-1:0] final_ptr;
  int final_open_refused;
  int final_closed_taken;

  function automatic bit tb_dropped(input bit [PTR_W-1:0] ptr);
    bit older;
    older = ptr[PTR_W-1] != rd_ptr[PTR_W-1] ? ptr[PTR_W-2:0] < rd_ptr[PTR_W-2:0] :
        ptr[PTR_W-2:0] > rd_ptr[PTR_W-2:0];
    tb_dropped = rd_valid && (rd_all || older || (ptr == rd_ptr && !rd_keep));
  endfunction

  function automatic bit in_ftq(input bit [PTR_W-1:0] ptr);
    in_ftq = 1'b0;
    foreach (ftq[i]) if (ftq[i].ptr == ptr) in_ftq = 1'b1;
  endfunction

  function automatic bit [VA_W-1:0] next_start(input block_t b);
    next_start = b.taken ? b.target : {b.pc[VA_W-1:4], 4'd0} + VA_W'(2 * (int'(b.last) + 1));
  endfunction

  task automatic f0_push(input block_t f0_shape, input block_t final_shape, input bit shape,
                         input bit differs);
    f2_due[f0_shape.ptr] = '{at: cycle + 3, final_shape: final_shape, differs: differs,
                             shape: shape, rec_after: body_next};
    late[f0_shape.ptr] = '{at: cycle + 3, shape: final_shape};
    ftq.push_back(f0_shape);
  endtask

  task automatic f0_step();
    bit found;
    bit [PTR_W-1:0] named;
    if (f0_redirect) begin
      rd_valid = 1'b0;
      rd_keep = 1'b0;
      ovr_pending = 1'b0;
      f0_redirect = 1'b0;
    end
    found = 1'b0;
    foreach (f2_due[q]) if (f2_due[q].at == cycle) begin
      named = q;
      found = 1'b1;
    end
    if (found) begin
      f2_t due;
      int at_ftq;
      due = f2_due[named];
      f2_due.delete(named);
      if (due.differs) begin
        rd_valid = 1'b1;
        rd_keep = 1'b1;
        rd_ptr = named;
        ovr_pending = 1'b1;
        ovr_shape = due.shape;
        ovr_end = due.final_shape.last;
        ovr_taken = due.final_shape.taken;
        ovr_target = due.final_shape.target;
        f0_redirect = 1'b1;
        overrides++;
        if (dut.u_issue.if1_valid_reg && dut.u_issue.if1_uc_reg && dut.if1_ptr_reg == named) begin
          overrides_in_if1++;
        end

        // The FTQ rewrites the named block and rewinds. Fetch drops the younger blocks in this
        // cycle, so the model drops them after its checks of the cycle.
        at_ftq = -1;
        foreach (ftq[i]) if (ftq[i].ptr == named) at_ftq = i;
        if (at_ftq >= 0) begin
          ftq[at_ftq] = due.final_shape;
          while (ftq.size() > at_ftq + 1) begin
            late.delete(ftq[$].ptr);
            f2_due.delete(ftq[$].ptr);
            void'(ftq.pop_back());
          end
        end else begin
          kept_outstanding = 0;
          foreach (outstanding[i]) if (outstanding[i].ptr == named) kept_outstanding = i + 1;
          if (kept_outstanding > 0) begin
            rewrite_next = due.final_shape;
            rewrite_due = 1'b1;
          end
          for (int i = kept_outstanding; i < outstanding.size(); i++) begin
            late.delete(outstanding[i].ptr);
            f2_due.delete(outstanding[i].ptr);
          end
          drop_pending = 1'b1;
          foreach (ftq[i]) begin
            late.delete(ftq[i].ptr);
            f2_due.delete(ftq[i].ptr);
          end
          ftq.delete();
        end
        next_ptr = ptr_next(named);
        body_next = due.rec_after;

        // now and then F0's next block is an open block that misses, and the block after it
        // starts the next window with the body's second record
        if (open_state == 0 && ($urandom % 2) == 0 && f0_left > 1) begin
          block_t x;
          block_t y;
          x = '{ptr: next_ptr, pc: 48'h1002, last: 3'd7, taken: 1'b0, target: 48'h0};
          y = body[1];
          y.ptr = ptr_next(next_ptr);
          next_ptr = ptr_next(y.ptr);
          last_ptr = y.ptr;
          body_next = 2;
          f0_push(x, x, 1'b0, 1'b0);
          open_x_ptr = x.ptr;
          open_y_ptr = y.ptr;
          open_state = 1;
          pending_y = y;
          y_due = 1'b1;
          f0_left -= 2;
          return;
        end
      end
    end

    if (y_due) begin
      f0_push(pending_y, pending_y, 1'b0, 1'b0);
      y_due = 1'b0;
    end else if (f0_left > 0 && ftq.size() < 3) begin
      block_t b;
      int pick;
      b = make_block();
      pick = $urandom % 100;
      if (b.pc[47:12] == 36'd1 && pick < 12) begin
        f0_push(b, other_shape(b), 1'b1, 1'b1);
        f2_due[b.ptr].rec_after = 0;
      end else if (b.pc[47:12] == 36'd1 && pick < 20) begin
        f0_push(other_shape(b), b, 1'b1, 1'b1);
      end else if (pick < 26) begin
        f0_push(b, b, 1'b0, 1'b1);
      end else begin
        f0_push(b, b, 1'b0, 1'b0);
      end
      f0_left--;
    end
  endtask

  // delivery stage model
  bit stage_valid;
  bit [PTR_W-1:0] stage_ptr;
  int stage_read_index;

  // Long holds of the stage: no write and no failure for the length of the hold, then the
  // block is written. With sync, walk responses wait for the end of a hold and come in its
  // last cycle, so wk_done falls in the cycle the stage writes its block.
  bit holds_on;
  bit sync;
  int hold_left;
  int hold_age;
  bit hold_end;
  int holds;
  int hold_reads;
  int report_at_release;

  // walker: one response per cycle, 2 to 30 cycles after the request
  typedef struct {
    bit id;
    bit [35:0] vpn;
    int delay;
  } walk_t;
  walk_t walks[$];
  int walk_count;

  // AXI slave: one burst at a time, a few cycles after its address
  bit burst_valid;
  bit [`HF_PA_W-1:0] burst_addr;
  bit [`HF_AXI_ID_W-1:0] burst_id;
  int burst_beat;
  int burst_delay;

  always @(negedge clk) begin
    #2;
    fp_ready <= f0_on || ($urandom % 4) != 0;
    m_axi_arready <= !burst_valid && ($urandom % 3) != 0;
    m_axi_rvalid <= 1'b0;
    m_axi_rlast <= 1'b0;
    if (burst_valid && burst_delay <= 0 && rst_n) begin
      m_axi_rvalid <= 1'b1;
      m_axi_rid <= burst_id;
      m_axi_rlast <= burst_beat == 3;
      for (int k = 0; k < 8; k++) begin
        m_axi_rdata[16*k+:16] <= parcel(burst_addr + `HF_PA_W'(16 * burst_beat + 2 * k));
      end
    end

    foreach (ftq[i]) if (late.exists(ftq[i].ptr) && cycle >= late[ftq[i].ptr].at) begin
      if (i == 0 && uc_supply && armed && ftq[i] != late[ftq[i].ptr].shape) wait_rewrites++;
      ftq[i] = late[ftq[i].ptr].shape;
      late.delete(ftq[i].ptr);
    end
    if (f0_on && rst_n) f0_step();
    fq_valid <= ftq.size() != 0 && rst_n && !(rd_valid && rd_all);
    fq_final <= ftq.size() != 0 && !late.exists(ftq[0].ptr);
    fq_in_f2 <= ftq.size() != 0 && late.exists(ftq[0].ptr) && late[ftq[0].ptr].at == cycle + 1;
    if (ftq.size() != 0) begin
      fq_ptr <= ftq[0].ptr;
      fq_start_pc <= ftq[0].pc;
      fq_end <= ftq[0].last;
      fq_taken <= ftq[0].taken;
      fq_target <= ftq[0].target;
    end

    // the stage holds its block until the older icache blocks have left fetch
    // A stay with the wait flag low is the stage's wait for the next block's prediction of
    // a straddle, which its registers do not show.
    uc_pop  <= 1'b0;
    uc_fail <= 1'b0;
    uc_stay <= 1'b0;
    if (stage_valid && rst_n && !rd_valid && !outq_busy && hold_left == 0) begin
      int pick;
      pick = $urandom % 100;
      if (hold_end) uc_pop <= 1'b1;
      else if (pick < 6) uc_fail <= 1'b1;
      else if (pick < (f0_on ? 90 : 60)) uc_pop <= 1'b1;
      else if (pick < 66) uc_stay <= 1'b1;
    end

    m_ptw_req_ready <= ($urandom % 3) != 0;
    s_ptw_rsp_valid <= 1'b0;
    if (walks.size() != 0 && rst_n && (sync && hold_left > 0 ? hold_left == 1 : walks[0].delay <= 0)) begin
      s_ptw_rsp_valid <= 1'b1;
      s_ptw_rsp_id <= walks[0].id;
      s_ptw_rsp_status <= page_faults({walks[0].vpn, 12'd0}) ? `HF_PTW_PF : `HF_PTW_OK;
      s_ptw_rsp_pte <= {10'd0, 12'd0, ppn_of(walks[0].vpn), 10'b00_1100_1011};
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      burst_valid <= 1'b0;
      stage_valid <= 1'b0;
      uc_busy <= 1'b0;
      read_reg <= 1'b0;
      uc_cmp_ok <= 1'b0;
      expect_index <= 0;
    end else begin
      // blocks younger than an override's block leave the model in its cycle
      if (drop_pending) begin
        while (outstanding.size() > kept_outstanding) begin
          lb_index.delete(outstanding[$].ptr);
          converted.delete(outstanding[$].ptr);
          void'(outstanding.pop_back());
        end
        drop_pending = 1'b0;
      end

      // lookups present the block at their pointer, and a block that issued from
      // the loop buffer is not looked up again while it keeps its record
      if (uc_lk_issue) begin
        block_t b;
        bit found;
        lookups++;
        if (uc_lk_rejoin) rejoins++;
        found = 0;
        foreach (outstanding[i]) if (outstanding[i].ptr == uc_lk_ptr) begin
          b = outstanding[i];
          found = 1;
        end
        if (found && rewritten.exists(uc_lk_ptr)) begin
          b = rewritten[uc_lk_ptr];
          rewritten_lookups++;
        end
        if (!found && fq_valid && fq_ready && fq_ptr == uc_lk_ptr) begin
          b = ftq[0];
          found = 1;
        end
        if (!found) error($sformatf("lookup of pointer %0d, which fetch does not hold",
                                    uc_lk_ptr));
        else if (uc_lk_va != b.pc || uc_lk_end != b.last || uc_lk_taken != b.taken ||
                 (b.taken && uc_lk_target != b.target)) begin
          error($sformatf("lookup of pointer %0d shows %h end %0d taken %0d target %h, not end %0d taken %0d",
                          uc_lk_ptr, uc_lk_va, uc_lk_end, uc_lk_taken, uc_lk_target, b.last, b.taken));
        end
        if (lb_index.exists(uc_lk_ptr)) begin
          error($sformatf("pointer %0d looked up again while it holds record %0d", uc_lk_ptr,
                          lb_index[uc_lk_ptr]));
        end
        if (uc_lk_issue_lb) begin
          lb_issues++;
          lb_index[uc_lk_ptr] = expect_index;
        end
        // a trial is the FTQ head in its F2 cycle, in an armed supply, with record e's start
        if (uc_lk_issue_lb && !uc_lk_hit) begin
          trials++;
          if (!(dut.issue_new && fq_in_f2 && !fq_final && uc_supply && armed && !rd_valid)) begin
            error($sformatf("pointer %0d issued on trial outside the F2 cycle of an armed supply",
                            uc_lk_ptr));
          end
          trial_new = 1'b1;
          trial_new_ptr = uc_lk_ptr;
          trial_new_index = expect_index;
        end
      end
      if (uc_lk_issue_lb && !(uc_lk_issue && (uc_lk_hit || uc_lk_start))) begin
        error("loop-buffer issue without a lookup hit or a matching start");
      end
      if ((dut.issue_fb || dut.issue_new) && !uc_lk_issue && dut.u_issue.issue_uc) reuses++;

      // expected record
      if ((rd_valid && rd_all) || uc_fail || !captured) expect_index <= 0;
      else if (uc_lk_issue && uc_lk_issue_lb) expect_index <= (expect_index + 1) % RECORDS;
      else if (uc_lk_issue && follow_target) begin
        block_t b;
        int index;
        b = '{ptr: uc_lk_ptr, pc: uc_lk_va, last: uc_lk_end, taken: uc_lk_taken,
              target: uc_lk_target};
        index = 0;
        for (int r = RECORDS - 1; r >= 0; r--) if (body[r].pc == next_start(b)) index = r;
        expect_index <= index;
      end else if (uc_lk_issue || (rd_valid && !uc_lk_keep) || uc_lk_drop) expect_index <= 0;

      // IF1 read of the record index that the block was issued with, or the second read of
      // the IF2 block that waits behind the stage
      read_reg <= uc_rd_valid;
      uc_cmp_ok <= uc_rd_valid && captured;
      if (uc_rd_valid) begin
        logic [PTR_W-1:0] reader;
        reader = dut.u_issue.uc_hold ? dut.if2_ptr_reg : dut.u_issue.if1_ptr_reg;
        if (dut.u_issue.uc_hold) second_reads++;
        read_index_reg <= uc_rd_way;
        read_ptr_reg <= reader;
        if (tb_dropped(reader)) begin
        end else if (converted.exists(reader)) begin
          error($sformatf("record read for pointer %0d after its override", reader));
        end else if (!lb_index.exists(reader)) begin
          error($sformatf("record read for pointer %0d, which issued without a hit", reader));
        end else if (lb_index[reader] != int'(uc_rd_way)) begin
          error($sformatf("pointer %0d reads record %0d, issued with %0d", reader, uc_rd_way,
                          lb_index[reader]));
        end
      end
      // a read that the model refuses sends the block through the icache
      if (read_reg && !uc_cmp_ok) lb_index.delete(read_ptr_reg);

      // An override that changes the shape of the loop-buffer block in IF1 sends that block
      // through the ITLB and the icache in the same cycle. One that changes only history bits
      // or a stack operation leaves it a loop-buffer block.
      // A block issued on trial stays in the loop buffer only when the override of its first
      // IF1 cycle gives it the shape of its record, and otherwise goes through the icache.
      trial_kept = 1'b0;
      trial_now = trial_due && dut.u_issue.if1_valid_reg && dut.if1_ptr_reg == trial_due_ptr &&
          !dut.if1_kill;
      if (trial_now) begin
        bit keep;
        keep = ovr_pending && ovr_shape && rd_valid && rd_keep && !rd_all &&
            rd_ptr == trial_due_ptr &&
            record_match(trial_due_index, body[trial_due_index].pc, ovr_end, ovr_taken, ovr_target);
        if (keep) begin
          trial_keeps++;
          trial_kept = 1'b1;
          if (!dut.if1_uc || !uc_lk_keep || uc_lk_drop) begin
            error($sformatf("pointer %0d given its record's shape left the loop buffer", rd_ptr));
          end
        end else begin
          if (rd_valid) trial_redirects++;
          else trial_drops++;
          converted[trial_due_ptr] = 1'b1;
          if (dut.if1_uc || uc_lk_keep || uc_lk_drop == rd_valid) begin
            error($sformatf("pointer %0d on trial without its record's shape stayed in the loop buffer",
                            trial_due_ptr));
          end
        end
      end else if (uc_lk_keep || uc_lk_drop) begin
        error("trial decided with no block on trial in IF1");
      end
      trial_due = trial_new;
      trial_due_ptr = trial_new_ptr;
      trial_due_index = trial_new_index;
      trial_new = 1'b0;

      if (ovr_pending && rd_valid && rd_keep && !rd_all && rd_ptr == dut.if1_ptr_reg &&
          dut.u_issue.if1_valid_reg && dut.u_issue.if1_uc_reg && !dut.if1_kill && !trial_now) begin
        if (ovr_shape) begin
          conversions++;
          converted[rd_ptr] = 1'b1;
          if (dut.if1_uc || !dut.u_itlb.lk_valid) begin
            error($sformatf("pointer %0d named in IF1 by an override did not look up the ITLB",
                            rd_ptr));
          end
          if (dut.u_icache.rd_fire && !dut.u_icache.rd_probe) begin
            convert_reads++;
          end else if (!dut.u_issue.if1_wait && dut.ic_rd_ready) begin
            error($sformatf("pointer %0d named in IF1 by an override read no icache way", rd_ptr));
          end
        end else begin
          history_keeps++;
          if (!dut.if1_uc) error($sformatf("pointer %0d converted without a shape change", rd_ptr));
        end
      end
      if (uc_take && converted.exists(uc_take_ptr)) begin
        error($sformatf("pointer %0d handed to the delivery stage after its override", uc_take_ptr));
      end

      // The block after an open icache block that was issued in a redirect cycle does not
      // start from the loop buffer, because the redirect kept the open block.
      if (dut.issue_fb || dut.issue_new || dut.replay_now) begin
        bit [PTR_W-1:0] issued;
        issued = dut.replay_now ? dut.if2_ptr_reg : dut.issue_fb ? dut.issue_ptr : fq_ptr;
        if (open_state == 1 && issued == open_x_ptr) begin
          if (rd_valid && !dut.replay_now) begin
            open_in_redirect++;
            open_state = 2;
          end else begin
            open_later++;
            open_state = 0;
          end
        end else if (open_state == 2 && issued == open_y_ptr && !dut.replay_now &&
                     !uc_fail && !dut.head_fail) begin
          open_checked++;
          if (uc_lk_hit) open_hits_refused++;
          if (uc_lk_issue_lb) begin
            error($sformatf("pointer %0d issued from the loop buffer behind open icache block %0d",
                            open_y_ptr, open_x_ptr));
          end
          open_state = 0;
        end else if (open_state == 2) begin
          open_state = 0;
        end
      end else if (open_state == 2 && (uc_fail || dut.head_fail)) begin
        open_state = 0;
      end

      // After an override of an issued block on the icache path or sent there by the
      // override, the next block at a window start takes the loop buffer exactly when the
      // final shape of that block does not run to its window end.
      if (ovr_pending && rd_valid && rd_keep && !rd_all && issued_path.exists(rd_ptr) &&
          !in_ftq(rd_ptr) &&
          (issued_path[rd_ptr] || (ovr_shape && dut.u_issue.if1_valid_reg && !trial_kept &&
                                   dut.u_issue.if1_uc_reg && dut.if1_ptr_reg == rd_ptr))) begin
        final_valid = 1'b1;
        final_open = ovr_end == 3'd7 && !ovr_taken;
        final_ptr = rd_ptr;
      end
      if (uc_fail || (dut.head_fail && !dut.replay_now)) begin
        final_valid = 1'b0;
        last_valid = 1'b0;
        issued_path.delete();
      end else if (dut.issue_fb || dut.issue_new || dut.replay_now) begin
        if (final_valid && !dut.replay_now && uc_lk_issue && uc_lk_hit &&
            uc_lk_va[3:0] == 4'd0) begin
          if (final_open) final_open_refused++;
          else final_closed_taken++;
          if (uc_lk_issue_lb == final_open) begin
            error($sformatf("pointer %0d %0s the loop buffer behind %0d, whose final shape %0s",
                            uc_lk_ptr, final_open ? "took" : "was refused", final_ptr,
                            final_open ? "is open" : "is closed"));
          end
        end
        final_valid = 1'b0;
        last_valid = 1'b1;
        last_issued = dut.replay_now ? dut.if2_ptr_reg : dut.issue_fb ? dut.issue_ptr : fq_ptr;
        last_icache = dut.replay_now || !dut.u_issue.issue_uc;
        issued_path[last_issued] = last_icache;
      end else if (tb_dropped(last_issued)) begin
        final_valid = 1'b0;
        last_valid = 1'b0;
      end

      // delivery stage
      if (uc_take && !(f0_on && tb_dropped(uc_take_ptr))) begin
        bit found;
        found = 0;
        foreach (outstanding[i]) if (outstanding[i].ptr == uc_take_ptr) begin
          found = 1;
          // the record matches the shape the block was looked up with, before or after an
          // override rewrote it
          if (!record_match(read_index_reg, outstanding[i].pc, outstanding[i].last,
                            outstanding[i].taken, outstanding[i].target) &&
              !(rewritten.exists(uc_take_ptr) &&
                record_match(read_index_reg, rewritten[uc_take_ptr].pc,
                             rewritten[uc_take_ptr].last, rewritten[uc_take_ptr].taken,
                             rewritten[uc_take_ptr].target))) begin
            error($sformatf("pointer %0d taken with record %0d", uc_take_ptr, read_index_reg));
          end
        end
        if (!found) error($sformatf("take of pointer %0d, which fetch does not hold", uc_take_ptr));
        if (!read_reg || read_ptr_reg != uc_take_ptr) error("take without the read of its block");
        if (stage_valid && !uc_pop) error("take while the stage holds a block");
      end
      if (uc_pop) begin
        if (outstanding.size() == 0 || outstanding[0].ptr != stage_ptr) begin
          error($sformatf("loop-buffer block %0d delivered out of order", stage_ptr));
        end else begin
          void'(outstanding.pop_front());
        end
        lb_index.delete(stage_ptr);
        lb_delivered++;
      end
      if (uc_fail) begin
        lb_index.delete(stage_ptr);
        fails++;
      end
      if (rd_valid && rd_all) begin
        stage_valid <= 1'b0;
        uc_busy <= 1'b0;
      end else if (uc_take && !(f0_on && tb_dropped(uc_take_ptr))) begin
        stage_valid <= 1'b1;
        uc_busy <= 1'b1;
        stage_ptr <= uc_take_ptr;
      end else if (uc_pop || uc_fail) begin
        stage_valid <= 1'b0;
        uc_busy <= 1'b0;
      end

      // icache blocks
      if (fp_valid && fp_ready && !(f0_on && tb_dropped(fp_ptr))) begin
        bit [WIN_W-1:0] data;
        bit [`HF_PA_W-1:0] window;
        if (outstanding.size() == 0 || outstanding[0].ptr != fp_ptr) begin
          error($sformatf("icache block %0d delivered out of order", fp_ptr));
        end else begin
          window = pa_of(outstanding[0].pc) & ~`HF_PA_W'(WIN_BYTES - 1);
          for (int k = 0; k < WIN_BYTES / 2; k++) data[16*k+:16] = parcel(window + `HF_PA_W'(2 * k));
          if (fp_pc != outstanding[0].pc || fp_fault != page_faults(outstanding[0].pc) ||
              (fp_fault ? fp_cause != `HF_XC_IPF : fp_data != data)) begin
            error($sformatf("icache block %0d: pc %h fault %0d", fp_ptr, fp_pc, fp_fault));
          end
          void'(outstanding.pop_front());
        end
        lb_index.delete(fp_ptr);
        if (converted.exists(fp_ptr)) convert_delivered++;
        converted.delete(fp_ptr);
        ic_delivered++;
      end

      // An icache block right behind a loop-buffer block in IF2 reads at once and is delivered
      // in the cycle that block leaves the stage. It also fails in IF2 when that block stays in
      // the stage. Any other icache block fails behind the stage only in the cycle after a stay
      // with the wait flag low.
      if (dut.head_fail && !dut.u_track.if2_uc_reg && uc_busy) begin
        if (stayed) begin
          stay_fails++;
        end else if (dut.if2_ptr_reg == ptr_next(stage_ptr)) begin
          // as the head it would fail too when the stage's block leaves: a miss, a walk or a
          // wrong way
          if (!uc_pop) behind_fails++;
        end else begin
          error($sformatf("icache block %0d failed in IF2 while the stage holds %0d",
                          dut.if2_ptr_reg, stage_ptr));
        end
      end
      stayed <= stage_valid && uc_stay;
      if (dut.u_issue.if1_valid_reg && !dut.if1_uc && !dut.if1_advance && !dut.if1_kill &&
          dut.if2_valid_reg && dut.u_track.if2_uc_reg && dut.if1_ptr_reg == ptr_next(dut.if2_ptr_reg) &&
          !(stage_valid && !uc_pop && !uc_fail && !uc_stay)) begin
        behind_holds++;
        if (take_open && !dut.u_issue.if1_own_hold && !dut.outq_busy) begin
          error($sformatf("icache block %0d held in IF1 behind a block forecast to leave", dut.if1_ptr_reg));
        end
      end
      if (dut.u_track.pop_second) begin
        follows++;
        if (!uc_pop || dut.if2_ptr_reg != ptr_next(stage_ptr)) begin
          error($sformatf("icache block %0d delivered while the stage keeps %0d", dut.if2_ptr_reg,
                          stage_ptr));
        end
      end

      // While a supply runs and the wait is armed, the FTQ head is taken only with its final
      // prediction, or in the cycle F2 writes it when it hits the loop buffer and no buffered
      // block is to issue. The first block of a supply is not held.
      if (fq_valid && uc_supply && armed && !fq_final && !fq_in_f2) begin
        waits++;
        if (armed_late) late_waits++;
        if (captured && record_match(expect_index, fq_start_pc, fq_end, fq_taken, fq_target)) begin
          wait_hits++;
        end
      end
      if (fq_valid && fq_ready && !fq_final) begin
        if (trial_now && !trial_kept) begin
          trial_ends++;
        end else if (uc_supply && armed && !rd_valid && !fq_in_f2) begin
          error($sformatf("pointer %0d taken before its F2 cycle while a supply runs", fq_ptr));
        end else if (uc_supply && armed && !rd_valid) begin
          if (!(uc_lk_hit || uc_lk_start) || dut.fb_candidate) begin
            error($sformatf("pointer %0d taken in its F2 cycle without a hit or a matching start", fq_ptr));
          end
          f2_takes++;
          if (late.exists(fq_ptr) && late[fq_ptr].shape != ftq[0]) f2_stale_takes++;
        end else if (uc_supply) begin
          unarmed++;
        end else begin
          start_early++;
        end
      end

      // A redirect ends the supply, so the head shown in its cycle is never held for its
      // prediction, and neither is a head while the wait is not armed.
      if (fq_valid && rd_valid && !rd_all) begin
        if (fq_ready) redirect_takes++;
        else if (!dut.fb_full && !trial_kept) error($sformatf("FTQ head %0d held in the cycle of a keeping redirect", fq_ptr));
      end
      if (fq_valid && !fq_ready && !dut.fb_full && !armed && !(rd_valid && rd_all)) begin
        error($sformatf("FTQ head %0d held while the wait is not armed", fq_ptr));
      end
      if (fq_valid && !fq_ready && !dut.fb_full && fq_in_f2 && uc_lk_hit && !dut.fb_candidate &&
          !(rd_valid && rd_all)) begin
        error($sformatf("FTQ head %0d held in its F2 cycle with a hit", fq_ptr));
      end

      // FTQ dequeue; a pointer handed out again starts without a record
      if (fq_valid && fq_ready) begin
        late.delete(fq_ptr);
        converted.delete(fq_ptr);
        rewritten.delete(fq_ptr);
        if (!dut.issue_new) issued_path.delete(fq_ptr);
      end
      // the buffer takes the override's shape at the end of the override's cycle
      if (rewrite_due) begin
        rewritten[rewrite_next.ptr] = rewrite_next;
        rewrite_due = 1'b0;
      end
      if (fq_valid && fq_ready) begin
        if (!uc_lk_issue_lb || uc_lk_ptr != fq_ptr) lb_index.delete(fq_ptr);
        outstanding.push_back(ftq.pop_front());
      end

      // AXI
      if (burst_valid) burst_delay <= burst_delay - 1;
      if (m_axi_arvalid && m_axi_arready) begin
        burst_valid <= 1'b1;
        burst_addr <= m_axi_araddr;
        burst_id <= m_axi_arid;
        burst_beat <= 0;
        burst_delay <= 2 + ($urandom % 6);
      end else if (m_axi_rvalid && m_axi_rready) begin
        burst_beat <= burst_beat + 1;
        if (m_axi_rlast) burst_valid <= 1'b0;
      end
    end
  end

  // stage holds, icache reads late in a hold, walks
  always @(posedge clk) begin
    if (!rst_n || rd_valid) begin
      hold_left <= 0;
      hold_age <= 0;
      hold_end <= 1'b0;
    end else begin
      if (uc_pop || uc_fail) hold_end <= 1'b0;
      if (hold_end && uc_pop && dut.u_issue.if1_wake) report_at_release++;
      if (uc_take && holds_on && (($urandom % 6) == 0 || (sync && outstanding.size() > 1 &&
          outstanding[1].pc[47:12] != 36'd1 && ($urandom % 2) == 0))) begin
        hold_left <= 200 + $urandom % 100;
        hold_age <= 0;
        holds++;
      end else if (hold_left > 0) begin
        hold_left <= hold_left - 1;
        hold_age <= hold_age + 1;
        if (hold_left == 1) hold_end <= 1'b1;
        if (hold_age >= 100 && dut.u_icache.rd_fire && !dut.u_icache.rd_probe) begin
          hold_reads++;
          error($sformatf("icache read %0d cycles into a hold of the stage", hold_age));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walks.delete();
    end else begin
      foreach (walks[i]) walks[i].delay--;
      if (s_ptw_rsp_valid) void'(walks.pop_front());
      if (m_ptw_req_valid && m_ptw_req_ready) begin
        walks.push_back('{id: m_ptw_req_id, vpn: m_ptw_req_vpn, delay: 2 + $urandom % 29});
        walk_count++;
      end
    end
  end

  // every block of the stream once, in order, on one of the two paths
  task automatic run(input int blocks);
    int start;
    for (int n = 0; n < blocks; n++) begin
      @(negedge clk);
      ftq.push_back(make_block());
      while (ftq.size() > 6) @(negedge clk);
    end
    start = cycle;
    while ((ftq.size() != 0 || outstanding.size() != 0) && cycle - start < 4000) @(negedge clk);
    if (ftq.size() != 0 || outstanding.size() != 0) begin
      error($sformatf("%0d blocks not delivered", ftq.size() + outstanding.size()));
    end
  endtask

  // Each block is final two or three cycles after it is queued, as F2 writes it, and the FTQ
  // holds at most two, so fetch reaches a block before its write. A quarter of the blocks at
  // the body's starts show another end until then.
  function automatic block_t other_shape(input block_t b);
    other_shape = b;
    if (b.taken) begin
      other_shape.last = 3'd7;
      other_shape.taken = 1'b0;
      other_shape.target = 48'h0;
    end else begin
      other_shape.last = 3'd4;
      other_shape.taken = 1'b1;
      other_shape.target = b.pc + 48'h10;
    end
  endfunction

  task automatic run_late(input int blocks);
    int start;
    for (int n = 0; n < blocks; n++) begin
      block_t b;
      @(negedge clk);
      while (ftq.size() > 1 || pause_push) @(negedge clk);
      b = make_block();
      late[b.ptr] = '{at: cycle + 2 + $urandom % 2, shape: b};
      if (b.pc[47:12] == 36'd1 && ($urandom % 4) == 0) b = other_shape(b);
      ftq.push_back(b);
    end
    start = cycle;
    while ((ftq.size() != 0 || outstanding.size() != 0) && cycle - start < 4000) @(negedge clk);
    if (ftq.size() != 0 || outstanding.size() != 0) begin
      error($sformatf("%0d blocks not delivered", ftq.size() + outstanding.size()));
    end
  endtask

  // A redirect that names the youngest block and keeps it, as an override: nothing is
  // dropped and the supply ends. The stream stops until that block has issued from the loop
  // buffer, or for 40 cycles, and F0's next entry is shown in the redirect cycle, not yet final.
  task automatic keep_redirect();
    block_t b;
    int waited;
    pause_push = 1'b1;
    waited = 0;
    @(negedge clk);
    while (!(uc_supply && lb_index.exists(last_ptr)) && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    if (lb_index.exists(last_ptr)) keeps_named_lb++;
    rd_valid = 1'b1;
    rd_keep = 1'b1;
    rd_ptr = last_ptr;
    ovr_pending = 1'b1;
    ovr_shape = $urandom_range(1);
    ovr_end = '0;
    ovr_taken = 1'b0;
    ovr_target = '0;
    foreach (outstanding[i]) if (outstanding[i].ptr == last_ptr) begin
      ovr_end = outstanding[i].last;
      ovr_taken = outstanding[i].taken;
      ovr_target = outstanding[i].target;
    end
    b = make_block();
    late[b.ptr] = '{at: cycle + 3, shape: b};
    ftq.push_back(b);
    @(posedge clk);
    #1;
    @(negedge clk);
    rd_valid = 1'b0;
    rd_keep = 1'b0;
    ovr_pending = 1'b0;
    pause_push = 1'b0;
    keeps++;
  endtask

  // In the cycle after an IF0 issue without a hit ended the supply, an override of the block
  // before it keeps that block, without a change of shape, and drops the missed block and
  // every younger one. This is F2's override of an exit block that the micro-BTB ran past,
  // whose next block missed at IF0 one cycle before. The stream goes on behind the named
  // block, from the body's head.
  task automatic keep_after_end();
    block_t b;
    int waited;
    int kept;
    bit [PTR_W-1:0] named;
    waited = 0;
    @(negedge clk);
    while (!ended_by_issue && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (!ended_by_issue) return;
    pause_push = 1'b1;
    named = ended_ptr - 1'b1;
    if (ended_ptr[PTR_W-2:0] == 0) named = {~ended_ptr[PTR_W-1], (PTR_W - 1)'(`HF_FTQ_DEPTH - 1)};
    kept = 0;
    foreach (outstanding[i]) if (outstanding[i].ptr == named) kept = i + 1;
    if (!uc_supply) keeps_after_end++;
    rd_valid = 1'b1;
    rd_keep = 1'b1;
    rd_ptr = named;
    ovr_pending = 1'b1;
    ovr_shape = 1'b0;
    ovr_end = '0;
    ovr_taken = 1'b0;
    ovr_target = '0;
    for (int i = kept; i < outstanding.size(); i++) late.delete(outstanding[i].ptr);
    foreach (ftq[i]) late.delete(ftq[i].ptr);
    ftq.delete();
    kept_outstanding = kept;
    drop_pending = 1'b1;
    next_ptr = ptr_next(named);
    body_next = 0;
    b = make_block();
    late[b.ptr] = '{at: cycle + 3, shape: b};
    ftq.push_back(b);
    @(posedge clk);
    #1;
    @(negedge clk);
    rd_valid = 1'b0;
    rd_keep = 1'b0;
    ovr_pending = 1'b0;
    pause_push = 1'b0;
    keeps++;
  endtask

  // F0 and F2 run the stream, one block a cycle while the FTQ has room
  task automatic run_override(input int blocks);
    int start;
    f0_left = blocks;
    f0_on = 1'b1;
    while (f0_left > 0 || y_due) @(negedge clk);
    start = cycle;
    while ((ftq.size() != 0 || outstanding.size() != 0 || f2_due.size() != 0) &&
           cycle - start < 4000) begin
      @(negedge clk);
    end
    if (ftq.size() != 0 || outstanding.size() != 0) begin
      error($sformatf("%0d blocks not delivered", ftq.size() + outstanding.size()));
    end
    @(negedge clk);
    f0_on = 1'b0;
  endtask

  // restart: every block is dropped, and the stream goes on after the last pointer
  task automatic restart();
    @(negedge clk);
    rd_valid = 1'b1;
    rd_all = 1'b1;
    ftq.delete();
    late.delete();
    @(posedge clk);
    #1;
    outstanding.delete();
    lb_index.delete();
    @(negedge clk);
    rd_valid = 1'b0;
    rd_all = 1'b0;
    body_next = 0;
    restarts++;
  endtask

  initial begin
    wait (cycle == WATCHDOG);
    $display("FAIL tb_fetch_lb: watchdog at %0d cycles", WATCHDOG);
    $fatal(1);
  end

  initial begin
    rst_n = 1'b0;
    rd_valid = 1'b0;
    rd_all = 1'b0;
    rd_keep = 1'b0;
    rd_ptr = '0;
    ovr_pending = 1'b0;
    ovr_shape = 1'b0;
    ovr_end = '0;
    ovr_taken = 1'b0;
    ovr_target = '0;
    priv = `HF_PRIV_M;
    satp = 64'd0;
    captured = 1'b1;
    next_ptr = '0;
    body_next = 0;
    cycle = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run(300);
    for (int n = 0; n < 4; n++) begin
      fork
        run(60);
        begin
          repeat (20 + $urandom % 40) @(negedge clk);
          restart();
        end
      join
      run(20);
    end

    // the body is discarded in the middle of a run and captured again later
    fork
      run(200);
      begin
        repeat (300) @(negedge clk);
        captured = 1'b0;
        discards++;
        repeat (100) @(negedge clk);
        captured = 1'b1;
      end
    join

    // long holds of the stage, untranslated, then under Sv39 with walks and page faults
    holds_on = 1;
    run(400);
    restart();
    priv = `HF_PRIV_S;
    satp = {4'd8, 16'h0021, 44'd0};
    leave_pct = 30;
    run(400);
    sync = 1;
    run(800);
    holds_on = 0;
    sync = 0;

    // the FTQ head waits for its F2 write while a supply runs
    restart();
    priv = `HF_PRIV_M;
    satp = 64'd0;
    leave_pct = 8;
    run_late(100);
    fork
      run_late(600);
      repeat (12) begin
        repeat (20 + $urandom % 30) @(negedge clk);
        while (!uc_supply) @(negedge clk);
        keep_redirect();
      end
    join
    run_late(100);
    fork
      run_late(200);
      begin
        repeat (100) @(negedge clk);
        restart();
      end
    join

    // the wait armed in the cycle after a supply ended, from disarmed after each restart
    leave_pct = 15;
    for (int n = 0; n < 8; n++) begin
      restart();
      fork
        run_late(120);
        begin
          repeat (10 + $urandom % 20) @(negedge clk);
          keep_after_end();
        end
      join
    end
    leave_pct = 8;

    // F0 and F2 overrides: loop-buffer blocks named in IF1 and open icache blocks issued in
    // an override's cycle
    restart();
    follow_target = 1'b1;
    run_override(1500);
    follow_target = 1'b0;

    $display("lookups %0d, loop-buffer issues %0d, second issues without a lookup %0d",
             lookups, lb_issues, reuses);
    $display("%0d stage holds, %0d icache reads late in a hold, %0d walks, %0d walk reports in the cycle a hold ends",
             holds, hold_reads, walk_count, report_at_release);
    if (holds < 20 || walk_count == 0 || report_at_release == 0) begin
      error("a hold case of the test was not exercised");
    end
    $display("second reads of a block held in IF2 behind the stage %0d", second_reads);
    $display("%0d cycles with the FTQ head waiting for F2, %0d of them with a hit, %0d shapes rewritten in the wait, %0d heads taken in their F2 cycle, %0d of them before F2 changed their shape, %0d supply starts before the write, %0d blocks taken before it while the wait was disarmed, %0d keeping redirects, %0d of them naming a loop-buffer block, %0d heads taken in their cycle",
             waits, wait_hits, wait_rewrites, f2_takes, f2_stale_takes, start_early, unarmed, keeps,
             keeps_named_lb, redirect_takes);
    if (wait_hits == 0 || f2_takes == 0 || f2_stale_takes == 0 || start_early == 0 ||
        unarmed == 0 || keeps_named_lb == 0 || redirect_takes == 0) begin
      error("a case of the final-prediction wait was not exercised");
    end
    $display("%0d keeping redirects in the cycle after a supply ended at IF0, %0d cycles of a later supply waiting for F2 on that arming",
             keeps_after_end, late_waits);
    if (keeps_after_end == 0 || late_waits == 0) begin
      error("no wait armed in the cycle after a supply ended");
    end
    $display("%0d overrides, %0d of them naming a loop-buffer block in IF1; %0d such blocks sent through the icache, %0d of them read in that cycle, %0d delivered; %0d left in the loop buffer by an override of history bits",
             overrides, overrides_in_if1, conversions, convert_reads, convert_delivered,
             history_keeps);
    if (conversions == 0 || convert_delivered == 0 || history_keeps == 0) begin
      error("a case of the override of a loop-buffer block in IF1 was not exercised");
    end
    // the stimulus gives no override with a third shape, so trial_redirects may stay 0
    $display("%0d blocks issued on trial: %0d kept by an override with the record's shape, %0d sent through the icache without a redirect, %0d by another redirect; %0d heads taken as a trial failed",
             trials, trial_keeps, trial_drops, trial_redirects, trial_ends);
    if (trial_keeps == 0 || trial_drops == 0) begin
      error("a case of the issue on trial was not exercised");
    end
    $display("lookups of a buffered block with the shape its override wrote %0d", rewritten_lookups);
    if (rewritten_lookups == 0) error("no buffered block was looked up after its override");
    $display("lookups at an override's target behind an overridden icache block %0d", rejoins);
    if (rejoins == 0) error("no lookup rejoined at an override's target");
    $display("open icache blocks issued in an override's cycle %0d, later %0d; blocks after them checked %0d, %0d of them refused a loop-buffer hit",
             open_in_redirect, open_later, open_checked, open_hits_refused);
    $display("blocks at a window start behind an overridden icache block: %0d refused behind an open final shape, %0d from the loop buffer behind a closed one",
             final_open_refused, final_closed_taken);
    if (open_checked == 0 || open_hits_refused == 0 || final_open_refused == 0 ||
        final_closed_taken == 0) begin
      error("a case of the open block kept by an override was not exercised");
    end
    $display("%0d icache blocks delivered as their loop-buffer predecessor left the stage, %0d held in IF1 behind it, %0d failed in IF2 behind it, %0d failed in IF2 behind a stage that stayed with its wait flag low",
             follows, behind_holds, behind_fails, stay_fails);
    if (follows == 0 || behind_holds == 0 || stay_fails == 0) begin
      error("a case of an icache block behind a loop-buffer block was not exercised");
    end
    $display("delivered %0d from the loop buffer, %0d through the icache, %0d failed",
             lb_delivered, ic_delivered, fails);
    if (lb_delivered == 0 || reuses == 0 || fails == 0 || ic_delivered == 0 || second_reads == 0) begin
      error("a path of the test was not exercised");
    end
    if (errors != 0) begin
      $display("FAIL tb_fetch_lb: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_fetch_lb");
    $finish;
  end

endmodule
