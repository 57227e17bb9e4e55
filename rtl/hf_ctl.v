`include "hf_defs.vh"

module hf_ctl (
    input wire clk,
    input wire rst_n,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    input wire s_fence_valid,
    output wire s_fence_ready,
    input wire s_fence_kind,
    input wire s_fence_addr_valid,
    input wire [`HF_VA_W-1:0] s_fence_addr,
    input wire s_fence_asid_valid,
    input wire [`HF_ASID_W-1:0] s_fence_asid,
    input wire be_rd_valid,
    input wire context_switch,
    output wire fence_hold,
    output wire ic_inv_all,
    output wire ic_nofill_all,
    output wire tlb_flush_valid,
    output wire tlb_flush_addr_valid,
    output wire [`HF_VA_W-1:0] tlb_flush_addr,
    output wire tlb_flush_asid_valid,
    output wire [`HF_ASID_W-1:0] tlb_flush_asid,
    output wire uc_inv_all,
    output wire pred_flush_req,
    output wire pred_flush_cmd,
    input wire pred_flush_busy,
    input wire init_busy,
    output wire [31:0] cfg_ctrl,
    // spare event positions are not counted
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_EV_W-1:0] events_bpu,
    input wire [`HF_EV_W-1:0] events_ftq,
    input wire [`HF_EV_W-1:0] events_fetch,
    input wire [`HF_EV_W-1:0] events_dec,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_UC_CNT_W-1:0] uc_delivered,
    input wire [3:0] dec_delivered
);

  localparam ADDR_W = 12;
  localparam DATA_W = 32;
  // counters 24 to 27 count the ends of loop-buffer supply and exist with a loop buffer only
  localparam COUNTERS = `HF_LB_UOPS > 0 ? 28 : 24;
  localparam COUNT_W = 64;
  localparam COUNT_IDX_W = 5;
  localparam INC_W = 5;
  localparam CTRL_W = 4;
  localparam VA_W = `HF_VA_W;
  localparam ASID_W = `HF_ASID_W;

  // register map
  localparam [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam [ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam [ADDR_W-1:0] ADDR_CMD = 12'h00C;
  localparam [ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam [ADDR_W-1:0] ADDR_SIZES = 12'h014;
  localparam [3:0] COUNT_PAGE = 4'h1;

  localparam CMD_PRED_FLUSH = 0;
  localparam CMD_CLEAR_COUNTERS = 1;
  localparam [DATA_W-1:0] CTRL_RESET = `HF_CTRL_RESET;

  // identification and build constants
  localparam [DATA_W-1:0] ID_VALUE = 32'h4846_0001;
  localparam [3:0] CONFIG_DEC_W = `HF_DEC_W;
  localparam [7:0] CONFIG_FETCH_BYTES = `HF_WIN_BYTES;
  localparam [3:0] CONFIG_IC_WAYS = `HF_IC_WAYS;
  localparam integer IC_KIB = (`HF_IC_WAYS * `HF_IC_SETS * `HF_IC_LINE_BYTES) / 1024;
  localparam [7:0] CONFIG_IC_KIB = IC_KIB[7:0];
  localparam CONFIG_UOP_CACHE = `HF_CONFIG_UOP_CACHE;
  localparam [DATA_W-1:0] CONFIG_VALUE = {
    7'd0, CONFIG_UOP_CACHE, CONFIG_IC_KIB, CONFIG_IC_WAYS, CONFIG_FETCH_BYTES, CONFIG_DEC_W
  };
  localparam [DATA_W-1:0] SIZES_VALUE = `HF_SIZES_VALUE;

  // fence sequencer states, one-hot
  localparam FENCE_STATES = 4;
  localparam FENCE_IDLE = 0;
  localparam FENCE_HOLD = 1;
  localparam FENCE_INVAL = 2;
  localparam FENCE_DONE = 3;
  localparam [FENCE_STATES-1:0] FENCE_IDLE_ONEHOT = 4'b0001;

  integer n;

  // apb decode
  // Reads are answered from registers loaded in the setup phase, and writes decode the address
  // held from it, so no bus input reaches the read data or the error output in the access phase.
  reg [ADDR_W-1:0] paddr_reg;
  wire apb_setup = s_apb_psel & ~s_apb_penable;
  always @(posedge clk) begin
    if (apb_setup) begin
      paddr_reg <= s_apb_paddr;
    end
  end

  wire apb_access = s_apb_psel & s_apb_penable;
  wire apb_write = apb_access & s_apb_pwrite;

  reg [CTRL_W-1:0] ctrl_reg;
  reg [COUNT_W-1:0] count_reg[0:COUNTERS-1];
  reg [COUNT_W-1:0] count_next[0:COUNTERS-1];
  reg pred_flush_req_reg;
  reg [FENCE_STATES-1:0] fence_state_reg;
  reg [FENCE_STATES-1:0] fence_state_next;
  reg fence_hold_reg;
  reg fence_hold_next;
  reg fence_redirect_reg;
  reg fence_kind_reg;
  reg fence_addr_valid_reg;
  reg [VA_W-1:0] fence_addr_reg;
  reg fence_asid_valid_reg;
  reg [ASID_W-1:0] fence_asid_reg;

  // The busy inputs are registered so that STATUS is read from flops of this unit in the access
  // phase. The register comes out of reset set, because the initialization sweep starts there.
  // The predictor reports busy from the cycle of the request pulse at the earliest, and later
  // when the request waits, so the request is held until busy is seen.
  reg pred_busy_reg;
  reg pred_flush_wait_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      pred_busy_reg <= 1'b1;
      pred_flush_wait_reg <= 1'b0;
    end else begin
      pred_busy_reg <= init_busy | pred_flush_busy;
      pred_flush_wait_reg <= (pred_flush_wait_reg | pred_flush_req_reg) & ~pred_flush_busy;
    end
  end

  wire fence_busy = ~fence_state_reg[FENCE_IDLE];
  wire pred_status = pred_busy_reg | pred_flush_req_reg | pred_flush_wait_reg;
  wire [DATA_W-1:0] status_value = {30'd0, fence_busy, pred_status};

  // write decode of the held address
  reg ctrl_write;
  reg cmd_write;

  always @(*) begin
    ctrl_write = 1'b0;
    cmd_write  = 1'b0;
    case (paddr_reg)
      ADDR_CTRL: ctrl_write = 1'b1;
      ADDR_CMD:  cmd_write = 1'b1;
      default:   ;
    endcase
  end

  // Read decode of the setup-phase address. A counter is read as it will stand in the access
  // phase, so a read misses only the events of the cycle before its access phase.
  wire [COUNT_IDX_W-1:0] setup_slot = s_apb_paddr[7:3];
  wire setup_count_hit = (s_apb_paddr[11:8] == COUNT_PAGE) && (setup_slot < COUNTERS) &&
      (s_apb_paddr[1:0] == 2'b00);

  reg [DATA_W-1:0] read_data;
  reg read_error;
  reg setup_write_error;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    read_error = 1'b0;
    setup_write_error = 1'b1;
    case (s_apb_paddr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_CONFIG: read_data = CONFIG_VALUE;
      ADDR_SIZES: read_data = SIZES_VALUE;
      ADDR_CTRL: begin
        read_data = {{(DATA_W - CTRL_W) {1'b0}}, ctrl_reg};
        setup_write_error = 1'b0;
      end
      ADDR_CMD: setup_write_error = 1'b0;
      ADDR_STATUS: ;
      default: begin
        if (setup_count_hit) begin
          read_data = s_apb_paddr[2] ? count_next[setup_slot][COUNT_W-1:DATA_W] :
              count_next[setup_slot][DATA_W-1:0];
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  // The response registers hold a value only in the cycle after a setup phase, which is the
  // access phase, so the outputs are zero outside it without gating by the bus inputs.
  // STATUS alone is read in the access phase, from flops, so that it shows a fence accepted in
  // the setup cycle.
  reg [DATA_W-1:0] prdata_reg;
  reg status_read_reg;
  reg pslverr_reg;

  always @(posedge clk) begin
    if (apb_setup) begin
      prdata_reg <= s_apb_pwrite ? {DATA_W{1'b0}} : read_data;
      status_read_reg <= !s_apb_pwrite && s_apb_paddr == ADDR_STATUS;
      pslverr_reg <= s_apb_pwrite ? setup_write_error : read_error;
    end else begin
      prdata_reg <= {DATA_W{1'b0}};
      status_read_reg <= 1'b0;
      pslverr_reg <= 1'b0;
    end
  end

  assign s_apb_pready  = rst_n;
  assign s_apb_prdata  = prdata_reg | ({DATA_W{status_read_reg}} & status_value);
  assign s_apb_pslverr = pslverr_reg;

  wire ctrl_we = apb_write & ctrl_write;
  wire cmd_we = apb_write & cmd_write;
  wire counters_clear = cmd_we & s_apb_pwdata[CMD_CLEAR_COUNTERS];

  // control register and flush request
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= CTRL_RESET[CTRL_W-1:0];
      pred_flush_req_reg <= 1'b0;
    end else begin
      if (ctrl_we) begin
        ctrl_reg <= s_apb_pwdata[CTRL_W-1:0];
      end
      pred_flush_req_reg <= (cmd_we & s_apb_pwdata[CMD_PRED_FLUSH]) |
          (context_switch & ctrl_reg[`HF_CTRL_CTXFLUSH_EN]);
    end
  end

  // CMD[0] decoded in the setup phase, so the predictor sees the request in the access phase
  // from a flop
  reg pred_flush_cmd_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      pred_flush_cmd_reg <= 1'b0;
    end else begin
      pred_flush_cmd_reg <= apb_setup & s_apb_pwrite & (s_apb_paddr == ADDR_CMD) &
          s_apb_pwdata[CMD_PRED_FLUSH];
    end
  end

  assign cfg_ctrl = {{(DATA_W - CTRL_W) {1'b0}}, ctrl_reg};
  assign pred_flush_req = pred_flush_req_reg;
  assign pred_flush_cmd = pred_flush_cmd_reg;

  // event counters
  wire [INC_W-1:0] event_inc[0:COUNTERS-1];

  assign event_inc[0] = {4'd0, events_ftq[`HF_EVQ_COMMIT]};
  assign event_inc[1] = {4'd0, events_ftq[`HF_EVQ_COND0]} + {4'd0, events_ftq[`HF_EVQ_COND1]};
  assign event_inc[2] = {4'd0, events_bpu[`HF_EVB_BR_MISS]};
  assign event_inc[3] = {4'd0, events_bpu[`HF_EVB_RET_MISS]};
  assign event_inc[4] = {4'd0, events_bpu[`HF_EVB_IND_MISS]};
  assign event_inc[5] = {4'd0, events_bpu[`HF_EVB_BTB_MISS]};
  assign event_inc[6] = {4'd0, events_bpu[`HF_EVB_OVERRIDE]};
  assign event_inc[7] = {4'd0, events_bpu[`HF_EVB_EARLY]};
  assign event_inc[8] = {4'd0, events_fetch[`HF_EVF_BLOCK]};
  assign event_inc[9] = {4'd0, events_fetch[`HF_EVF_IC_ACCESS]};
  assign event_inc[10] = {4'd0, events_fetch[`HF_EVF_IC_MISS]};
  assign event_inc[11] = {2'd0, events_fetch[`HF_EVF_WAY4], 1'b0, events_fetch[`HF_EVF_WAY1]};
  assign event_inc[12] = {4'd0, events_fetch[`HF_EVF_TLB_MISS]};
  assign event_inc[13] = {4'd0, events_fetch[`HF_EVF_WAY_REPLAY]};
  assign event_inc[14] = {4'd0, events_dec[`HF_EVD_UC_HIT]} +
      {4'd0, events_dec[`HF_EVD_UC_HIT_SECOND]};
  assign event_inc[15] = {4'd0, events_fetch[`HF_EVF_UC_MISS]};
  assign event_inc[16] = {4'd0, events_dec[`HF_EVD_UC_FILL]};
  assign event_inc[17] = {4'd0, events_dec[`HF_EVD_UC_INVAL]};
  assign event_inc[18] = {{(INC_W - `HF_UC_CNT_W) {1'b0}}, uc_delivered};
  assign event_inc[19] = {1'b0, dec_delivered};
  assign event_inc[20] = {{(INC_W - 1) {1'b0}}, events_fetch[`HF_EVF_PF_ISSUE]};
  assign event_inc[21] = {{(INC_W - 1) {1'b0}}, events_fetch[`HF_EVF_PF_USED]};
  assign event_inc[22] = {{(INC_W - 1) {1'b0}}, events_fetch[`HF_EVF_PF_EVICT]} +
      {{(INC_W - 1) {1'b0}}, events_fetch[`HF_EVF_PF_DROP]};
  assign event_inc[23] = {{(INC_W - 1) {1'b0}}, events_fetch[`HF_EVF_MISS_STALL]};

  generate
    if (`HF_LB_UOPS > 0) begin : g_lb_counters
      assign event_inc[24] = {{(INC_W - 1) {1'b0}}, events_dec[`HF_EVD_LB_END_MISMATCH]};
      assign event_inc[25] = {{(INC_W - 1) {1'b0}}, events_dec[`HF_EVD_LB_END_REDIRECT]};
      assign event_inc[26] = {{(INC_W - 1) {1'b0}}, events_dec[`HF_EVD_LB_END_FLUSH]};
      assign event_inc[27] = {{(INC_W - 1) {1'b0}}, events_dec[`HF_EVD_LB_END_DISCARD]};
    end
  endgenerate

  // Events are registered here and counted in the next cycle, so no path from another unit
  // reaches a counter adder. An event in the cycle of a clear command is dropped with it, as
  // the clear wins over an event of its own cycle.
  reg [INC_W-1:0] count_inc_reg[0:COUNTERS-1];

  always @(posedge clk) begin
    for (n = 0; n < COUNTERS; n = n + 1) begin
      if (!rst_n || counters_clear) begin
        count_inc_reg[n] <= {INC_W{1'b0}};
      end else begin
        count_inc_reg[n] <= event_inc[n];
      end
    end
  end

  always @(*) begin
    for (n = 0; n < COUNTERS; n = n + 1) begin
      count_next[n] = count_reg[n] + {{(COUNT_W - INC_W) {1'b0}}, count_inc_reg[n]};
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < COUNTERS; n = n + 1) begin
      if (!rst_n || counters_clear) begin
        count_reg[n] <= {COUNT_W{1'b0}};
      end else if (count_inc_reg[n] != {INC_W{1'b0}}) begin
        count_reg[n] <= count_next[n];
      end
    end
  end

  // fence sequencing
  wire fence_accept = fence_state_reg[FENCE_IDLE] & s_fence_valid;
  wire redirect_seen = be_rd_valid | fence_redirect_reg;

  always @(*) begin
    fence_state_next = fence_state_reg;
    fence_hold_next  = fence_hold_reg;
    case (1'b1)
      fence_state_reg[FENCE_HOLD]: begin
        fence_state_next = 4'b0100;
        fence_hold_next  = 1'b1;
      end
      fence_state_reg[FENCE_INVAL]: begin
        fence_state_next = 4'b1000;
        fence_hold_next  = 1'b1;
      end
      // a redirect seen during the sequence releases the hold only once the fence is done
      fence_state_reg[FENCE_DONE]: begin
        fence_state_next = FENCE_IDLE_ONEHOT;
        fence_hold_next  = ~redirect_seen;
      end
      default: begin
        if (fence_accept) begin
          fence_state_next = 4'b0010;
          fence_hold_next  = 1'b1;
        end else begin
          fence_state_next = FENCE_IDLE_ONEHOT;
          fence_hold_next  = fence_hold_reg & ~be_rd_valid;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_state_reg <= FENCE_IDLE_ONEHOT;
      fence_hold_reg <= 1'b0;
      fence_redirect_reg <= 1'b0;
    end else begin
      fence_state_reg <= fence_state_next;
      fence_hold_reg <= fence_hold_next;
      fence_redirect_reg <= fence_busy & ~fence_state_reg[FENCE_DONE] & redirect_seen;
    end
  end

  // request fields held for the invalidate cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      fence_kind_reg <= `HF_FENCE_I;
      fence_addr_valid_reg <= 1'b0;
      fence_asid_valid_reg <= 1'b0;
    end else if (fence_accept) begin
      fence_kind_reg <= s_fence_kind;
      fence_addr_valid_reg <= s_fence_addr_valid;
      fence_asid_valid_reg <= s_fence_asid_valid;
    end
  end

  always @(posedge clk) begin
    if (fence_accept) begin
      fence_addr_reg <= s_fence_addr;
      fence_asid_reg <= s_fence_asid;
    end
  end

  wire fence_inval = fence_state_reg[FENCE_INVAL];

  assign fence_hold = fence_hold_reg;
  assign ic_inv_all = fence_inval & (fence_kind_reg == `HF_FENCE_I);
  assign ic_nofill_all = fence_inval & (fence_kind_reg == `HF_FENCE_I);
  assign uc_inv_all = fence_inval;
  assign tlb_flush_valid = fence_inval & (fence_kind_reg == `HF_FENCE_VMA);
  assign tlb_flush_addr_valid = fence_addr_valid_reg;
  assign tlb_flush_addr = fence_addr_reg;
  assign tlb_flush_asid_valid = fence_asid_valid_reg;
  assign tlb_flush_asid = fence_asid_reg;
  assign s_fence_ready = rst_n & fence_state_reg[FENCE_DONE];

endmodule
