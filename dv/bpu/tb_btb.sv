`timescale 1ns / 1ps
`include "hf_defs.vh"

module tb_btb;

  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam META_W = `HF_BTB_META_W;
  localparam WATCHDOG = 5000;

  localparam [VA_W-1:0] W_PC = 48'h0000_8000_2000;
  localparam [VA_W-1:0] W2_PC = 48'h0000_8100_2000;
  localparam [VA_W-1:0] T_PC = 48'h0000_8000_3040;
  localparam [VA_W-1:0] U_PC = 48'h0000_8000_3080;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic sweep_valid;
  logic [9:0] sweep_idx;
  logic req_valid;
  logic [VA_W-1:0] req_pc;
  wire hold;
  wire resp_hit;
  wire [1:0] resp_way;
  wire [SLOTS-1:0] resp_slot_valid;
  wire [SLOTS*OFF_W-1:0] resp_slot_off;
  wire [SLOTS*CFI_W-1:0] resp_slot_cfi;
  wire [SLOTS-1:0] resp_slot_rvc;
  wire [SLOTS*VA_W-1:0] resp_slot_target;
  wire [SLOTS-1:0] resp_slot_tway_valid;
  wire [SLOTS*2-1:0] resp_slot_tway;
  wire resp_ft_way_valid;
  wire [1:0] resp_ft_way;
  wire [META_W-1:0] resp_meta;
  logic upd_valid;
  wire upd_ready;
  logic [VA_W-1:0] upd_pc;
  logic [OFF_W-1:0] upd_end;
  logic upd_taken;
  logic [VA_W-1:0] upd_target;
  logic [SLOTS-1:0] upd_pd_valid;
  logic [SLOTS*OFF_W-1:0] upd_pd_off;
  logic [SLOTS*CFI_W-1:0] upd_pd_cfi;
  logic [SLOTS-1:0] upd_pd_rvc;
  logic [SLOTS*VA_W-1:0] upd_pd_target;
  logic upd_next_way_valid;
  logic [1:0] upd_next_way;
  logic [META_W-1:0] upd_meta;

  hf_btb u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweep_valid),
      .sweep_idx(sweep_idx),
      .req_valid(req_valid),
      .req_pc(req_pc),
      .hold(hold),
      .resp_hit(resp_hit),
      .resp_way(resp_way),
      .resp_slot_valid(resp_slot_valid),
      .resp_slot_off(resp_slot_off),
      .resp_slot_cfi(resp_slot_cfi),
      .resp_slot_rvc(resp_slot_rvc),
      .resp_slot_target(resp_slot_target),
      .resp_slot_tway_valid(resp_slot_tway_valid),
      .resp_slot_tway(resp_slot_tway),
      .resp_ft_way_valid(resp_ft_way_valid),
      .resp_ft_way(resp_ft_way),
      .resp_meta(resp_meta),
      .upd_valid(upd_valid),
      .upd_ready(upd_ready),
      .upd_pc(upd_pc),
      .upd_end(upd_end),
      .upd_taken(upd_taken),
      .upd_target(upd_target),
      .upd_pd_valid(upd_pd_valid),
      .upd_pd_off(upd_pd_off),
      .upd_pd_cfi(upd_pd_cfi),
      .upd_pd_rvc(upd_pd_rvc),
      .upd_pd_target(upd_pd_target),
      .upd_next_way_valid(upd_next_way_valid),
      .upd_next_way(upd_next_way),
      .upd_meta(upd_meta)
  );

  int errors;

  initial begin
    #(WATCHDOG * 10);
    // $finish(1) would exit with status 0, so a hang must end in $fatal
    $fatal(1, "FAIL watchdog after %0d cycles", WATCHDOG);
  end

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $display("  error at %0t: %s", $time, what);
    end
  endtask

  task automatic report(input string name, input int start_errors);
    if (errors == start_errors) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors - start_errors);
  endtask

  // update fields for one or two predecoded transfers; applied at the next edge
  task automatic set_update(input [VA_W-1:0] pc, input [OFF_W-1:0] end_off, input bit taken,
                            input [VA_W-1:0] target, input [SLOTS-1:0] pd_valid,
                            input [OFF_W-1:0] off0, input [CFI_W-1:0] cfi0, input [OFF_W-1:0] off1,
                            input [CFI_W-1:0] cfi1, input [META_W-1:0] meta);
    upd_valid = 1'b1;
    upd_pc = pc;
    upd_end = end_off;
    upd_taken = taken;
    upd_target = target;
    upd_pd_valid = pd_valid;
    upd_pd_off = {off1, off0};
    upd_pd_cfi = {cfi1, cfi0};
    upd_pd_rvc = 2'b00;
    upd_pd_target = {U_PC, T_PC};
    upd_next_way_valid = 1'b1;
    upd_next_way = 2'd2;
    upd_meta = meta;
  endtask

  // read a window and return the response two cycles later
  task automatic lookup(input [VA_W-1:0] pc, output logic [META_W-1:0] meta);
    @(negedge clk);
    req_valid = 1'b1;
    req_pc = pc;
    @(negedge clk);
    req_valid = 1'b0;
    @(negedge clk);
    meta = resp_meta;
  endtask

  task automatic update(input [VA_W-1:0] pc, input [OFF_W-1:0] end_off, input bit taken,
                        input [SLOTS-1:0] pd_valid, input [OFF_W-1:0] off0, input [CFI_W-1:0] cfi0,
                        input [OFF_W-1:0] off1, input [CFI_W-1:0] cfi1, input [META_W-1:0] meta);
    @(negedge clk);
    set_update(pc, end_off, taken, T_PC, pd_valid, off0, cfi0, off1, cfi1, meta);
    @(posedge clk);
    while (!upd_ready) @(posedge clk);
    @(negedge clk);
    upd_valid = 1'b0;
  endtask

  logic [META_W-1:0] meta;
  logic [META_W-1:0] meta_before;
  int start_errors;

  initial begin
    errors = 0;
    sweep_valid = 1'b0;
    sweep_idx = '0;
    req_valid = 1'b0;
    req_pc = '0;
    upd_valid = 1'b0;
    set_update('0, '0, 1'b0, '0, '0, '0, '0, '0, '0, '0);
    upd_valid = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    sweep_valid = 1'b1;
    for (int i = 0; i < 1024; i++) begin
      sweep_idx = i[9:0];
      @(negedge clk);
    end
    sweep_valid  = 1'b0;

    // an update is seen by reads from the next cycle, not by one in its own cycle
    start_errors = errors;
    @(negedge clk);
    set_update(W_PC, 4'd5, 1'b1, T_PC, 2'b01, 4'd4, `HF_CFI_JAL, 4'd0, `HF_CFI_NONE, '0);
    req_valid = 1'b1;
    req_pc = W_PC;
    @(negedge clk);
    upd_valid = 1'b0;
    @(negedge clk);
    req_valid = 1'b0;
    check(!resp_hit, "read in the update cycle saw the update");
    @(negedge clk);
    check(resp_hit && resp_slot_valid == 2'b01, "read after the update missed");
    check(
        resp_slot_off[3:0] == 4'd4 && resp_slot_cfi[2:0] == `HF_CFI_JAL &&
          resp_slot_target[VA_W-1:0] == T_PC,
        "slot fields");
    check(resp_slot_tway_valid[0] && resp_slot_tway[1:0] == 2'd2, "exit target way");
    report("btb_update_visibility", start_errors);

    // merge: an older slot before the start stays ahead of the new one
    start_errors = errors;
    lookup(W_PC + 48'd12, meta);
    check(meta[0] == 1'b1, "start parcel 6 missed the window entry");
    update(W_PC + 48'd12, 4'd15, 1'b0, 2'b01, 4'd8, `HF_CFI_BR, 4'd0, `HF_CFI_NONE, meta);
    lookup(W_PC, meta);
    check(resp_hit && resp_slot_valid == 2'b11, "merged entry does not hold two slots");
    check(resp_slot_off == {4'd8, 4'd4} && resp_slot_cfi == {`HF_CFI_BR, `HF_CFI_JAL},
          "merged slot order");
    check(resp_ft_way_valid && resp_ft_way == 2'd2, "fall-through way");
    // new slots take priority over old ones before the start
    update(W_PC + 48'd20, 4'd13, 1'b1, 2'b01, 4'd12, `HF_CFI_JAL, 4'd0, `HF_CFI_NONE, meta);
    lookup(W_PC, meta);
    check(resp_slot_off == {4'd12, 4'd4} && resp_slot_cfi == {`HF_CFI_JAL, `HF_CFI_JAL},
          "new slot not kept over an old one");
    report("btb_merge_rule", start_errors);

    // no transfer in the block writes nothing
    start_errors = errors;
    meta_before  = meta;
    update(W_PC + 48'd4, 4'd15, 1'b0, 2'b01, 4'd1, `HF_CFI_BR, 4'd0, `HF_CFI_NONE, meta);
    lookup(W_PC, meta);
    check(meta == meta_before, "entry changed by a block without transfers in range");
    report("btb_no_write", start_errors);

    // a miss allocates the lowest invalid way of the set
    start_errors = errors;
    lookup(W2_PC, meta);
    check(!resp_hit && meta[6:3] == 4'b0001, "other tag hit or wrong valid bits");
    update(W2_PC, 4'd3, 1'b1, 2'b01, 4'd2, `HF_CFI_JAL, 4'd0, `HF_CFI_NONE, meta);
    lookup(W2_PC, meta);
    check(resp_hit && resp_way == 2'd1, $sformatf("allocated in way %0d", resp_way));
    lookup(W_PC, meta);
    check(resp_hit && resp_way == 2'd0, "first entry lost");
    report("btb_victim_way", start_errors);

    // reads on one bank keep updates queued; the queue forwards and holds when full
    start_errors = errors;
    @(negedge clk);
    req_valid = 1'b1;
    req_pc = W_PC;
    for (int i = 0; i < 4; i++) begin
      set_update(T_PC + 48'd64 * i, 4'd1, 1'b1, U_PC, 2'b01, 4'd0, `HF_CFI_JAL, 4'd0, `HF_CFI_NONE,
                 '0);
      check(upd_ready, $sformatf("update %0d refused", i));
      @(negedge clk);
    end
    upd_valid = 1'b0;
    check(hold && !upd_ready, "no hold with a full queue");
    req_pc = T_PC + 48'd64 * 3;
    @(negedge clk);
    req_valid = 1'b0;
    @(negedge clk);
    check(resp_hit && resp_slot_off[3:0] == 4'd0, "queued entry not forwarded");
    check(!hold, "hold stays after the bank is free");
    repeat (4) @(negedge clk);
    lookup(T_PC, meta);
    check(resp_hit, "drained entry lost");
    report("btb_queue_hold_forward", start_errors);

    if (errors == 0) begin
      $display("PASS tb_btb");
      $finish(0);
    end else begin
      $display("FAIL tb_btb (%0d errors)", errors);
      $fatal(1);
    end
  end

endmodule
