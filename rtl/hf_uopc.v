`include "hf_defs.vh"

module hf_uopc (
    input wire clk,
    input wire rst_n,
    input wire pd_valid,
    output wire pd_ready,
    input wire [`HF_FTQ_PTR_W-1:0] pd_ptr,
    input wire [`HF_VA_W-1:0] pd_pc,
    input wire [`HF_PARCELS-1:0] pd_start,
    input wire [`HF_PARCELS*`HF_INSN_W-1:0] pd_insn,
    input wire [`HF_PARCELS-1:0] pd_fault,
    input wire [`HF_PARCELS*`HF_XC_W-1:0] pd_cause,
    input wire [`HF_PARCELS-1:0] pd_tval_next,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fence_hold,
    input wire uc_inv_all,
    output wire [`HF_FTQ_PTR_W-1:0] de_ptr,
    input wire de_final,
    input wire [`HF_OFF_W-1:0] de_end,
    input wire de_taken,
    input wire [`HF_VA_W-1:0] de_target,
    input wire [`HF_CFI_W-1:0] de_cfi,
    output wire [`HF_DEC_W-1:0] m_uop_valid,
    input wire m_uop_ready,
    output wire [`HF_DEC_W*`HF_UOP_W-1:0] m_uop_data,
    output wire [`HF_EV_W-1:0] events
);

  localparam LANES = `HF_DEC_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam INSN_W = `HF_INSN_W;
  localparam XC_W = `HF_XC_W;
  localparam UOP_W = `HF_UOP_W;
  localparam QUEUE_DEPTH = 32;

  // the micro-op cache is not built yet, so its invalidate, the exit target and kind go unused
  wire unused_inputs = uc_inv_all ^ (^de_target) ^ (^de_cfi);

  assign events = {`HF_EV_W{1'b0}};

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // D0: instruction buffer and alignment
  wire issue_allow;
  wire [LANES-1:0] align_valid;
  wire [LANES*INSN_W-1:0] align_insn;
  wire [LANES*VA_W-1:0] align_pc;
  wire [LANES*PTR_W-1:0] align_ptr;
  wire [LANES-1:0] align_fault;
  wire [LANES*XC_W-1:0] align_cause;
  wire [LANES-1:0] align_tval_next;
  wire [LANES-1:0] align_pred_taken;

  hf_uopc_ibuf u_ibuf (
      .clk(clk),
      .rst_n(rst_n),
      .pd_valid(pd_valid),
      .pd_ready(pd_ready),
      .pd_ptr(pd_ptr),
      .pd_pc(pd_pc),
      .pd_start(pd_start),
      .pd_insn(pd_insn),
      .pd_fault(pd_fault),
      .pd_cause(pd_cause),
      .pd_tval_next(pd_tval_next),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .fence_hold(fence_hold),
      .de_ptr(de_ptr),
      .de_final(de_final),
      .de_end(de_end),
      .de_taken(de_taken),
      .issue_allow(issue_allow),
      .lane_valid(align_valid),
      .lane_insn(align_insn),
      .lane_pc(align_pc),
      .lane_ptr(align_ptr),
      .lane_fault(align_fault),
      .lane_cause(align_cause),
      .lane_tval_next(align_tval_next),
      .lane_pred_taken(align_pred_taken)
  );

  // D1 stage registers
  reg [LANES-1:0] d1_valid_reg;
  reg [LANES*INSN_W-1:0] d1_insn_reg;
  reg [LANES*VA_W-1:0] d1_pc_reg;
  reg [LANES*PTR_W-1:0] d1_ptr_reg;
  reg [LANES-1:0] d1_fault_reg;
  reg [LANES*XC_W-1:0] d1_cause_reg;
  reg [LANES-1:0] d1_tval_next_reg;
  reg [LANES-1:0] d1_pred_taken_reg;

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      d1_valid_reg <= {LANES{1'b0}};
    end else begin
      d1_valid_reg <= align_valid;
    end
  end

  always @(posedge clk) begin
    if (|align_valid) begin
      d1_insn_reg <= align_insn;
      d1_pc_reg <= align_pc;
      d1_ptr_reg <= align_ptr;
      d1_fault_reg <= align_fault;
      d1_cause_reg <= align_cause;
      d1_tval_next_reg <= align_tval_next;
      d1_pred_taken_reg <= align_pred_taken;
    end
  end

  // D1: decoders
  wire [LANES*UOP_W-1:0] d1_uop;
  reg [LANES-1:0] d1_live;
  reg [3:0] d1_count;
  integer k;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_decode
      hf_uopc_decode u_decode (
          .insn(d1_insn_reg[INSN_W*lane+:INSN_W]),
          .pc(d1_pc_reg[VA_W*lane+:VA_W]),
          .ftq_ptr(d1_ptr_reg[PTR_W*lane+:PTR_W]),
          .pred_taken(d1_pred_taken_reg[lane]),
          .fetch_fault(d1_fault_reg[lane]),
          .fetch_cause(d1_cause_reg[XC_W*lane+:XC_W]),
          .fetch_tval_next(d1_tval_next_reg[lane]),
          .uop(d1_uop[UOP_W*lane+:UOP_W])
      );
    end
  endgenerate

  always @* begin
    d1_count = 4'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      d1_live[k] = d1_valid_reg[k] && !fence_hold &&
          !dropped(d1_ptr_reg[PTR_W*k+:PTR_W]);
      d1_count = d1_count + {3'd0, d1_valid_reg[k]};
    end
  end

  // Q: micro-op queue to rename
  wire [5:0] queue_count;

  hf_uopc_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(d1_live),
      .in_uop(d1_uop),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .fence_hold(fence_hold),
      .count(queue_count),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(m_uop_ready),
      .m_uop_data(m_uop_data)
  );

  // issue only when the queue can take a full group behind the one in D1
  assign issue_allow = {1'b0, queue_count} + {3'd0, d1_count} <= QUEUE_DEPTH - LANES;

endmodule
