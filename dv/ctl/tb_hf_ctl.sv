`include "hf_defs.vh"

module tb_hf_ctl;

  localparam int WATCHDOG_CYCLES = 20000;
`ifdef HF_BUILD_E
  localparam int COUNTERS = 28;
`else
  localparam int COUNTERS = 24;
`endif
  localparam int VA_W = `HF_VA_W;
  localparam int ASID_W = `HF_ASID_W;
  localparam int EV_W = `HF_EV_W;

  // values from the register table of the specification
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CONFIG = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_CMD = 12'h00C;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_SIZES = 12'h014;
  localparam logic [11:0] ADDR_COUNT = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4846_0001;
`ifdef HF_BUILD_E
  localparam logic [31:0] CONFIG_VALUE = (32'd4 << 0) | (32'd16 << 4) | (32'd4 << 12) |
      (32'd32 << 16);
  localparam logic [31:0] SIZES_VALUE = 32'h0003_0094;
  localparam logic [11:0] FIRST_UNMAPPED_COUNT = 12'h1E0;
  localparam int UC_UOPS = 8;
`else
  localparam logic [31:0] CONFIG_VALUE = (32'd8 << 0) | (32'd32 << 4) | (32'd4 << 12) |
      (32'd64 << 16) | (32'd1 << 24);
  localparam logic [31:0] SIZES_VALUE = 32'h0060_05A8;
  localparam logic [11:0] FIRST_UNMAPPED_COUNT = 12'h1C0;
  localparam int UC_UOPS = 16;
`endif
  localparam logic [31:0] CTRL_RESET = 32'h0000_0007;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  logic fence_valid;
  wire fence_ready;
  logic fence_kind;
  logic fence_addr_valid;
  logic [VA_W-1:0] fence_addr;
  logic fence_asid_valid;
  logic [ASID_W-1:0] fence_asid;
  logic be_rd_valid;
  logic context_switch;
  wire fence_hold;
  wire ic_inv_all;
  wire ic_nofill_all;
  wire tlb_flush_valid;
  wire tlb_flush_addr_valid;
  wire [VA_W-1:0] tlb_flush_addr;
  wire tlb_flush_asid_valid;
  wire [ASID_W-1:0] tlb_flush_asid;
  wire uc_inv_all;
  wire pred_flush_req;
  wire pred_flush_cmd;
  logic pred_flush_busy;
  logic init_busy;
  wire [31:0] cfg_ctrl;
  logic [EV_W-1:0] events_bpu;
  logic [EV_W-1:0] events_ftq;
  logic [EV_W-1:0] events_fetch;
  logic [EV_W-1:0] events_dec;
  logic [`HF_UC_CNT_W-1:0] uc_delivered;
  logic [3:0] dec_delivered;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hf_ctl dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .s_fence_valid(fence_valid),
      .s_fence_ready(fence_ready),
      .s_fence_kind(fence_kind),
      .s_fence_addr_valid(fence_addr_valid),
      .s_fence_addr(fence_addr),
      .s_fence_asid_valid(fence_asid_valid),
      .s_fence_asid(fence_asid),
      .be_rd_valid(be_rd_valid),
      .context_switch(context_switch),
      .fence_hold(fence_hold),
      .ic_inv_all(ic_inv_all),
      .ic_nofill_all(ic_nofill_all),
      .tlb_flush_valid(tlb_flush_valid),
      .tlb_flush_addr_valid(tlb_flush_addr_valid),
      .tlb_flush_addr(tlb_flush_addr),
      .tlb_flush_asid_valid(tlb_flush_asid_valid),
      .tlb_flush_asid(tlb_flush_asid),
      .uc_inv_all(uc_inv_all),
      .pred_flush_req(pred_flush_req),
      .pred_flush_cmd(pred_flush_cmd),
      .pred_flush_busy(pred_flush_busy),
      .init_busy(init_busy),
      .cfg_ctrl(cfg_ctrl),
      .events_bpu(events_bpu),
      .events_ftq(events_ftq),
      .events_fetch(events_fetch),
      .events_dec(events_dec),
      .uc_delivered(uc_delivered),
      .dec_delivered(dec_delivered)
  );

  int cycle;
  int errors;
  int test_errors;
  int flush_pulses;
  int cmd_pulses;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("FAIL watchdog: %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  always @(posedge clk) if (rst_n && pred_flush_req) flush_pulses <= flush_pulses + 1;
  always @(posedge clk) if (rst_n && pred_flush_cmd) cmd_pulses <= cmd_pulses + 1;

  task automatic check(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      $display("  mismatch %s: %h, expected %h", what, got, expected);
      test_errors++;
    end
  endtask

  task automatic idle_inputs();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    fence_valid = 1'b0;
    be_rd_valid = 1'b0;
    context_switch = 1'b0;
    events_bpu = '0;
    events_ftq = '0;
    events_fetch = '0;
    events_dec = '0;
    uc_delivered = '0;
    dec_delivered = '0;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // one transfer: setup at a falling edge, access at the next, sampled pulses_before the rising edge
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    #4;
    if (!pready) begin
      $display("  mismatch: PREADY low in the access phase at %h", addr);
      test_errors++;
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, logic expected_error);
    logic [31:0] data;
    logic error;
    apb(1'b0, addr, '0, data, error);
    check($sformatf("read %h", addr), data, expected);
    check($sformatf("read error %h", addr), error, expected_error);
  endtask

  task automatic write_expect(logic [11:0] addr, logic [31:0] data, logic expected_error);
    logic [31:0] unused;
    logic error;
    apb(1'b1, addr, data, unused, error);
    check($sformatf("write error %h", addr), error, expected_error);
  endtask

  task automatic read_counter(int n, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    logic error;
    apb(1'b0, ADDR_COUNT + 12'(8 * n), '0, low, error);
    apb(1'b0, ADDR_COUNT + 12'(8 * n + 4), '0, high, error);
    value = {high, low};
  endtask

  task automatic finish_test(string name);
    if (test_errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d mismatches", name, test_errors);
    errors += test_errors;
    test_errors = 0;
  endtask

  task automatic test_registers();
    do_reset(3);
    read_expect(ADDR_ID, ID_VALUE, 1'b0);
    read_expect(ADDR_CONFIG, CONFIG_VALUE, 1'b0);
    read_expect(ADDR_SIZES, SIZES_VALUE, 1'b0);
    read_expect(ADDR_CTRL, CTRL_RESET, 1'b0);
    read_expect(ADDR_CMD, 32'd0, 1'b0);
    read_expect(ADDR_STATUS, 32'd0, 1'b0);
    check("cfg_ctrl after reset", cfg_ctrl, CTRL_RESET);
    write_expect(ADDR_CTRL, 32'hFFFF_FFFF, 1'b0);
    read_expect(ADDR_CTRL, 32'h0000_000F, 1'b0);
    write_expect(ADDR_CTRL, 32'h0000_0005, 1'b0);
    read_expect(ADDR_CTRL, 32'h0000_0005, 1'b0);
    check("cfg_ctrl", cfg_ctrl, 32'h5);
    init_busy = 1'b1;
    read_expect(ADDR_STATUS, 32'd1, 1'b0);
    init_busy = 1'b0;
    finish_test("ctl_registers");
  endtask

  task automatic test_errors_cases();
    logic [11:0] unmapped[9];
    unmapped = '{12'h018, 12'h0FC, FIRST_UNMAPPED_COUNT, 12'h1FC, 12'h200, 12'hFFC, 12'h001,
                 12'h00A, 12'h102};
    do_reset(2);
    // writes to read-only registers change nothing
    write_expect(ADDR_ID, 32'h1234_5678, 1'b1);
    write_expect(ADDR_CONFIG, 32'h1234_5678, 1'b1);
    write_expect(ADDR_SIZES, 32'h1234_5678, 1'b1);
    write_expect(ADDR_STATUS, 32'h3, 1'b1);
    write_expect(ADDR_COUNT, 32'h1, 1'b1);
    write_expect(ADDR_COUNT + 12'h074, 32'h1, 1'b1);
    read_expect(ADDR_ID, ID_VALUE, 1'b0);
    read_expect(ADDR_SIZES, SIZES_VALUE, 1'b0);
    read_expect(ADDR_COUNT, 32'd0, 1'b0);
    read_expect(ADDR_COUNT + 12'h074, 32'd0, 1'b0);
    // unmapped addresses
    foreach (unmapped[k]) begin
      read_expect(unmapped[k], 32'd0, 1'b1);
      write_expect(unmapped[k], 32'hFFFF_FFFF, 1'b1);
    end
    read_expect(ADDR_CTRL, CTRL_RESET, 1'b0);
    check("no flush request from errors", flush_pulses, 0);
    finish_test("ctl_pslverr");
  endtask

  task automatic test_counters();
    logic [63:0] value;
    int expected[COUNTERS];
    do_reset(2);
    foreach (expected[n]) expected[n] = 0;
    // each counter gets its own number of events
    for (int round = 0; round < 20; round++) begin
      @(negedge clk);
      idle_inputs();
      events_ftq[`HF_EVQ_COMMIT] = round < 3;
      events_ftq[`HF_EVQ_COND0] = round < 5;
      events_ftq[`HF_EVQ_COND1] = round < 2;
      events_bpu[`HF_EVB_BR_MISS] = round < 4;
      events_bpu[`HF_EVB_RET_MISS] = round < 6;
      events_bpu[`HF_EVB_IND_MISS] = round < 7;
      events_bpu[`HF_EVB_BTB_MISS] = round < 8;
      events_bpu[`HF_EVB_OVERRIDE] = round < 9;
      events_bpu[`HF_EVB_EARLY] = round < 10;
      events_fetch[`HF_EVF_BLOCK] = round < 11;
      events_fetch[`HF_EVF_IC_ACCESS] = round < 12;
      events_fetch[`HF_EVF_IC_MISS] = round < 13;
      events_fetch[`HF_EVF_WAY1] = round < 6;
      events_fetch[`HF_EVF_WAY4] = round >= 3 && round < 5;
      events_fetch[`HF_EVF_TLB_MISS] = round < 14;
      events_fetch[`HF_EVF_WAY_REPLAY] = round < 15;
      events_dec[`HF_EVD_UC_HIT] = round < 16;
      events_fetch[`HF_EVF_UC_MISS] = round < 17;
      events_dec[`HF_EVD_UC_FILL] = round < 18;
      events_dec[`HF_EVD_UC_INVAL] = round < 19;
      uc_delivered = round < 4 ? `HF_UC_CNT_W'(UC_UOPS) : '0;
      dec_delivered = round < 5 ? 4'd8 : round == 5 ? 4'd3 : 4'd0;
      events_fetch[`HF_EVF_PF_ISSUE] = round < 6;
      events_fetch[`HF_EVF_PF_USED] = round < 7;
      events_fetch[`HF_EVF_PF_EVICT] = round < 4;
      events_fetch[`HF_EVF_PF_DROP] = round >= 2 && round < 9;
      events_fetch[`HF_EVF_MISS_STALL] = round < 19;
`ifdef HF_BUILD_E
      events_dec[`HF_EVD_LB_END_MISMATCH] = round < 2;
      events_dec[`HF_EVD_LB_END_REDIRECT] = round >= 4 && round < 9;
      events_dec[`HF_EVD_LB_END_FLUSH] = round == 7;
      events_dec[`HF_EVD_LB_END_DISCARD] = round >= 10;
      events_dec[`HF_EVD_UC_HIT_SECOND] = round < 3;
`endif
    end
    @(negedge clk);
    idle_inputs();
`ifdef HF_BUILD_E
    expected = '{3, 7, 4, 6, 7, 8, 9, 10, 11, 12, 13, 14, 14, 15, 19, 17, 18, 19, 32, 43, 6, 7, 11,
                 19, 2, 5, 1, 10};
`else
    expected = '{3, 7, 4, 6, 7, 8, 9, 10, 11, 12, 13, 14, 14, 15, 16, 17, 18, 19, 64, 43, 6, 7, 11, 19};
`endif
    for (int n = 0; n < COUNTERS; n++) begin
      read_counter(n, value);
      check($sformatf("counter %0d", n), value, 64'(expected[n]));
    end
    // carry into the high half and wrap
    dut.count_reg[2] = 64'h0000_0000_FFFF_FFFE;
    dut.count_reg[3] = 64'hFFFF_FFFF_FFFF_FFFF;
    @(negedge clk);
    events_bpu[`HF_EVB_BR_MISS]  = 1'b1;
    events_bpu[`HF_EVB_RET_MISS] = 1'b1;
    repeat (3) @(negedge clk);
    idle_inputs();
    read_counter(2, value);
    check("counter 2 carry", value, 64'h0000_0001_0000_0001);
    read_counter(3, value);
    check("counter 3 wrap", value, 64'h0000_0000_0000_0002);
    // clear, with an event in the same cycle
    fork
      write_expect(ADDR_CMD, 32'h2, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        events_fetch[`HF_EVF_BLOCK] = 1'b1;
        @(negedge clk);
        events_fetch[`HF_EVF_BLOCK] = 1'b0;
      end
    join
    for (int n = 0; n < COUNTERS; n++) begin
      read_counter(n, value);
      check($sformatf("counter %0d after clear", n), value, 64'd0);
    end
    check("no flush request from a clear", flush_pulses, 0);
    finish_test("ctl_counters");
  endtask

  // an event is counted one cycle after the cycle it is raised in
  task automatic test_count_lag();
    logic [63:0] value;
    do_reset(2);
    @(negedge clk);
    events_bpu[`HF_EVB_BR_MISS] = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ADDR_COUNT + 12'(8 * 2);
    @(negedge clk);
    events_bpu[`HF_EVB_BR_MISS] = 1'b0;
    penable = 1'b1;
    #4 check("read in the cycle after the event", prdata, 32'd0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_counter(2, value);
    check("read two cycles after the event", value, 64'd1);
    // an event in the cycle before a clear is cleared, one in the cycle after it is counted
    fork
      write_expect(ADDR_CMD, 32'h2, 1'b0);
      begin
        @(negedge clk);
        events_bpu[`HF_EVB_RET_MISS] = 1'b1;
        @(negedge clk);
        events_bpu[`HF_EVB_RET_MISS] = 1'b0;
        @(negedge clk);
        events_bpu[`HF_EVB_IND_MISS] = 1'b1;
        @(negedge clk);
        events_bpu[`HF_EVB_IND_MISS] = 1'b0;
      end
    join
    read_counter(2, value);
    check("counter 2 after clear", value, 64'd0);
    read_counter(3, value);
    check("event before the clear", value, 64'd0);
    read_counter(4, value);
    check("event after the clear", value, 64'd1);
    finish_test("ctl_count_lag");
  endtask

  task automatic test_pred_flush();
    int pulses_before;
    int cmd_before;
    do_reset(2);
    pulses_before = flush_pulses;
    cmd_before = cmd_pulses;
    write_expect(ADDR_CMD, 32'h1, 1'b0);
    @(negedge clk);
    check("flush request from CMD", flush_pulses - pulses_before, 1);
    check("CMD[0] seen by the predictor", cmd_pulses - cmd_before, 1);
    // the request is seen in STATUS until the predictor reports busy
    pred_flush_busy = 1'b1;
    read_expect(ADDR_STATUS, 32'd1, 1'b0);
    pred_flush_busy = 1'b0;
    read_expect(ADDR_STATUS, 32'd0, 1'b0);
    // CTRL[3] is clear after reset
    pulses_before = flush_pulses;
    @(negedge clk);
    context_switch = 1'b1;
    @(negedge clk);
    context_switch = 1'b0;
    repeat (2) @(negedge clk);
    check("no request with CTRL[3] clear", flush_pulses - pulses_before, 0);
    write_expect(ADDR_CTRL, 32'hF, 1'b0);
    pulses_before = flush_pulses;
    @(negedge clk);
    context_switch = 1'b1;
    @(negedge clk);
    context_switch = 1'b0;
    check("request pulse", pred_flush_req, 1'b1);
    @(negedge clk);
    check("one-cycle request", pred_flush_req, 1'b0);
    check("flush request from a context switch", flush_pulses - pulses_before, 1);
    finish_test("ctl_pred_flush");
  endtask

  // STATUS[0] read in every cycle from the request on, by back-to-back transfers, while the
  // predictor raises busy a given number of cycles after the request pulse
  task automatic test_status_after_request(int busy_delay);
    int busy_at;
    do_reset(2);
    busy_at = -1;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ADDR_CMD;
    pwdata = 32'h1;
    @(negedge clk);
    penable = 1'b1;
    for (int n = 0; n < busy_delay + 6; n++) begin
      @(negedge clk);
      if (pred_flush_req) busy_at = cycle + busy_delay;
      if (busy_at >= 0 && cycle >= busy_at) pred_flush_busy = 1'b1;
      // setup of a STATUS read, then its access phase
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = ADDR_STATUS;
      @(negedge clk);
      if (pred_flush_req) busy_at = cycle + busy_delay;
      if (busy_at >= 0 && cycle >= busy_at) pred_flush_busy = 1'b1;
      penable = 1'b1;
      #4;
      check($sformatf("STATUS[0] in read %0d after the request", n), prdata[0], 1'b1);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check("busy raised by the model", pred_flush_busy, 1'b1);
    pred_flush_busy = 1'b0;
    repeat (2) @(negedge clk);
    read_expect(ADDR_STATUS, 32'd0, 1'b0);
    finish_test($sformatf("ctl_status_after_request_%0d", busy_delay));
  endtask

  // a fence request held until ready; returns the cycles from request to each output
  task automatic run_fence(logic kind, logic addr_valid, logic [VA_W-1:0] addr, logic asid_valid,
                           logic [ASID_W-1:0] asid, int redirect_at, output int hold_at,
                           output int inval_at, output int ready_at);
    int start;
    hold_at  = -1;
    inval_at = -1;
    ready_at = -1;
    @(negedge clk);
    fence_valid = 1'b1;
    fence_kind = kind;
    fence_addr_valid = addr_valid;
    fence_addr = addr;
    fence_asid_valid = asid_valid;
    fence_asid = asid;
    start = cycle;
    while (ready_at < 0 && cycle - start < 20) begin
      be_rd_valid = (cycle - start) == redirect_at;
      #4;
      if (fence_hold && hold_at < 0) hold_at = cycle - start;
      if (uc_inv_all) begin
        inval_at = cycle - start;
        check("ic_inv_all", ic_inv_all, kind == `HF_FENCE_I);
        check("ic_nofill_all", ic_nofill_all, kind == `HF_FENCE_I);
        check("tlb_flush_valid", tlb_flush_valid, kind == `HF_FENCE_VMA);
        if (kind == `HF_FENCE_VMA) begin
          check("tlb_flush_addr_valid", tlb_flush_addr_valid, addr_valid);
          check("tlb_flush_asid_valid", tlb_flush_asid_valid, asid_valid);
          if (addr_valid) check("tlb_flush_addr", tlb_flush_addr, addr);
          if (asid_valid) check("tlb_flush_asid", tlb_flush_asid, asid);
        end
      end
      if (fence_ready) ready_at = cycle - start;
      @(negedge clk);
    end
    fence_valid = 1'b0;
    be_rd_valid = 1'b0;
  endtask

  task automatic test_fences();
    int hold_at;
    int inval_at;
    int ready_at;
    logic [31:0] data;
    logic error;
    do_reset(2);
    run_fence(`HF_FENCE_I, 1'b0, '0, 1'b0, '0, -1, hold_at, inval_at, ready_at);
    check("fence.i hold cycle", hold_at, 1);
    check("fence.i invalidate cycle", inval_at, 2);
    check("fence.i ready cycle", ready_at, 3);
    // fetch stays held until the redirect after the fence
    repeat (5) @(negedge clk);
    check("hold after ready", fence_hold, 1'b1);
    read_expect(ADDR_STATUS, 32'd0, 1'b0);
    be_rd_valid = 1'b1;
    @(negedge clk);
    be_rd_valid = 1'b0;
    check("hold released by redirect", fence_hold, 1'b0);
    run_fence(`HF_FENCE_VMA, 1'b1, 48'h7FFF_1234_5000, 1'b1, 16'hBEEF, -1, hold_at, inval_at,
              ready_at);
    check("sfence.vma ready cycle", ready_at, 3);
    check("sfence.vma invalidate cycle", inval_at, 2);
    @(negedge clk);
    be_rd_valid = 1'b1;
    @(negedge clk);
    be_rd_valid = 1'b0;
    run_fence(`HF_FENCE_VMA, 1'b0, '0, 1'b1, 16'h0042, -1, hold_at, inval_at, ready_at);
    check("sfence.vma by asid ready cycle", ready_at, 3);
    // a redirect inside the sequence releases the hold once the fence is done
    run_fence(`HF_FENCE_I, 1'b0, '0, 1'b0, '0, 2, hold_at, inval_at, ready_at);
    check("fence with redirect ready cycle", ready_at, 3);
    check("hold released after the fence", fence_hold, 1'b0);
    // STATUS[1] while a fence is in progress
    fork
      run_fence(`HF_FENCE_I, 1'b0, '0, 1'b0, '0, -1, hold_at, inval_at, ready_at);
      begin
        apb(1'b0, ADDR_STATUS, '0, data, error);
        check("STATUS fence bit", data, 32'd2);
      end
    join
    be_rd_valid = 1'b1;
    @(negedge clk);
    be_rd_valid = 1'b0;
    apb(1'b0, ADDR_STATUS, '0, data, error);
    check("STATUS after fence", data, 32'd0);
    finish_test("ctl_fences");
  endtask

  task automatic test_reset_in_access();
    logic [31:0] data;
    logic error;
    do_reset(2);
    // reset lands in the access phase of a CTRL write
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = ADDR_CTRL;
    pwdata = 32'h0;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #4 check("PREADY in reset", pready, 1'b0);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    // an access in the first cycle after reset
    apb(1'b0, ADDR_CTRL, '0, data, error);
    check("CTRL after reset in access", data, CTRL_RESET);
    check("error after reset in access", error, 1'b0);
    // reset in the cycle the fence would complete, the backend dropping its request with it
    @(negedge clk);
    fence_valid = 1'b1;
    fence_kind  = `HF_FENCE_I;
    repeat (3) @(negedge clk);
    check("fence hold pulses_before reset", fence_hold, 1'b1);
    rst_n = 1'b0;
    fence_valid = 1'b0;
    #4 check("fence ready in reset", fence_ready, 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) begin
      #4 check("fence ready after reset", fence_ready, 1'b0);
      check("hold cleared by reset", fence_hold, 1'b0);
      @(negedge clk);
    end
    // the access phase falls in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ADDR_ID;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #4 check("PREADY in the first cycle", pready, 1'b1);
    check("ID in the first cycle", prdata, ID_VALUE);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    finish_test("ctl_reset_in_access");
  endtask

  initial begin
    rst_n = 1'b0;
    errors = 0;
    test_errors = 0;
    flush_pulses = 0;
    idle_inputs();
    paddr = '0;
    pwdata = '0;
    fence_kind = 1'b0;
    fence_addr_valid = 1'b0;
    fence_addr = '0;
    fence_asid_valid = 1'b0;
    fence_asid = '0;
    pred_flush_busy = 1'b0;
    init_busy = 1'b0;
    test_registers();
    test_errors_cases();
    test_counters();
    test_count_lag();
    test_pred_flush();
    test_status_after_request(0);
    test_status_after_request(1);
    test_status_after_request(5);
    test_fences();
    test_reset_in_access();
    if (errors != 0) begin
      $display("FAIL tb_hf_ctl: %0d mismatches", errors);
      $fatal(1);
    end
    $display("PASS tb_hf_ctl");
    $finish;
  end

endmodule
