`timescale 1ns / 1ps
`include "hf_defs.vh"

module tb_bpu;

  localparam VA_W = `HF_VA_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam DEPTH = `HF_FTQ_DEPTH;
  localparam WATCHDOG = 30000;
  localparam SWEEP_CYCLES = 1024;
  localparam WIN_W = `HF_WIN_OFF_W;
  localparam WIN_BYTES = `HF_WIN_BYTES;
  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};
  // the second branch of the mispredicted block and the later jump of a two-jump window
  localparam [OFF_W-1:0] LATE_PARCEL = OFF_W'(`HF_PARCELS / 2);
  // last window below 2^47
  localparam [VA_W-1:0] TOP_WINDOW = 48'h7fff_ffff_ffff >> WIN_W << WIN_W;

  localparam [VA_W-1:0] RESET_PC = 48'h0000_8000_0000;
  localparam [VA_W-1:0] RESTART_PC = 48'h0000_8000_1000;
  localparam [VA_W-1:0] W_PC = 48'h0000_8000_2000;
  localparam [VA_W-1:0] T_PC = 48'h0000_8000_3040;
  localparam [VA_W-1:0] X_PC = 48'h0000_8000_4020;
  localparam [VA_W-1:0] F_PC = 48'h0000_8000_5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [1:0] priv = 2'd3;
  logic [63:0] reset_pc = {16'd0, RESET_PC};
  logic [63:0] satp = 64'd0;

  // backend and predecode
  logic be_rd_valid;
  logic [`HF_RDK_W-1:0] be_rd_kind;
  logic [PTR_W-1:0] be_rd_ptr;
  logic [OFF_W-1:0] be_rd_offset;
  logic be_rd_rvc;
  logic be_rd_first;
  logic [CFI_W-1:0] be_rd_cfi;
  logic be_rd_taken;
  logic [63:0] be_rd_target;
  logic er_valid;
  logic [PTR_W-1:0] er_ptr;
  logic [OFF_W-1:0] er_end;
  logic er_taken;
  logic [VA_W-1:0] er_target;
  logic [CFI_W-1:0] er_cfi;

  // dut outputs
  wire alloc_valid;
  logic alloc_ready;
  logic [PTR_W-1:0] alloc_ptr;
  wire [VA_W-1:0] alloc_start_pc;
  wire alloc_va_bad;
  wire alloc_va_ovf;
  wire [OFF_W-1:0] alloc_end;
  wire alloc_taken;
  wire [VA_W-1:0] alloc_target;
  wire alloc_way_valid;
  wire [1:0] alloc_way;
  wire f2_valid;
  wire [PTR_W-1:0] f2_ptr;
  wire [OFF_W-1:0] f2_end;
  wire f2_taken;
  wire [VA_W-1:0] f2_target;
  wire [CFI_W-1:0] f2_cfi;
  wire [1:0] f2_hcnt;
  wire [1:0] f2_hbits;
  wire [SLOTS-1:0] f2_slot_valid;
  wire [SLOTS*OFF_W-1:0] f2_slot_off;
  wire [SLOTS*CFI_W-1:0] f2_slot_cfi;
  wire [`HF_BPU_META_W-1:0] f2_meta;
  wire rd_valid;
  wire rd_all;
  wire rd_keep;
  wire rd_flush_self;
  wire [PTR_W-1:0] rd_ptr;
  wire [OFF_W-1:0] rd_end;
  wire rd_taken;
  wire [VA_W-1:0] rd_target;
  wire [CFI_W-1:0] rd_cfi;
  wire [1:0] rd_hcnt;
  wire [1:0] rd_hbits;
  wire rd_mispred;
  wire drop_valid;
  wire drop_all;
  wire drop_keep;
  wire drop_self;
  wire [PTR_W-1:0] drop_ptr;
  wire [PTR_W-1:0] lk_ptr;
  logic lk_final;
  logic [VA_W-1:0] lk_start_pc;
  logic [SLOTS-1:0] lk_slot_valid;
  logic [SLOTS*OFF_W-1:0] lk_slot_off;
  logic [SLOTS*CFI_W-1:0] lk_slot_cfi;
  wire [PTR_W-1:0] bl_ptr;
  logic [VA_W-1:0] bl_start_pc;
  logic [SLOTS-1:0] bl_slot_valid;
  logic [SLOTS*OFF_W-1:0] bl_slot_off;
  logic [SLOTS*CFI_W-1:0] bl_slot_cfi;
  logic bl_next_alloc;

  // commit and training
  logic cm_valid;
  logic [PTR_W-1:0] cm_ptr;
  logic tr_valid;
  wire tr_ready;
  logic [VA_W-1:0] tr_start_pc;
  logic [OFF_W-1:0] tr_end;
  logic tr_taken;
  logic [VA_W-1:0] tr_target;
  logic [CFI_W-1:0] tr_cfi;
  logic [SLOTS-1:0] tr_pd_valid;
  logic [SLOTS*OFF_W-1:0] tr_pd_off;
  logic [SLOTS*CFI_W-1:0] tr_pd_cfi;
  logic [SLOTS-1:0] tr_pd_rvc;
  logic [SLOTS*VA_W-1:0] tr_pd_target;
  logic tr_next_way_valid;
  logic [1:0] tr_next_way;
  logic pred_flush_cmd;
  logic context_switch;
  logic [31:0] cfg_ctrl;
  wire pred_flush_busy;
  wire init_busy;
  wire [`HF_EV_W-1:0] events;

  hf_bpu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reset_pc(reset_pc),
      .priv(priv),
      .satp(satp),
      .be_rd_valid(be_rd_valid),
      .be_rd_kind(be_rd_kind),
      .be_rd_ptr(be_rd_ptr),
      .be_rd_offset(be_rd_offset),
      .be_rd_rvc(be_rd_rvc),
      .be_rd_first(be_rd_first),
      .be_rd_cfi(be_rd_cfi),
      .be_rd_taken(be_rd_taken),
      .be_rd_target(be_rd_target),
      .er_valid(er_valid),
      .er_ptr(er_ptr),
      .er_end(er_end),
      .er_taken(er_taken),
      .er_target(er_target),
      .er_cfi(er_cfi),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_ptr(alloc_ptr),
      .alloc_start_pc(alloc_start_pc),
      .alloc_va_bad(alloc_va_bad),
      .alloc_va_ovf(alloc_va_ovf),
      .alloc_end(alloc_end),
      .alloc_taken(alloc_taken),
      .alloc_target(alloc_target),
      .alloc_way_valid(alloc_way_valid),
      .alloc_way(alloc_way),
      .f2_valid(f2_valid),
      .f2_ptr(f2_ptr),
      .f2_end(f2_end),
      .f2_taken(f2_taken),
      .f2_target(f2_target),
      .f2_cfi(f2_cfi),
      .f2_hcnt(f2_hcnt),
      .f2_hbits(f2_hbits),
      .f2_slot_valid(f2_slot_valid),
      .f2_slot_off(f2_slot_off),
      .f2_slot_cfi(f2_slot_cfi),
      .f2_meta(f2_meta),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .rd_end(rd_end),
      .rd_taken(rd_taken),
      .rd_target(rd_target),
      .rd_cfi(rd_cfi),
      .rd_hcnt(rd_hcnt),
      .rd_hbits(rd_hbits),
      .rd_mispred(rd_mispred),
      .drop_valid(drop_valid),
      .drop_all(drop_all),
      .drop_keep(drop_keep),
      .drop_self(drop_self),
      .drop_ptr(drop_ptr),
      .cm_hold_valid(),
      .cm_hold_ptr(),
      .lk_ptr(lk_ptr),
      .lk_final(lk_final),
      .lk_start_pc(lk_start_pc),
      .lk_slot_valid(lk_slot_valid),
      .lk_slot_off(lk_slot_off),
      .lk_slot_cfi(lk_slot_cfi),
      .bl_ptr(bl_ptr),
      .bl_start_pc(bl_start_pc),
      .bl_slot_valid(bl_slot_valid),
      .bl_slot_off(bl_slot_off),
      .bl_slot_cfi(bl_slot_cfi),
      .bl_next_alloc(bl_next_alloc),
      .cm_valid(cm_valid),
      .cm_ptr(cm_ptr),
      .cm_hcnt(2'd0),
      .cm_hbits(2'd0),
      .cm_taken(1'b0),
      .cm_cfi(`HF_CFI_NONE),
      .cm_exit_pc('0),
      .cm_ret_addr('0),
      .tr_valid(tr_valid),
      .tr_ready(tr_ready),
      .tr_ptr('0),
      .tr_start_pc(tr_start_pc),
      .tr_end(tr_end),
      .tr_taken(tr_taken),
      .tr_target(tr_target),
      .tr_cfi(tr_cfi),
      .tr_mispred(1'b0),
      .tr_slot_valid('0),
      .tr_slot_off('0),
      .tr_slot_cfi('0),
      .tr_pd_valid(tr_pd_valid),
      .tr_pd_off(tr_pd_off),
      .tr_pd_cfi(tr_pd_cfi),
      .tr_pd_rvc(tr_pd_rvc),
      .tr_pd_target(tr_pd_target),
      .tr_way_valid(1'b0),
      .tr_way(2'd0),
      .tr_next_way_valid(tr_next_way_valid),
      .tr_next_way(tr_next_way),
      .tr_meta('0),
      .pred_flush_cmd(pred_flush_cmd),
      .context_switch(context_switch),
      .pred_flush_busy(pred_flush_busy),
      .init_busy(init_busy),
      .cfg_ctrl(cfg_ctrl),
      .events(events)
  );

  // FTQ pointer model
  function automatic [PTR_W-1:0] ptr_inc(input [PTR_W-1:0] p);
    if (p[PTR_W-2:0] == DEPTH - 1) return {~p[PTR_W-1], {(PTR_W - 1) {1'b0}}};
    return p + 1'b1;
  endfunction

  logic [PTR_W-1:0] enq_reg;
  logic [PTR_W-1:0] cmt_reg;
  logic [VA_W-1:0] entry_pc[0:DEPTH-1];
  logic [DEPTH-1:0] entry_final;
  logic [SLOTS-1:0] entry_slot_valid[0:DEPTH-1];
  logic [SLOTS*OFF_W-1:0] entry_slot_off[0:DEPTH-1];
  logic [SLOTS*CFI_W-1:0] entry_slot_cfi[0:DEPTH-1];

  always_comb begin
    alloc_ptr = enq_reg;
    if (rd_valid) alloc_ptr = rd_all ? cmt_reg : rd_keep ? ptr_inc(rd_ptr) : rd_ptr;
    lk_final      = entry_final[lk_ptr[PTR_W-2:0]];
    lk_start_pc   = entry_pc[lk_ptr[PTR_W-2:0]];
    lk_slot_valid = entry_slot_valid[lk_ptr[PTR_W-2:0]];
    lk_slot_off   = entry_slot_off[lk_ptr[PTR_W-2:0]];
    lk_slot_cfi   = entry_slot_cfi[lk_ptr[PTR_W-2:0]];
    bl_start_pc   = entry_pc[bl_ptr[PTR_W-2:0]];
    bl_slot_valid = entry_slot_valid[bl_ptr[PTR_W-2:0]];
    bl_slot_off   = entry_slot_off[bl_ptr[PTR_W-2:0]];
    bl_slot_cfi   = entry_slot_cfi[bl_ptr[PTR_W-2:0]];
    bl_next_alloc = ptr_inc(bl_ptr) != ((rd_valid && rd_flush_self) ? alloc_ptr : enq_reg);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_reg <= '0;
      cmt_reg <= '0;
      entry_final <= '0;
    end else begin
      enq_reg <= (alloc_valid && alloc_ready) ? ptr_inc(alloc_ptr) : alloc_ptr;
      if (alloc_valid && alloc_ready) begin
        entry_pc[alloc_ptr[PTR_W-2:0]] <= alloc_start_pc;
        entry_final[alloc_ptr[PTR_W-2:0]] <= 1'b0;
      end
      if (rd_valid && !rd_all && rd_keep) entry_final[rd_ptr[PTR_W-2:0]] <= 1'b1;
      if (f2_valid) begin
        entry_final[f2_ptr[PTR_W-2:0]] <= 1'b1;
        entry_slot_valid[f2_ptr[PTR_W-2:0]] <= f2_slot_valid;
        entry_slot_off[f2_ptr[PTR_W-2:0]]   <= f2_slot_off;
        entry_slot_cfi[f2_ptr[PTR_W-2:0]]   <= f2_slot_cfi;
      end
    end
  end

  // cycle log
  int cycle;
  int errors;
  int alloc_cycle[$];
  logic [VA_W-1:0] alloc_pc_log[$];
  logic [PTR_W-1:0] alloc_ptr_log[$];
  logic alloc_taken_log[$];
  logic [VA_W-1:0] alloc_target_log[$];
  logic alloc_bad_log[$];
  logic alloc_ovf_log[$];
  int rd_cycle[$];
  int f2_cycle[$];
  int busy_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (alloc_valid && alloc_ready) begin
        alloc_cycle.push_back(cycle);
        alloc_pc_log.push_back(alloc_start_pc);
        alloc_ptr_log.push_back(alloc_ptr);
        alloc_taken_log.push_back(alloc_taken);
        alloc_target_log.push_back(alloc_target);
        alloc_bad_log.push_back(alloc_va_bad);
        alloc_ovf_log.push_back(alloc_va_ovf);
      end
      // a backend redirect is logged in its arrival cycle, one before it is applied
      if (rd_valid) rd_cycle.push_back(rd_flush_self ? cycle - 1 : cycle);
      if (f2_valid) f2_cycle.push_back(cycle);
      if (init_busy) busy_count <= busy_count + 1;
    end
  end

  initial begin
    #(WATCHDOG * 10);
    // $finish(1) would exit with status 0, so a hang must end in $fatal
    $fatal(1, "FAIL watchdog after %0d cycles", WATCHDOG);
  end

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $display("  error at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic clear_logs();
    alloc_cycle.delete();
    alloc_pc_log.delete();
    alloc_ptr_log.delete();
    alloc_taken_log.delete();
    alloc_target_log.delete();
    alloc_bad_log.delete();
    alloc_ovf_log.delete();
    rd_cycle.delete();
    f2_cycle.delete();
    busy_count = 0;
  endtask

  task automatic idle_inputs();
    be_rd_valid = 1'b0;
    be_rd_kind = `HF_RDK_RESTART;
    be_rd_ptr = '0;
    be_rd_offset = '0;
    be_rd_rvc = 1'b0;
    be_rd_first = 1'b0;
    be_rd_cfi = `HF_CFI_NONE;
    be_rd_taken = 1'b0;
    be_rd_target = '0;
    er_valid = 1'b0;
    er_ptr = '0;
    er_end = '0;
    er_taken = 1'b0;
    er_target = '0;
    er_cfi = `HF_CFI_NONE;
    cm_valid = 1'b0;
    cm_ptr = '0;
    tr_valid = 1'b0;
    tr_start_pc = '0;
    tr_end = '0;
    tr_taken = 1'b0;
    tr_target = '0;
    tr_cfi = `HF_CFI_NONE;
    tr_pd_valid = '0;
    tr_pd_off = '0;
    tr_pd_cfi = '0;
    tr_pd_rvc = '0;
    tr_pd_target = '0;
    tr_next_way_valid = 1'b0;
    tr_next_way = 2'd0;
    pred_flush_cmd = 1'b0;
    context_switch = 1'b0;
    cfg_ctrl = `HF_CTRL_RESET;
    alloc_ready = 1'b1;
  endtask

  // drive one backend redirect for a cycle; returns its cycle number
  task automatic backend(
      input [`HF_RDK_W-1:0] kind, input [PTR_W-1:0] ptr, input [OFF_W-1:0] offset, input bit rvc,
      input bit first, input [CFI_W-1:0] cfi, input bit taken, input [63:0] target, output int at);
    @(negedge clk);
    be_rd_valid = 1'b1;
    be_rd_kind = kind;
    be_rd_ptr = ptr;
    be_rd_offset = offset;
    be_rd_rvc = rvc;
    be_rd_first = first;
    be_rd_cfi = cfi;
    be_rd_taken = taken;
    be_rd_target = target;
    at = cycle;
    clear_logs();
    @(negedge clk);
    be_rd_valid = 1'b0;
  endtask

  task automatic restart(input [VA_W-1:0] target, output int at);
    backend(`HF_RDK_RESTART, '0, '0, 1'b0, 1'b0, `HF_CFI_NONE, 1'b0, {16'd0, target}, at);
  endtask

  // restart at a 48-bit address taken as signed
  task automatic restart_signed(input [VA_W-1:0] target, output int at);
    backend(`HF_RDK_RESTART, '0, '0, 1'b0, 1'b0, `HF_CFI_NONE, 1'b0, {{16{target[VA_W-1]}}, target},
            at);
  endtask

  // one training block with a single control transfer
  task automatic train(input [VA_W-1:0] start, input [OFF_W-1:0] off, input bit rvc,
                       input [CFI_W-1:0] cfi, input [VA_W-1:0] target);
    @(negedge clk);
    tr_valid = 1'b1;
    tr_start_pc = start;
    tr_end = off + (rvc ? 0 : 1);
    tr_taken = 1'b1;
    tr_target = target;
    tr_cfi = cfi;
    tr_pd_valid = 2'b01;
    tr_pd_off = {{OFF_W{1'b0}}, off};
    tr_pd_cfi = {`HF_CFI_NONE, cfi};
    tr_pd_rvc = {1'b0, rvc};
    tr_pd_target = {48'd0, target};
    tr_next_way_valid = 1'b1;
    tr_next_way = 2'd2;
    @(posedge clk);
    while (!tr_ready) @(posedge clk);
    @(negedge clk);
    tr_valid = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int count_rd_between(input int from, input int to);
    int n = 0;
    foreach (rd_cycle[i]) if (rd_cycle[i] >= from && rd_cycle[i] <= to) n++;
    return n;
  endfunction

  function automatic int first_rd_after(input int at);
    foreach (rd_cycle[i]) if (rd_cycle[i] > at) return rd_cycle[i];
    return -1;
  endfunction

  function automatic int find_alloc(input int at);
    foreach (alloc_cycle[i]) if (alloc_cycle[i] == at) return i;
    return -1;
  endfunction

  task automatic report(input string name, input int start_errors);
    if (errors == start_errors) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors - start_errors);
  endtask

  // tests
  task automatic t_reset_sweep();
    int start_errors = errors;
    clear_logs();
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    // restart in the first cycle after reset replaces reset_pc
    be_rd_valid = 1'b1;
    be_rd_kind = `HF_RDK_RESTART;
    be_rd_target = {16'd0, RESTART_PC};
    @(negedge clk);
    be_rd_valid = 1'b0;
    while (init_busy) begin
      check(!alloc_valid, "allocation during the sweep");
      @(negedge clk);
    end
    check(busy_count == SWEEP_CYCLES, $sformatf("sweep lasted %0d cycles", busy_count));
    wait_cycles(6);
    check(alloc_cycle.size() > 2, "no allocation after the sweep");
    if (alloc_cycle.size() > 2) begin
      check(alloc_pc_log[0] == RESTART_PC, $sformatf("first block at %h", alloc_pc_log[0]));
      check(alloc_cycle[1] == alloc_cycle[0] + 1, "second block not one cycle after the first");
      check(alloc_pc_log[1] == RESTART_PC + WIN_BYTES, "second block not sequential");
    end
    report("reset_sweep_restart", start_errors);
  endtask

  task automatic t_sequential();
    int start_errors = errors;
    int at;
    clear_logs();
    restart(X_PC, at);
    wait_cycles(20);
    check(alloc_cycle.size() >= 17, $sformatf("only %0d blocks in 20 cycles", alloc_cycle.size()));
    for (int i = 1; i < alloc_cycle.size(); i++) begin
      if (i >= 2) check(alloc_cycle[i] == alloc_cycle[i-1] + 1, "gap in sequential allocation");
      check(alloc_pc_log[i] == {alloc_pc_log[i-1][VA_W-1:WIN_W] + 1'b1, {WIN_W{1'b0}}},
            "sequential block address");
      check(!alloc_taken_log[i], "taken prediction on an empty micro-BTB");
    end
    check(count_rd_between(at + 1, at + 20) == 0, "override on straight-line code");
    report("sequential_one_per_cycle", start_errors);
  endtask

  task automatic t_override(input string name);
    int start_errors = errors;
    int at;
    int i0;
    int io;
    clear_logs();
    // jal at parcel 4 of W to T, known only to the BTB
    train(W_PC, 4'd4, 1'b0, `HF_CFI_JAL, T_PC);
    wait_cycles(2);
    clear_logs();
    restart(W_PC, at);
    wait_cycles(12);
    i0 = find_alloc(at + 1);
    check(i0 >= 0 && alloc_pc_log[i0] == W_PC, "first block not at W in cycle 1");
    check(count_rd_between(at + 1, at + 3) == 0, "early override");
    check(first_rd_after(at) == at + 4, $sformatf(
          "override in cycle %0d, expected %0d", first_rd_after(at), at + 4));
    io = find_alloc(at + 4);
    check(io >= 0 && alloc_pc_log[io] == T_PC, "no allocation at T in the override cycle");
    if (io >= 0 && i0 >= 0)
      check(alloc_ptr_log[io] == ptr_inc(alloc_ptr_log[i0]),
            "override allocation does not follow W");
    // the micro-BTB now knows W
    clear_logs();
    restart(W_PC, at);
    wait_cycles(12);
    i0 = find_alloc(at + 1);
    check(i0 >= 0 && alloc_taken_log[i0], "micro-BTB did not learn W");
    io = find_alloc(at + 2);
    check(io >= 0 && alloc_pc_log[io] == T_PC, "T not allocated in cycle 2");
    check(count_rd_between(at + 1, at + 12) == 0, "override after micro-BTB training");
    check(alloc_cycle.size() >= 9, "micro-BTB loop W to T below one block per cycle");
    report(name, start_errors);
  endtask

  task automatic t_loop();
    int start_errors = errors;
    int at;
    int start;
    int n;
    // compressed jump at parcel 0 of T back to W
    train(T_PC, 4'd0, 1'b1, `HF_CFI_JAL, W_PC);
    wait_cycles(2);
    restart(W_PC, at);
    wait_cycles(20);
    clear_logs();
    start = cycle;
    wait_cycles(30);
    n = alloc_cycle.size();
    check(n >= 29, $sformatf("%0d blocks in 30 loop cycles", n));
    for (int i = 1; i < n; i++) begin
      check(alloc_cycle[i] == alloc_cycle[i-1] + 1, "bubble in the loop");
      check(alloc_pc_log[i] == (alloc_pc_log[i-1] == W_PC ? T_PC : W_PC), "loop order");
    end
    check(rd_cycle.size() == 0, "redirect while looping");
    report("loop_one_block_per_cycle", start_errors);
  endtask

  task automatic t_backend_timing();
    int start_errors = errors;
    int at;
    logic [PTR_W-1:0] p;
    int i1;
    // a block with not-taken branches at parcel 2 and a later parcel, mispredicted at the later
    clear_logs();
    restart(X_PC, at);
    wait_cycles(8);
    p = alloc_ptr_log[1];
    entry_slot_valid[p[PTR_W-2:0]] = 2'b11;
    entry_slot_off[p[PTR_W-2:0]] = {LATE_PARCEL, OFF_W'(2)};
    entry_slot_cfi[p[PTR_W-2:0]] = {`HF_CFI_BR, `HF_CFI_BR};
    clear_logs();
    @(negedge clk);
    be_rd_valid = 1'b1;
    be_rd_kind = `HF_RDK_MISPRED;
    be_rd_ptr = p;
    be_rd_offset = LATE_PARCEL;
    be_rd_rvc = 1'b0;
    be_rd_first = 1'b0;
    be_rd_cfi = `HF_CFI_BR;
    be_rd_taken = 1'b1;
    be_rd_target = {16'd0, T_PC};
    at = cycle;
    #1;
    check(drop_valid && drop_all && drop_self, "fetch not dropped in the redirect cycle");
    check(!rd_valid, "predictor-side broadcast in the arrival cycle");
    check(!alloc_valid, "allocation in the redirect cycle");
    @(negedge clk);
    be_rd_valid = 1'b0;
    #1;
    check(rd_valid && rd_keep && rd_mispred && rd_flush_self && rd_ptr == p,
          "mispredict broadcast");
    check(rd_end == LATE_PARCEL + 1'b1 && rd_taken && rd_cfi == `HF_CFI_BR,
          "mispredict end or direction");
    check(rd_hcnt == 2'd2 && rd_hbits == 2'b10, $sformatf("repair bits %0d/%b", rd_hcnt, rd_hbits));
    check(!drop_valid, "fetch dropped again in cycle 1");
    wait_cycles(7);
    check(find_alloc(at) < 0, "allocation in cycle 0");
    i1 = find_alloc(at + 1);
    check(i1 >= 0 && alloc_pc_log[i1] == T_PC && alloc_ptr_log[i1] == ptr_inc(p),
          "first block in cycle 1");
    check(find_alloc(at + 2) >= 0 && alloc_ptr_log[find_alloc(at+2)] == ptr_inc(ptr_inc(p)),
          "second block not allocated in cycle 2");
    report("backend_redirect_timing", start_errors);
  endtask

  task automatic t_early();
    int start_errors = errors;
    int at;
    logic [PTR_W-1:0] p;
    clear_logs();
    restart(X_PC, at);
    wait_cycles(8);
    p = alloc_ptr_log[2];
    entry_slot_valid[p[PTR_W-2:0]] = 2'b00;
    clear_logs();
    @(negedge clk);
    er_valid = 1'b1;
    er_ptr = p;
    er_end = 4'd5;
    er_taken = 1'b1;
    er_target = F_PC;
    er_cfi = `HF_CFI_JAL;
    at = cycle;
    #1;
    check(rd_valid && rd_keep && !rd_flush_self && !rd_mispred && rd_ptr == p, "early broadcast");
    check(rd_hcnt == 2'd0 && rd_end == 4'd5 && rd_cfi == `HF_CFI_JAL, "early fields");
    @(negedge clk);
    er_valid = 1'b0;
    wait_cycles(6);
    check(find_alloc(at + 1) >= 0 && alloc_pc_log[find_alloc(at+1)] == F_PC,
          "early redirect target not allocated in cycle 1");
    check(find_alloc(at + 2) >= 0, "no allocation in cycle 2 after early redirect");
    report("early_redirect", start_errors);
  endtask

  // an early redirect in the arrival cycle of a backend redirect acts on the prediction side
  // for one cycle and is then replaced; the first block starts at the backend target
  task automatic t_backend_with_early();
    int start_errors = errors;
    int at;
    int i1;
    logic [PTR_W-1:0] p;
    clear_logs();
    restart(X_PC, at);
    wait_cycles(8);
    p = alloc_ptr_log[1];
    entry_slot_valid[p[PTR_W-2:0]] = 2'b00;
    clear_logs();
    @(negedge clk);
    be_rd_valid = 1'b1;
    be_rd_kind = `HF_RDK_MISPRED;
    be_rd_ptr = p;
    be_rd_offset = 4'd6;
    be_rd_rvc = 1'b1;
    be_rd_first = 1'b0;
    be_rd_cfi = `HF_CFI_JALR;
    be_rd_taken = 1'b1;
    be_rd_target = {16'd0, T_PC};
    er_valid = 1'b1;
    er_ptr = ptr_inc(ptr_inc(p));
    er_end = 4'd5;
    er_taken = 1'b1;
    er_target = F_PC;
    er_cfi = `HF_CFI_JAL;
    at = cycle;
    #1;
    check(drop_valid && drop_all, "fetch not dropped with both redirects");
    check(!alloc_valid, "allocation in the redirect cycle");
    @(negedge clk);
    be_rd_valid = 1'b0;
    er_valid = 1'b0;
    #1;
    check(rd_valid && rd_flush_self && rd_ptr == p && rd_target == T_PC,
          "registered backend redirect not applied in cycle 1");
    wait_cycles(6);
    i1 = find_alloc(at + 1);
    check(i1 >= 0 && alloc_pc_log[i1] == T_PC && alloc_ptr_log[i1] == ptr_inc(p),
          "first block not at the backend target in cycle 1");
    check(find_alloc_pc(F_PC) < 0, "early redirect target allocated");
    report("backend_with_early", start_errors);
  endtask

  task automatic t_bad_target();
    int start_errors = errors;
    int at;
    int i1;
    clear_logs();
    backend(`HF_RDK_MISPRED, alloc_ptr, 4'd3, 1'b1, 1'b0, `HF_CFI_JALR, 1'b1,
            64'h8000_0000_0000_1000, at);
    wait_cycles(20);
    i1 = find_alloc(at + 1);
    check(i1 >= 0 && alloc_bad_log[i1], "bad block not allocated with va_bad");
    check(alloc_cycle.size() == 1, $sformatf("%0d blocks after a bad target", alloc_cycle.size()));
    check(f2_cycle.size() >= 1 && f2_cycle[f2_cycle.size()-1] == at + 3,
          "bad block not written at F2");
    check(rd_cycle.size() == 1, "redirect after a bad block");
    clear_logs();
    restart(X_PC, at);
    wait_cycles(6);
    check(alloc_cycle.size() >= 3 && !alloc_bad_log[0], "prediction did not resume");
    report("bad_target_stops", start_errors);
  endtask

  task automatic t_ftq_full();
    int start_errors = errors;
    int at;
    clear_logs();
    restart(X_PC, at);
    wait_cycles(4);
    @(negedge clk);
    alloc_ready = 1'b0;
    wait_cycles(6);
    check(alloc_valid, "allocation dropped while the FTQ is full");
    clear_logs();
    @(negedge clk);
    alloc_ready = 1'b1;
    wait_cycles(6);
    check(alloc_cycle.size() >= 5, "allocation did not resume");
    report("ftq_full_hold", start_errors);
  endtask

  task automatic t_pred_flush(input bit kept);
    int start_errors = errors;
    int at;
    logic [PTR_W-1:0] p;
    clear_logs();
    restart(W_PC, at);
    wait_cycles(6);
    check(alloc_taken_log.size() > 0 && alloc_taken_log[0],
          "W not predicted taken before the flush");
    @(negedge clk);
    pred_flush_cmd = 1'b1;
    @(negedge clk);
    pred_flush_cmd = 1'b0;
    wait_cycles(3);
    check(pred_flush_busy, "flush not busy after the request");
    check(alloc_valid, "prediction stopped before the flush redirect");
    p = alloc_ptr;
    backend(`HF_RDK_FLUSH, p, kept ? 4'd4 : 4'd0, 1'b0, !kept, `HF_CFI_NONE, 1'b0, {16'd0, F_PC},
            at);
    if (kept) begin
      wait_cycles(10);
      check(!init_busy, "sweep started before the kept block committed");
      @(negedge clk);
      cm_valid = 1'b1;
      cm_ptr   = p;
      @(negedge clk);
      cm_valid = 1'b0;
    end
    wait_cycles(3);
    check(init_busy, "no sweep after the flush");
    while (init_busy) @(negedge clk);
    check(busy_count == SWEEP_CYCLES, $sformatf("flush sweep of %0d cycles", busy_count));
    wait_cycles(4);
    check(!pred_flush_busy, "flush still busy after the sweep");
    check(alloc_cycle.size() > 0 && alloc_pc_log[0] == F_PC, "fetch did not restart at the target");
    clear_logs();
    restart(W_PC, at);
    wait_cycles(10);
    check(alloc_cycle.size() > 0 && !alloc_taken_log[0], "micro-BTB not cleared");
    check(rd_cycle.size() == 1, "BTB not cleared");
    report(kept ? "pred_flush_kept" : "pred_flush", start_errors);
  endtask

  // A flush redirect in the cycle of the request (a), or one or two cycles after it, takes the
  // request: the access phase of a CMD[0] write, or a context_switch pulse with CTRL[3] set. A
  // pulse with CTRL[3] clear requests nothing, and its flush sweeps nothing.
  task automatic t_pred_flush_gap(input int gap, input int source);
    int start_errors = errors;
    int at;
    int sweep_at;
    int restarted;
    bit expect_sweep;
    string name;
    logic [PTR_W-1:0] p;
    clear_logs();
    expect_sweep = source != 2;
    cfg_ctrl = `HF_CTRL_RESET;
    cfg_ctrl[`HF_CTRL_CTXFLUSH_EN] = source == 1;
    restart(W_PC, at);
    wait_cycles(6);
    p = alloc_ptr;
    for (int k = 0; k <= 2; k++) begin
      @(negedge clk);
      pred_flush_cmd = k == 0 && source == 0;
      context_switch = k == 0 && source != 0;
      be_rd_valid = k == gap;
      if (k == gap) begin
        be_rd_kind = `HF_RDK_FLUSH;
        be_rd_ptr = p;
        be_rd_offset = 4'd0;
        be_rd_rvc = 1'b0;
        be_rd_first = 1'b1;
        be_rd_cfi = `HF_CFI_NONE;
        be_rd_taken = 1'b0;
        be_rd_target = {16'd0, F_PC};
      end
    end
    @(negedge clk);
    be_rd_valid = 1'b0;
    sweep_at = -1;
    repeat (8) begin
      @(negedge clk);
      if (init_busy && sweep_at < 0) sweep_at = cycle;
    end
    if (expect_sweep)
      check(sweep_at >= 0, $sformatf(
            "no sweep after a flush redirect %0d cycles after the request", gap));
    else check(sweep_at < 0 && !pred_flush_busy, "sweep without a request");
    if (expect_sweep && sweep_at < 0) begin
      // the request still waits, so a later flush completes it
      backend(`HF_RDK_FLUSH, alloc_ptr, 4'd0, 1'b0, 1'b1, `HF_CFI_NONE, 1'b0, {16'd0, F_PC}, at);
      wait_cycles(4);
    end
    while (init_busy) @(negedge clk);
    restarted = alloc_cycle.size();
    if (sweep_at >= 0)
      check(busy_count == SWEEP_CYCLES, $sformatf("flush sweep of %0d cycles", busy_count));
    wait_cycles(4);
    check(!pred_flush_busy, "flush still busy after the sweep");
    if (expect_sweep)
      check(alloc_cycle.size() > restarted && alloc_pc_log[restarted] == F_PC,
            "fetch did not restart at the target");
    cfg_ctrl = `HF_CTRL_RESET;
    name = source == 0 ? "cmd" : source == 1 ? "ctx" : "ctx_off";
    report($sformatf("pred_flush_gap%0d_%s", gap, name), start_errors);
  endtask

  // an early redirect of a block still in F1 waits for the block's F2 write
  task automatic t_early_wait(input bit dropped);
    int start_errors = errors;
    int at;
    int f2_at;
    logic [PTR_W-1:0] p;
    clear_logs();
    restart(X_PC, at);
    wait_cycles(6);
    @(negedge clk);
    check(alloc_cycle.size() > 0 && alloc_cycle[alloc_cycle.size()-1] == cycle - 1,
          "no block allocated in the cycle before");
    p = alloc_ptr_log[alloc_ptr_log.size()-1];
    er_valid = 1'b1;
    er_ptr = p;
    er_end = 4'd5;
    er_taken = 1'b1;
    er_target = F_PC;
    er_cfi = `HF_CFI_JAL;
    #1;
    check(!rd_valid, "early redirect taken before the F2 write");
    if (dropped) begin
      // the backend redirect arrives in the F2 cycle, while the early redirect waits
      fork
        begin
          @(negedge clk);
          er_valid = 1'b0;
        end
        backend(`HF_RDK_MISPRED, p, 4'd2, 1'b1, 1'b0, `HF_CFI_BR, 1'b1, {16'd0, T_PC}, at);
      join
      wait_cycles(10);
      check(rd_cycle.size() == 1 && rd_cycle[0] == at, "waiting early redirect not dropped");
      report("early_wait_dropped", start_errors);
      return;
    end
    @(negedge clk);
    er_valid = 1'b0;
    check(f2_valid && f2_ptr == p, "block not at F2 in the cycle after the early redirect");
    f2_at = cycle;
    check(!rd_valid, "early redirect in the F2 cycle of its block");
    @(negedge clk);
    check(rd_valid && rd_ptr == p && rd_keep && !rd_flush_self && rd_end == 4'd5 && rd_taken &&
          rd_target == F_PC && rd_cfi == `HF_CFI_JAL, "waiting early redirect fields");
    wait_cycles(4);
    check(count_rd_between(f2_at - 2, f2_at + 4) == 1 && first_rd_after(f2_at - 2) == f2_at + 1,
          "early redirect not one cycle after F2");
    check(find_alloc(f2_at + 2) >= 0 && alloc_pc_log[find_alloc(f2_at+2)] == F_PC,
          "early redirect target not allocated");
    report("early_wait_for_f2", start_errors);
  endtask

  // sequential fetch off the top of the valid range ends in one bad block
  task automatic t_bad_sequential(input string name, input [1:0] mode_priv, input [63:0] mode_satp,
                                  input [VA_W-1:0] last_good, input bit past_ovf);
    int start_errors = errors;
    int at;
    int n;
    @(negedge clk);
    priv = mode_priv;
    satp = mode_satp;
    clear_logs();
    restart(last_good - 2 * WIN_BYTES, at);
    wait_cycles(12);
    n = alloc_cycle.size();
    check(n == 4, $sformatf("%0d blocks allocated", n));
    if (n == 4) begin
      check(!alloc_bad_log[0] && !alloc_bad_log[1] && !alloc_bad_log[2], "valid block marked bad");
      check(alloc_pc_log[2] == last_good, "last valid block");
      check(alloc_bad_log[3] && alloc_pc_log[3] == last_good + WIN_BYTES,
            "block past the range not bad");
      check(!alloc_ovf_log[0] && !alloc_ovf_log[1] && !alloc_ovf_log[2],
            "48-bit overflow on a valid block");
      check(alloc_ovf_log[3] == past_ovf, $sformatf("48-bit overflow %0d past the range, expected %0d",
                                                    alloc_ovf_log[3], past_ovf));
    end
    check(rd_cycle.size() == 1, "redirect or override after a bad block");
    report(name, start_errors);
  endtask

  // sequential fetch from the top of the upper half wraps to 0, which Sv48 allows
  task automatic t_wrap_sequential();
    int start_errors = errors;
    int at;
    int n;
    @(negedge clk);
    priv = 2'd0;
    satp = {4'd9, 60'd0};
    clear_logs();
    restart_signed(48'h0 - 2 * WIN_BYTES, at);
    wait_cycles(12);
    n = alloc_cycle.size();
    check(n >= 8, $sformatf("%0d blocks allocated", n));
    if (n >= 4) begin
      check(alloc_pc_log[2] == 48'h0 && alloc_pc_log[3] == WIN_BYTES, "blocks after the wrap");
      for (int i = 0; i < n; i++)
        check(!alloc_bad_log[i] && !alloc_ovf_log[i], "block across 2^64 marked bad");
    end
    check(rd_cycle.size() == 1, "redirect or override across 2^64");
    report("wrap_sequential_sv48", start_errors);
  endtask

  // A jal at parcel 4 of the block at from, to the 48-bit sum to. The first pass is
  // predicted by the BTB and an override, the second by the micro-BTB.
  task automatic t_crossing_jump(input string name, input [VA_W-1:0] from, input [VA_W-1:0] to,
                                 input bit overflow);
    int start_errors = errors;
    int at;
    int n;
    @(negedge clk);
    priv = 2'd0;
    satp = {4'd9, 60'd0};
    train(from, 4'd4, 1'b0, `HF_CFI_JAL, to);
    wait_cycles(2);
    for (int pass = 0; pass < 2; pass++) begin
      int j;
      restart_signed(from, at);
      wait_cycles(12);
      n = alloc_cycle.size();
      // the override allocates the target in cycle 4, the micro-BTB in cycle 2
      j = find_alloc(pass == 0 ? at + 4 : at + 2);
      check(n >= 2 && alloc_pc_log[0] == from && !alloc_bad_log[0] && !alloc_ovf_log[0],
            $sformatf("pass %0d: first block", pass));
      check(j >= 0, $sformatf("pass %0d: no block after the jump", pass));
      if (j >= 0) begin
        check(alloc_pc_log[j] == to, $sformatf("pass %0d: jump target %h", pass, alloc_pc_log[j]));
        check(alloc_bad_log[j] == overflow && alloc_ovf_log[j] == overflow, $sformatf(
              "pass %0d: target bad %0d, overflow %0d", pass, alloc_bad_log[j], alloc_ovf_log[j]));
        if (overflow) check(j == n - 1, $sformatf("pass %0d: blocks after the bad one", pass));
      end
      if (pass == 1) check(alloc_taken_log[0] && rd_cycle.size() == 1,
                           "second pass not predicted by the micro-BTB alone");
    end
    report(name, start_errors);
  endtask

  // backend targets: bits 63:48 travel as an overflow flag against bit 47
  task automatic t_backend_overflow();
    int start_errors = errors;
    int at;
    logic [63:0] targets[4] = '{
        64'h0000_8000_0000_0000,
        64'hffff_8000_0000_0000,
        64'h1234_0000_0000_0000,
        64'h8000_0000_0000_1000
    };
    bit bad[4] = '{1'b1, 1'b0, 1'b1, 1'b1};
    bit ovf[4] = '{1'b1, 1'b0, 1'b0, 1'b1};
    @(negedge clk);
    priv = 2'd0;
    satp = {4'd9, 60'd0};
    foreach (targets[i]) begin
      clear_logs();
      backend(`HF_RDK_RESTART, '0, '0, 1'b0, 1'b0, `HF_CFI_NONE, 1'b0, targets[i], at);
      wait_cycles(8);
      check(alloc_cycle.size() > 0 && alloc_pc_log[0] == targets[i][VA_W-1:0],
            $sformatf("no block at %h", targets[i]));
      if (alloc_cycle.size() > 0)
        check(alloc_bad_log[0] == bad[i] && alloc_ovf_log[0] == ovf[i], $sformatf(
              "target %h: bad %0d overflow %0d", targets[i], alloc_bad_log[0], alloc_ovf_log[0]));
    end
    report("backend_target_overflow", start_errors);
  endtask

  // early redirects past 2^47: a missed jal and a block that runs out of its window
  task automatic t_early_overflow();
    int start_errors = errors;
    int at;
    logic [PTR_W-1:0] p;
    for (int kind = 0; kind < 2; kind++) begin
      @(negedge clk);
      priv = 2'd0;
      satp = {4'd9, 60'd0};
      clear_logs();
      restart(TOP_WINDOW - 3 * WIN_BYTES, at);
      wait_cycles(8);
      p = alloc_ptr_log[3];
      check(alloc_pc_log[3] == TOP_WINDOW, "last valid block");
      entry_slot_valid[p[PTR_W-2:0]] = 2'b00;
      clear_logs();
      @(negedge clk);
      er_valid = 1'b1;
      er_ptr = p;
      er_end = kind == 0 ? OFF_W'(5) : LAST_PARCEL;
      er_taken = kind == 0;
      er_target = kind == 0 ? 48'h8000_0000_0100 : 48'h8000_0000_0000;
      er_cfi = kind == 0 ? `HF_CFI_JAL : `HF_CFI_NONE;
      at = cycle;
      @(negedge clk);
      er_valid = 1'b0;
      wait_cycles(6);
      check(find_alloc(at + 1) >= 0, "no block after the early redirect");
      if (find_alloc(at + 1) >= 0) begin
        check(alloc_pc_log[find_alloc(at+1)] == er_target, "early target");
        check(alloc_bad_log[find_alloc(at+1)] && alloc_ovf_log[find_alloc(at+1)],
              "early target past 2^47 not bad with overflow");
      end
      check(alloc_cycle.size() == 1, $sformatf("%0d blocks after the bad one", alloc_cycle.size()));
    end
    report("early_redirect_overflow", start_errors);
  endtask

  // reset_pc is checked on all 64 bits
  task automatic t_reset_overflow(input [63:0] start, input bit bad, input bit ovf);
    int start_errors = errors;
    @(negedge clk);
    priv = 2'd0;
    satp = {4'd9, 60'd0};
    reset_pc = start;
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    clear_logs();
    while (!init_busy) @(negedge clk);
    while (init_busy) @(negedge clk);
    wait_cycles(6);
    check(alloc_cycle.size() > 0 && alloc_pc_log[0] == start[VA_W-1:0], "first block after reset");
    if (alloc_cycle.size() > 0)
      check(alloc_bad_log[0] == bad && alloc_ovf_log[0] == ovf, $sformatf(
            "reset_pc %h: bad %0d overflow %0d", start, alloc_bad_log[0], alloc_ovf_log[0]));
    if (bad) check(alloc_cycle.size() == 1, "blocks after an invalid reset_pc");
    report($sformatf("reset_pc_%h", start), start_errors);
  endtask

  // a trained jump whose target is valid in Sv48 and not in Bare mode
  task automatic t_bad_trained();
    int start_errors = errors;
    int at;
    int i1;
    localparam [VA_W-1:0] FAR_PC = 48'h1000_0000_0040;
    @(negedge clk);
    priv = 2'd1;
    satp = {4'd9, 60'd0};
    train(W_PC, 4'd4, 1'b0, `HF_CFI_JAL, FAR_PC);
    wait_cycles(2);
    restart(W_PC, at);
    wait_cycles(12);
    i1 = -1;
    foreach (alloc_pc_log[i]) if (alloc_pc_log[i] == FAR_PC && i1 < 0) i1 = i;
    check(i1 >= 0 && !alloc_bad_log[i1], "jump target not fetched in Sv48");
    @(negedge clk);
    priv = 2'd3;
    satp = 64'd0;
    clear_logs();
    restart(W_PC, at);
    wait_cycles(12);
    check(alloc_cycle.size() == 2, $sformatf("%0d blocks in machine mode", alloc_cycle.size()));
    if (alloc_cycle.size() == 2) begin
      check(alloc_taken_log[0] && alloc_pc_log[1] == FAR_PC, "micro-BTB did not predict the jump");
      check(alloc_bad_log[1], "invalid jump target not bad");
    end
    report("bad_trained_target", start_errors);
  endtask

  initial begin
    errors = 0;
    idle_inputs();
    t_reset_sweep();
    t_sequential();
    t_override("override_timing");
    t_loop();
    t_backend_timing();
    t_backend_with_early();
    t_early();
    t_bad_target();
    t_ftq_full();
    t_pred_flush(1'b0);
    t_override("override_after_flush");
    t_pred_flush(1'b1);
    for (int source = 0; source < 2; source++)
    for (int gap = 0; gap <= 2; gap++) t_pred_flush_gap(gap, source);
    t_pred_flush_gap(0, 2);
    t_early_wait(1'b0);
    t_early_wait(1'b1);
    t_bad_sequential("bad_sequential_bare", 2'd3, 64'd0, 48'h0fff_ffff_ffff >> WIN_W << WIN_W,
                     1'b0);
    t_bad_sequential("bad_sequential_sv39", 2'd1, {4'd8, 60'd0},
                     48'h003f_ffff_ffff >> WIN_W << WIN_W, 1'b0);
    t_bad_sequential("bad_sequential_sv48", 2'd0, {4'd9, 60'd0}, TOP_WINDOW, 1'b1);
    t_wrap_sequential();
    t_crossing_jump("crossing_jump_up", 48'h7fff_ffff_ff00, 48'h8000_0000_0100, 1'b1);
    t_crossing_jump("crossing_jump_down", 48'h8000_0000_0100, 48'h7fff_ffff_ff00, 1'b1);
    t_crossing_jump("wrapping_jump_down", 48'h0000_0000_0400, 48'hffff_ffff_fe00, 1'b0);
    t_crossing_jump("wrapping_jump_up", 48'hffff_ffff_fc00, 48'h0000_0000_0200, 1'b0);
    t_backend_overflow();
    t_early_overflow();
    t_bad_trained();
    t_return_target();
    t_return_empty();
    t_return_micro_btb();
    t_return_leaf();
    t_training_back_to_back();
    t_first_taken_slot();
    t_reset_overflow(64'h0000_8000_0000_0000, 1'b1, 1'b1);
    t_reset_overflow(64'h0001_0000_0000_1000, 1'b1, 1'b0);
    t_reset_overflow(64'hffff_8000_0000_1000, 1'b0, 1'b0);
    if (errors == 0) begin
      $display("PASS tb_bpu");
      $finish(0);
    end else begin
      $display("FAIL tb_bpu (%0d errors)", errors);
      $fatal(1);
    end
  end

  // return-stack ports and F2 results, sampled every cycle
  typedef struct {
    int cycle;
    logic [PTR_W-1:0] ptr;
    logic push;
    logic pop;
    logic [VA_W-1:0] addr;
  } ras_op_t;

  typedef struct {
    int cycle;
    logic [PTR_W-1:0] ptr;
    logic [OFF_W-1:0] end_off;
    logic taken;
    logic [CFI_W-1:0] cfi;
    logic [VA_W-1:0] target;
    logic [VA_W-1:0] ras_top;
    logic ras_live;
  } f2_event_t;

  ras_op_t ras_op_log[$];
  f2_event_t f2_log[$];
  logic [VA_W-1:0] rd_target_at[int];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (tb_bpu_probe_pkg::ras_op_valid)
        ras_op_log.push_back('{cycle, tb_bpu_probe_pkg::ras_op_ptr, tb_bpu_probe_pkg::ras_op_push,
                               tb_bpu_probe_pkg::ras_op_pop, tb_bpu_probe_pkg::ras_op_addr});
      if (f2_valid)
        f2_log.push_back('{cycle, f2_ptr, f2_end, f2_taken, f2_cfi, f2_target,
                           tb_bpu_probe_pkg::ras_top, tb_bpu_probe_pkg::ras_live});
      if (rd_valid) rd_target_at[rd_flush_self ? cycle - 1 : cycle] = rd_target;
      if (rd_valid && $test$plusargs("trace_redirects"))
        $display("  redirect in cycle %0d: ptr %h target %h all %b keep %b self %b mispred %b",
                 cycle, rd_ptr, rd_target, rd_all, rd_keep, rd_flush_self, rd_mispred);
    end
  end

  // target of the first redirect after cycle at, or zero when there is none
  function automatic logic [VA_W-1:0] first_override(input int at);
    for (int c = at + 1; c <= at + 10; c++) if (rd_target_at.exists(c)) return rd_target_at[c];
    return '0;
  endfunction

  function automatic int find_alloc_pc(input [VA_W-1:0] pc);
    for (int i = alloc_pc_log.size() - 1; i >= 0; i--) if (alloc_pc_log[i] == pc) return i;
    return -1;
  endfunction

  function automatic int find_f2(input [PTR_W-1:0] ptr);
    for (int i = f2_log.size() - 1; i >= 0; i--) if (f2_log[i].ptr == ptr) return i;
    return -1;
  endfunction

  // training held valid from one block to the next, with a bound on each handshake
  task automatic train_stream(input [VA_W-1:0] start[], input [OFF_W-1:0] off[],
                              input [VA_W-1:0] target[]);
    @(negedge clk);
    foreach (start[k]) begin
      int waited = 0;
      tr_valid = 1'b1;
      tr_start_pc = start[k];
      tr_end = off[k] + 1'b1;
      tr_taken = 1'b1;
      tr_target = target[k];
      tr_cfi = `HF_CFI_JAL;
      tr_pd_valid = 2'b01;
      tr_pd_off = {{OFF_W{1'b0}}, off[k]};
      tr_pd_cfi = {`HF_CFI_NONE, `HF_CFI_JAL};
      tr_pd_rvc = 2'b00;
      tr_pd_target = {48'd0, target[k]};
      tr_next_way_valid = 1'b1;
      tr_next_way = 2'd1;
      // ready is sampled before the edge, so a training is never sent twice
      while (!tr_ready && waited < 200) begin
        waited++;
        @(negedge clk);
      end
      check(waited < 200, $sformatf("training of %h not accepted in 200 cycles", start[k]));
      @(negedge clk);
    end
    tr_valid = 1'b0;
  endtask

  // a return takes the top of the return stack; only calls push and only returns pop
  task automatic t_return_target();
    localparam [VA_W-1:0] CALLER = 48'h0000_8000_6000;
    localparam [VA_W-1:0] CALLEE = 48'h0000_8000_7000;
    localparam [VA_W-1:0] TAIL = 48'h0000_8000_7400;
    localparam [VA_W-1:0] STALE = 48'h0000_8000_9000;
    int start_errors = errors;
    int at;
    int blocks[3];
    int events[3];
    logic [VA_W-1:0] pcs[3] = '{CALLER, CALLEE, TAIL};

    train(CALLER, 4'd2, 1'b0, `HF_CFI_CALL, CALLEE);
    train(CALLEE, 4'd0, 1'b0, `HF_CFI_JAL, TAIL);
    // the trained target of a return is only its last resolved target
    train(TAIL, 4'd1, 1'b1, `HF_CFI_RET, STALE);
    wait_cycles(2);
    clear_logs();
    ras_op_log.delete();
    f2_log.delete();
    restart(CALLER, at);
    wait_cycles(30);

    foreach (pcs[k]) begin
      blocks[k] = find_alloc_pc(pcs[k]);
      events[k] = blocks[k] < 0 ? -1 : find_f2(alloc_ptr_log[blocks[k]]);
      check(events[k] >= 0, $sformatf("block at %h did not reach F2", pcs[k]));
    end

    if (events[0] >= 0) begin
      f2_event_t e = f2_log[events[0]];
      check(e.taken && e.cfi == `HF_CFI_CALL && e.target == CALLEE && e.end_off == 4'd3,
            "call block prediction");
    end
    if (events[1] >= 0) begin
      f2_event_t e = f2_log[events[1]];
      check(e.taken && e.cfi == `HF_CFI_JAL && e.target == TAIL, "jump block prediction");
    end
    if (events[2] >= 0) begin
      f2_event_t e = f2_log[events[2]];
      check(e.taken && e.cfi == `HF_CFI_RET && e.end_off == 4'd1, "return block prediction");
      check(e.ras_live && e.target == e.ras_top, $sformatf(
            "return target %h, return stack top %h live %b", e.target, e.ras_top, e.ras_live));
      check(e.target != STALE, "return predicted to its trained target");
    end

    // return-stack operations, by block
    foreach (pcs[k]) begin
      int pushes = 0;
      int pops = 0;
      logic [VA_W-1:0] addr = '0;
      if (blocks[k] < 0) continue;
      foreach (ras_op_log[i]) begin
        if (ras_op_log[i].ptr != alloc_ptr_log[blocks[k]]) continue;
        if (ras_op_log[i].cycle < alloc_cycle[blocks[k]]) continue;
        pushes += int'(ras_op_log[i].push);
        pops += int'(ras_op_log[i].pop);
        if (ras_op_log[i].push) addr = ras_op_log[i].addr;
      end
      case (k)
        0: check(pushes == 1 && pops == 0 && addr == CALLER + 48'd8, $sformatf(
                 "call block: %0d pushes of %h, %0d pops", pushes, addr, pops));
        1: check(pushes == 0 && pops == 0, $sformatf(
                 "jump block: %0d pushes, %0d pops", pushes, pops));
        default: check(pushes == 0 && pops == 1, $sformatf(
                       "return block: %0d pushes, %0d pops", pushes, pops));
      endcase
    end
    report("return_target", start_errors);
  endtask

  // a return with no live stack entry takes the target of its BTB slot
  task automatic t_return_empty();
    localparam [VA_W-1:0] TAIL = 48'h0000_8000_7400;
    localparam [VA_W-1:0] TRAINED = 48'h0000_8000_9000;
    int start_errors = errors;
    int at;
    int block;
    int event_at;
    train(TAIL, 4'd1, 1'b1, `HF_CFI_RET, TRAINED);
    wait_cycles(2);
    f2_log.delete();
    restart(TAIL, at);
    wait_cycles(20);
    block = find_alloc_pc(TAIL);
    event_at = block < 0 ? -1 : find_f2(alloc_ptr_log[block]);
    check(event_at >= 0, "return block did not reach F2");
    if (event_at >= 0) begin
      f2_event_t e = f2_log[event_at];
      check(e.taken && e.cfi == `HF_CFI_RET, "return block prediction");
      if (e.ras_live)
        check(e.target == e.ras_top, $sformatf(
              "return target %h on a live stack, top %h", e.target, e.ras_top));
      else
        check(e.target == TRAINED, $sformatf(
              "return target %h on an empty stack, BTB slot %h", e.target, TRAINED));
    end
    report("return_empty", start_errors);
  endtask

  // A function called from two places returns through the micro-BTB. F0 takes the stack top
  // for the return, so once the blocks are in the micro-BTB no override follows, although the
  // entry's stored target alternates. Two blocks lie between each call and its return, so the
  // push is in the stack when the return is looked up.
  task automatic t_return_micro_btb();
    localparam [VA_W-1:0] CALLER_A = 48'h0000_8000_6000;
    localparam [VA_W-1:0] CALLER_B = 48'h0000_8000_6400;
    localparam [VA_W-1:0] CALLEE = 48'h0000_8000_7000;
    localparam [VA_W-1:0] MIDDLE = 48'h0000_8000_7200;
    localparam [VA_W-1:0] TAIL = 48'h0000_8000_7400;
    localparam [VA_W-1:0] TRAINED = 48'h0000_8000_9000;
    int start_errors = errors;
    int at;
    int returns = 0;
    train(CALLER_A, 4'd2, 1'b0, `HF_CFI_CALL, CALLEE);
    train(CALLER_A + 48'd8, 4'd4, 1'b0, `HF_CFI_JAL, CALLER_B);
    train(CALLER_B, 4'd2, 1'b0, `HF_CFI_CALL, CALLEE);
    train(CALLER_B + 48'd8, 4'd4, 1'b0, `HF_CFI_JAL, CALLER_A);
    train(CALLEE, 4'd0, 1'b0, `HF_CFI_JAL, MIDDLE);
    train(MIDDLE, 4'd0, 1'b0, `HF_CFI_JAL, TAIL);
    train(TAIL, 4'd1, 1'b1, `HF_CFI_RET, TRAINED);
    wait_cycles(2);
    restart(CALLER_A, at);
    wait_cycles(200);
    check(count_rd_between(at + 100, at + 200) == 0, $sformatf(
          "%0d overrides after warm-up", count_rd_between(at + 100, at + 200)));
    foreach (alloc_pc_log[i]) begin
      if (alloc_cycle[i] < at + 100 || alloc_pc_log[i] != TAIL) continue;
      returns++;
      if (i + 1 < alloc_pc_log.size())
        check(alloc_target_log[i] == alloc_pc_log[i+1] &&
              (alloc_target_log[i] == CALLER_A + 48'd8 || alloc_target_log[i] == CALLER_B + 48'd8),
              $sformatf("return allocated with target %h, next block %h", alloc_target_log[i],
                        alloc_pc_log[i+1]));
    end
    check(returns >= 10, $sformatf("%0d returns after warm-up", returns));
    report("return_micro_btb", start_errors);
  endtask

  // A one-block leaf called from one place, and a return right after a return. The stack top
  // lacks the ops of the blocks ahead, so the leaf takes the call's return address from F0's
  // record of the block ahead, the second return keeps the entry's target, and no override
  // follows.
  task automatic t_return_leaf();
    localparam [VA_W-1:0] CALLER = 48'h0000_8000_b000;
    localparam [VA_W-1:0] LEAF = 48'h0000_8000_b400;
    localparam [VA_W-1:0] OUTER = 48'h0000_8000_c000;
    localparam [VA_W-1:0] INNER = 48'h0000_8000_c400;
    localparam [VA_W-1:0] INNER_LEAF = 48'h0000_8000_c800;
    localparam [VA_W-1:0] TRAINED = 48'h0000_8000_9000;
    localparam [VA_W-1:0] ENTRY = 48'h0000_8000_a000;
`ifdef HF_BUILD_E
    // These trainings carry no prediction read, so every allocation takes way 0, and in E
    // a400 shares the BTB set of INNER + 8.
    localparam [VA_W-1:0] ENTRY2 = 48'h0000_8000_a600;
`else
    localparam [VA_W-1:0] ENTRY2 = 48'h0000_8000_a400;
`endif
    int start_errors = errors;
    int at;
    // each loop is entered by a call that never returns, so the stack holds a live entry
    train(ENTRY, 4'd2, 1'b0, `HF_CFI_CALL, CALLER);
    train(CALLER, 4'd2, 1'b0, `HF_CFI_CALL, LEAF);
    train(LEAF, 4'd0, 1'b1, `HF_CFI_RET, TRAINED);
    train(CALLER + 48'd8, 4'd4, 1'b0, `HF_CFI_JAL, CALLER);
    wait_cycles(2);
    restart(ENTRY, at);
    wait_cycles(200);
    check(count_rd_between(at + 100, at + 200) == 0, $sformatf(
          "leaf: %0d overrides after warm-up", count_rd_between(at + 100, at + 200)));
    check(find_alloc_pc(LEAF) >= 0 && alloc_cycle[find_alloc_pc(LEAF)] > at + 190,
          "leaf: the loop stopped");

    train(OUTER, 4'd2, 1'b0, `HF_CFI_CALL, INNER);
    train(INNER, 4'd2, 1'b0, `HF_CFI_CALL, INNER_LEAF);
    train(INNER_LEAF, 4'd0, 1'b1, `HF_CFI_RET, TRAINED);
    train(INNER + 48'd8, 4'd4, 1'b1, `HF_CFI_RET, TRAINED);
    train(OUTER + 48'd8, 4'd4, 1'b0, `HF_CFI_JAL, OUTER);
    train(ENTRY2, 4'd2, 1'b0, `HF_CFI_CALL, OUTER);
    wait_cycles(2);
    restart(ENTRY2, at);
    wait_cycles(200);
    check(count_rd_between(at + 100, at + 200) == 0, $sformatf(
          "returns back to back: %0d overrides after warm-up", count_rd_between(at + 100, at + 200)));
    check(find_alloc_pc(INNER + 48'd8) >= 0 && alloc_cycle[find_alloc_pc(INNER + 48'd8)] > at + 190,
          "returns back to back: the loop stopped");
    report("return_leaf", start_errors);
  endtask

  // trainings back to back while prediction reads the BTB; every block must reach it
  task automatic t_training_back_to_back();
    localparam int N = 8;
    int start_errors = errors;
    int at;
    logic [VA_W-1:0] start[] = new[N];
    logic [OFF_W-1:0] off[] = new[N];
    logic [VA_W-1:0] target[] = new[N];
    for (int k = 0; k < N; k++) begin
      start[k] = 48'h0000_8000_a000 + 48'h400 * k;
      off[k] = OFF_W'((k + 3) % (`HF_PARCELS - 1));
      target[k] = 48'h0000_8001_0000 + 48'h140 * k;
    end
    restart(X_PC, at);
    wait_cycles(3);
    train_stream(start, off, target);
    wait_cycles(4);

    for (int k = 0; k < N; k++) begin
      clear_logs();
      rd_target_at.delete();
      restart(start[k], at);
      wait_cycles(10);
      check(first_override(at) == target[k], $sformatf("block %0d: override to %h, trained %h", k,
                                                       first_override(at), target[k]));
    end
    report("training_back_to_back", start_errors);
  endtask

  task automatic train_jumps(input [VA_W-1:0] start, input [OFF_W-1:0] end_off,
                             input [VA_W-1:0] target, input [SLOTS-1:0] pd_valid,
                             input [SLOTS*OFF_W-1:0] pd_off, input [SLOTS*VA_W-1:0] pd_target);
    @(negedge clk);
    tr_valid = 1'b1;
    tr_start_pc = start;
    tr_end = end_off;
    tr_taken = 1'b1;
    tr_target = target;
    tr_cfi = `HF_CFI_JAL;
    tr_pd_valid = pd_valid;
    tr_pd_off = pd_off;
    tr_pd_cfi = {`HF_CFI_JAL, `HF_CFI_JAL};
    tr_pd_rvc = 2'b00;
    tr_pd_target = pd_target;
    tr_next_way_valid = 1'b1;
    tr_next_way = 2'd0;
    while (!tr_ready) @(negedge clk);
    @(negedge clk);
    tr_valid = 1'b0;
    wait_cycles(4);
  endtask

  // with two taken slots in the entry the first is the exit; a block that starts after the
  // first jump has an entry of its own
  task automatic t_first_taken_slot();
    localparam [VA_W-1:0] BLOCK = 48'h0000_8000_c000;
    localparam [VA_W-1:0] NEAR = 48'h0000_8000_d000;
    localparam [VA_W-1:0] FAR = 48'h0000_8000_e000;
    int start_errors = errors;
    int at;
    train_jumps(BLOCK, LATE_PARCEL + 1'b1, FAR, 2'b11, {LATE_PARCEL, OFF_W'(2)}, {FAR, NEAR});
    train_jumps(BLOCK + 48'd8, LATE_PARCEL + 1'b1, FAR, 2'b01, {OFF_W'(0), LATE_PARCEL},
                {48'd0, FAR});

    clear_logs();
    rd_target_at.delete();
    restart(BLOCK, at);
    wait_cycles(10);
    check(first_override(at) == NEAR, $sformatf(
          "block from parcel 0 left to %h, expected the first jump to %h", first_override(at), NEAR));
    clear_logs();
    rd_target_at.delete();
    restart(BLOCK + 48'd8, at);
    wait_cycles(10);
    check(first_override(at) == FAR, $sformatf(
          "block from parcel 4 left to %h, expected the second jump to %h", first_override(at), FAR));
    report("first_taken_slot", start_errors);
  endtask

endmodule

package tb_bpu_probe_pkg;
  logic [`HF_VA_W-1:0] ras_top;
  logic ras_live;
  logic ras_op_valid;
  logic [`HF_FTQ_PTR_W-1:0] ras_op_ptr;
  logic ras_op_push;
  logic ras_op_pop;
  logic [`HF_VA_W-1:0] ras_op_addr;
endpackage

// copies the return-stack ports, stub or real, to the package for tb_bpu
module tb_bpu_ras_probe (
    input wire [`HF_VA_W-1:0] top_addr,
    input wire top_live,
    input wire op_valid,
    input wire [`HF_FTQ_PTR_W-1:0] op_ptr,
    input wire op_push,
    input wire op_pop,
    input wire [`HF_VA_W-1:0] op_push_addr
);
  always_comb begin
    tb_bpu_probe_pkg::ras_top = top_addr;
    tb_bpu_probe_pkg::ras_live = top_live;
    tb_bpu_probe_pkg::ras_op_valid = op_valid;
    tb_bpu_probe_pkg::ras_op_ptr = op_ptr;
    tb_bpu_probe_pkg::ras_op_push = op_push;
    tb_bpu_probe_pkg::ras_op_pop = op_pop;
    tb_bpu_probe_pkg::ras_op_addr = op_push_addr;
  end
endmodule

bind hf_ras tb_bpu_ras_probe u_tb_probe (.*);
