`include "hf_defs.vh"

module tb_lbuf_smoke;

  localparam LANES = `HF_DEC_W;
  localparam UOP_W = `HF_UOP_W;
  localparam OFF_W = `HF_OFF_W;
  localparam SLOT_W = `HF_UC_SLOT_W;
  localparam UOPS = `HF_UC_BLOCK_UOPS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;
  logic [1:0] priv = `HF_PRIV_M;
  logic [63:0] satp = 64'd0;
  logic pred_flush = 1'b0;
  logic fence_hold = 1'b0;
  logic inv_all = 1'b0;
  logic rd_valid = 1'b0;
  logic rd_all = 1'b0;
  logic rd_keep = 1'b0;
  logic rd_flush_self = 1'b0;
  logic [6:0] rd_ptr = '0;
  logic rd_ahead = 1'b0;
  logic be_rd_valid = 1'b0;
  logic [1:0] be_rd_kind = '0;
  logic [6:0] be_rd_ptr = '0;
  logic [OFF_W-1:0] be_rd_offset = '0;
  logic be_commit_valid = 1'b0;
  logic [6:0] be_commit_ptr = '0;
  logic [47:0] lk_va = '0;
  logic [OFF_W-1:0] lk_end = '0;
  logic lk_taken = 1'b0;
  logic [47:0] lk_target = '0;
  logic lk_hit;
  logic lk_start;
  logic [OFF_W-1:0] lk_rec_end;
  logic lk_rec_taken;
  logic [47:0] lk_rec_target;
  logic [3:0] lk_index;
  logic lk_issue = 1'b0;
  logic lk_issue_lb = 1'b0;
  logic lk_keep = 1'b0;
  logic lk_drop = 1'b0;
  logic [6:0] lk_ptr = '0;
  logic convert_valid = 1'b0;
  logic rejoin_valid = 1'b0;
  logic [47:0] convert_target = '0;
  logic supply_running;
  logic read_valid = 1'b0;
  logic [3:0] read_index = '0;
  logic cmp_ok;
  logic [UOPS-1:0] cmp_mask;
  logic [UOPS*SLOT_W-1:0] cmp_uops;
  logic [OFF_W-1:0] cmp_end;
  logic cmp_skip;
  logic cmp_dangle;
  logic [`HF_PARCELS-1:0] cmp_cfi_end;
  logic cmp_jal_valid;
  logic [OFF_W-1:0] cmp_jal_end;
  logic cmp_taken;
  logic [47:0] cmp_target;
  logic dl_fail = 1'b0;
  logic [LANES-1:0] lane_valid = '0;
  logic [LANES*UOP_W-1:0] lane_uop = '0;
  logic [LANES-1:0] lane_last = '0;
  logic [LANES*OFF_W-1:0] lane_start = '0;
  logic ev_capture;
  logic ev_discard;
  logic ev_end_mismatch;
  logic ev_end_redirect;
  logic ev_end_flush;
  logic ev_end_discard;

  hf_lbuf dut (.*);

  always #5 clk = !clk;

  int errors = 0;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // a micro-op as the decoders give it
  function automatic logic [UOP_W-1:0] uop(input logic [47:0] pc, input logic [6:0] ptr,
                                           input logic [2:0] cfi, input logic [31:0] imm,
                                           input bit taken);
    logic [UOP_W-1:0] u = '0;
    u[`HF_UOP_PC_LSB+:48] = pc;
    u[`HF_UOP_FTQ_LSB+:7] = ptr;
    u[`HF_UOP_OP_LSB+:8] = cfi == `HF_CFI_NONE ? `HF_OP_ADDI : `HF_OP_BNE;
    u[`HF_UOP_IMM_LSB+:32] = imm;
    u[`HF_UOP_CFI_LSB+:3] = cfi;
    u[`HF_UOP_PRED_TAKEN] = taken;
    return u;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_of(input logic [UOP_W-1:0] u);
    return {u[UOP_W-1:`HF_UOP_PRED_TAKEN+1], u[`HF_UOP_PRED_TAKEN-1:`HF_UOP_OP_LSB], u[OFF_W:1]};
  endfunction

  // loop: A at 0x1000 (four 32-bit instructions, not taken), B at 0x1010 with a
  // taken BNE at 0x1014 back to 0x1000
  localparam logic [47:0] HEAD = 48'h1000;
  localparam logic [47:0] TAIL = 48'h1014;
  logic [UOP_W-1:0] block_a[4];
  logic [UOP_W-1:0] block_b[2];

  task automatic make_blocks(input logic [6:0] ptr_a, input logic [6:0] ptr_b);
    for (int i = 0; i < 4; i++) block_a[i] = uop(HEAD + 4 * i, ptr_a, `HF_CFI_NONE, 32'd0, 0);
    block_b[0] = uop(48'h1010, ptr_b, `HF_CFI_NONE, 32'd0, 0);
    block_b[1] = uop(TAIL, ptr_b, `HF_CFI_BR, -32'sd20, 1);
  endtask

  task automatic lanes(input int count, input logic [UOP_W-1:0] u[4], input bit last[4],
                       input logic [OFF_W-1:0] start[4]);
    lane_valid = '0;
    lane_last  = '0;
    for (int k = 0; k < count; k++) begin
      lane_valid[k] = 1'b1;
      lane_uop[UOP_W*k+:UOP_W] = u[k];
      lane_last[k] = last[k];
      lane_start[OFF_W*k+:OFF_W] = start[k];
    end
    @(posedge clk);
    #1 lane_valid = '0;
  endtask

  // one iteration leaves D1: B of the trigger iteration, then A and B
  task automatic iteration(input logic [6:0] ptr_trigger, input logic [6:0] ptr_a,
                           input logic [6:0] ptr_b);
    logic [UOP_W-1:0] u[4];
    bit last[4];
    logic [OFF_W-1:0] start[4];
    make_blocks(ptr_a, ptr_trigger);
    u = '{block_b[0], block_b[1], block_a[0], block_a[1]};
    last = '{0, 1, 0, 0};
    start = '{0, 0, 0, 0};
    lanes(4, u, last, start);
    u = '{block_a[2], block_a[3], 0, 0};
    make_blocks(ptr_a, ptr_b);
    u[2] = block_b[0];
    u[3] = block_b[1];
    last = '{0, 1, 0, 1};
    lanes(4, u, last, start);
  endtask

  // the tail block of an iteration fetched before the body was usable
  task automatic tail_block(input logic [6:0] ptr);
    logic [UOP_W-1:0] u[4];
    bit last[4];
    logic [OFF_W-1:0] start[4];
    make_blocks(ptr, ptr);
    u = '{block_b[0], block_b[1], 0, 0};
    last = '{0, 1, 0, 0};
    start = '{0, 0, 0, 0};
    lanes(2, u, last, start);
  endtask

  task automatic lookup(input logic [47:0] va, input logic [OFF_W-1:0] end_parcel,
                        input bit taken, input logic [47:0] target, input bit expect_hit,
                        input int expect_index, input bit issue_lb, input logic [6:0] ptr);
    lk_va = va;
    lk_end = end_parcel;
    lk_taken = taken;
    lk_target = target;
    lk_ptr = ptr;
    #1;
    check(lk_hit == expect_hit, $sformatf("lookup %h hit %0d", va, lk_hit));
    if (expect_hit) check(lk_index == expect_index, $sformatf("lookup %h index %0d", va, lk_index));
    lk_issue = 1'b1;
    lk_issue_lb = issue_lb && lk_hit;
    @(posedge clk);
    #1 lk_issue = 1'b0;
    lk_issue_lb = 1'b0;
  endtask

  task automatic read(input int index);
    read_valid = 1'b1;
    read_index = index[3:0];
    @(posedge clk);
    #1 read_valid = 1'b0;
  endtask

  initial begin
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;

    // capture: events in the second cycle after the completing lanes
    iteration(7'd1, 7'd2, 7'd3);
    check(!ev_capture, "capture event one cycle early");
    check(!lk_hit, "hit before the body is captured");
    @(posedge clk);
    #1 check(ev_capture, "capture event");

    // a tail of the same loop before the head issues keeps the body
    tail_block(7'd4);
    @(posedge clk);
    #1;

    // supply: A then B, record 0 and 1, e wraps
    lookup(48'h1000, 3'd7, 0, 48'h0, 1, 0, 1, 7'd5);
    lookup(48'h1010, 3'd3, 1, HEAD, 1, 1, 1, 7'd6);
    lookup(48'h1000, 3'd7, 0, 48'h0, 1, 0, 0, 7'd7);
    check(ev_end_mismatch, "end of supply by mismatch at IF0");

    // slots of record 0 and 1
    read(0);
    check(cmp_ok, "cmp_ok record 0");
    check(cmp_mask == 8'b0000_1111, $sformatf("mask record 0 %b", cmp_mask));
    make_blocks(7'd2, 7'd3);
    for (int j = 0; j < 4; j++) begin
      check(cmp_uops[SLOT_W*j+:SLOT_W] == slot_of(block_a[j]), $sformatf("record 0 slot %0d", j));
    end
    check(cmp_end == 3'd7 && !cmp_taken && cmp_target == 48'h1010 && !cmp_skip && !cmp_dangle,
          "record 0 facts");
    read(1);
    check(cmp_ok && cmp_mask == 8'b0000_0011, "record 1 mask");
    check(cmp_uops[0+:SLOT_W] == slot_of(block_b[0]) && cmp_uops[SLOT_W+:SLOT_W] ==
          slot_of(block_b[1]), "record 1 slots");
    check(cmp_end == 3'd3 && cmp_taken && cmp_target == HEAD && cmp_cfi_end == 8'b0000_1000,
          "record 1 facts");

    // a redirect ends a supply
    lookup(48'h1000, 3'd7, 0, 48'h0, 1, 0, 1, 7'd8);
    rd_valid = 1'b1;
    rd_ptr   = 7'd8;
    rd_keep  = 1'b1;
    @(posedge clk);
    #1 rd_valid = 1'b0;
    check(ev_end_redirect && !ev_end_mismatch, "end of supply by redirect");
    lookup(48'h1010, 3'd3, 1, HEAD, 0, 0, 1, 7'd9);

    // a discard by CTRL[0]
    lookup(48'h1000, 3'd7, 0, 48'h0, 1, 0, 1, 7'd10);
    enable = 1'b0;
    @(posedge clk);
    #1 enable = 1'b1;
    check(ev_discard && ev_end_discard, "discard by CTRL[0]");
    lookup(48'h1000, 3'd7, 0, 48'h0, 0, 0, 1, 7'd11);

    // captured again, then a change of priv stops hits in the next cycle
    iteration(7'd12, 7'd13, 7'd14);
    @(posedge clk);
    #1 priv = `HF_PRIV_S;
    lookup(48'h1000, 3'd7, 0, 48'h0, 1, 0, 0, 7'd15);
    lookup(48'h1000, 3'd7, 0, 48'h0, 0, 0, 0, 7'd16);
    check(ev_discard, "discard by priv");

    // once the head has issued and missed, a tail of the same loop captures again
    iteration(7'd17, 7'd18, 7'd19);
    @(posedge clk);
    #1 check(ev_capture, "capture under the new context");
    lookup(48'h1000, 3'd6, 1, 48'h1010, 0, 0, 0, 7'd20);
    tail_block(7'd21);
    @(posedge clk);
    #1;
    lookup(48'h1000, 3'd7, 0, 48'h0, 0, 0, 0, 7'd22);

    $display("tb_lbuf_smoke: %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_lbuf_smoke failed");
    $finish;
  end

endmodule
