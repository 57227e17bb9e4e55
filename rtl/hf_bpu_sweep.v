`include "hf_defs.vh"

module hf_bpu_sweep (
    input wire clk,
    input wire rst_n,
    input wire [`HF_VA_W-1:0] reset_pc,
    input wire reset_bad,
    input wire reset_ovf,
    input wire pred_flush_cmd,
    input wire context_switch,
    input wire ctx_flush_en,
    input wire be_take,
    input wire be_flush,
    input wire be_restart,
    input wire be_keep,
    input wire [`HF_FTQ_PTR_W-1:0] be_rd_ptr,
    input wire [`HF_VA_W-1:0] be_target,
    input wire be_target_bad,
    input wire be_target_ovf,
    input wire cm_valid,
    input wire [`HF_FTQ_PTR_W-1:0] cm_ptr,
    output wire sweeping,
    output wire clearing,
    output wire sweep_done,
    output wire [9:0] sweep_idx,
    output wire f0_run,
    output wire [`HF_VA_W-1:0] start_pc,
    output wire start_bad,
    output wire start_ovf,
    output wire flush_busy
);

  localparam VA_W = `HF_VA_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam SWEEP_W = 10;

  // system states
  localparam [2:0] SYS_SWEEP = 3'd0;
  localparam [2:0] SYS_RUN = 3'd1;
  localparam [2:0] SYS_WAIT_RD = 3'd2;
  localparam [2:0] SYS_WAIT_CM = 3'd3;
  localparam [2:0] SYS_CLEAR = 3'd4;

  reg [2:0] sys_state_reg;
  reg [2:0] sys_state_next;
  reg [SWEEP_W-1:0] sweep_cnt_reg;
  reg flush_busy_reg;
  reg flush_pending_reg;
  reg [PTR_W-1:0] flush_ptr_reg;
  reg [VA_W-1:0] start_pc_reg;
  reg start_bad_reg;
  reg start_ovf_reg;

  assign sweeping = sys_state_reg == SYS_SWEEP;
  assign clearing = sys_state_reg == SYS_CLEAR;
  assign sweep_done = sweeping && &sweep_cnt_reg;
  assign f0_run = sys_state_reg == SYS_RUN || sys_state_reg == SYS_WAIT_RD;
  wire flush_needs_commit = be_keep && !(cm_valid && cm_ptr == be_rd_ptr);

  // The request is seen in the access phase of the CMD write or the cycle of the pulse, so a
  // flush redirect of that cycle already takes it.
  wire flush_request = pred_flush_cmd || (context_switch && ctx_flush_en);
  wire flush_armed = sys_state_reg == SYS_WAIT_RD ||
      (sys_state_reg == SYS_RUN && (flush_request || flush_pending_reg));

  // a restart while the front end is held only replaces the start address
  wire save_start = be_take && ((be_restart && !f0_run) || sys_state_reg == SYS_WAIT_CM ||
      (flush_armed && be_flush));

  always @* begin
    sys_state_next = sys_state_reg;
    case (sys_state_reg)
      SYS_SWEEP: begin
        if (sweep_done) begin
          sys_state_next = SYS_RUN;
        end
      end
      SYS_RUN, SYS_WAIT_RD: begin
        if (flush_armed && be_take && be_flush) begin
          sys_state_next = flush_needs_commit ? SYS_WAIT_CM : SYS_CLEAR;
        end else if (flush_armed) begin
          sys_state_next = SYS_WAIT_RD;
        end
      end
      SYS_WAIT_CM: begin
        if (be_take) begin
          sys_state_next = (!be_restart && flush_needs_commit) ? SYS_WAIT_CM : SYS_CLEAR;
        end else if (cm_valid && cm_ptr == flush_ptr_reg) begin
          sys_state_next = SYS_CLEAR;
        end
      end
      default: begin
        sys_state_next = SYS_SWEEP;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sys_state_reg <= SYS_SWEEP;
      sweep_cnt_reg <= {SWEEP_W{1'b0}};
      flush_busy_reg <= 1'b0;
      flush_pending_reg <= 1'b0;
      start_pc_reg <= reset_pc;
      start_bad_reg <= reset_bad;
      start_ovf_reg <= reset_ovf;
    end else begin
      sys_state_reg <= sys_state_next;
      sweep_cnt_reg <= sweeping ? sweep_cnt_reg + 1'b1 : {SWEEP_W{1'b0}};
      if (sys_state_reg == SYS_RUN && flush_armed) begin
        flush_busy_reg <= 1'b1;
        flush_pending_reg <= 1'b0;
      end else begin
        if (sweep_done) begin
          flush_busy_reg <= 1'b0;
        end
        // A request during a flush joins it, except in the last sweep cycle, where it would
        // find the flush already finished.
        if (flush_request && (!flush_busy_reg || sweep_done)) begin
          flush_pending_reg <= 1'b1;
        end
      end
      if (save_start) begin
        start_pc_reg  <= be_target;
        start_bad_reg <= be_target_bad;
        start_ovf_reg <= be_target_ovf;
      end
    end
  end

  always @(posedge clk) begin
    if (be_take) begin
      flush_ptr_reg <= be_rd_ptr;
    end
  end

  assign sweep_idx  = sweep_cnt_reg;
  assign start_pc   = start_pc_reg;
  assign start_bad  = start_bad_reg;
  assign start_ovf  = start_ovf_reg;
  assign flush_busy = flush_busy_reg;

endmodule
