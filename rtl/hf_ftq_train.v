`include "hf_defs.vh"

module hf_ftq_train (
    input wire clk,
    input wire rst_n,
    input wire pred_flush,
    input wire [`HF_FTQ_PTR_W-1:0] train_reg,
    input wire [`HF_FTQ_PTR_W-1:0] view_next,
    input wire [`HF_FTQ_PTR_W-1:0] commit_reg,
    input wire [`HF_FTQ_PTR_W-1:0] commit_inc,
    input wire commit_fire,
    input wire [`HF_FTQ_DEPTH-1:0] entry_write,
    input wire [`HF_VA_W-1:0] row_start_pc,
    input wire [`HF_OFF_W-1:0] row_end,
    input wire row_taken,
    input wire [`HF_VA_W-1:0] row_target,
    input wire [`HF_CFI_W-1:0] row_cfi,
    input wire row_mispred,
    input wire [`HF_BTB_SLOTS-1:0] row_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] row_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] row_slot_cfi,
    input wire [`HF_BTB_SLOTS-1:0] row_pd_valid,
    input wire row_pd_straddle,
    input wire row_way_valid,
    input wire [1:0] row_way,
    input wire f2_valid,
    input wire [`HF_FTQ_IDX_W-1:0] f2_index,
    input wire [`HF_BPU_META_W-1:0] f2_meta,
    input wire pw_valid,
    input wire [`HF_FTQ_IDX_W-1:0] pw_index,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] pw_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] pw_slot_cfi,
    input wire [`HF_BTB_SLOTS-1:0] pw_slot_rvc,
    input wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] pw_slot_target,
    input wire sw_valid,
    input wire [`HF_FTQ_IDX_W-1:0] sw_index,
    input wire [`HF_CFI_W-1:0] sw_cfi,
    input wire [`HF_VA_W-1:0] sw_target,
    output wire view_ready,
    output wire [`HF_VA_W-1:0] tr_start_pc,
    output wire [`HF_OFF_W-1:0] tr_end,
    output wire tr_taken,
    output wire [`HF_VA_W-1:0] tr_target,
    output wire [`HF_CFI_W-1:0] tr_cfi,
    output wire tr_mispred,
    output wire [`HF_BTB_SLOTS-1:0] tr_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_slot_cfi,
    output wire [`HF_BTB_SLOTS-1:0] tr_pd_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] tr_pd_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] tr_pd_cfi,
    output wire [`HF_BTB_SLOTS-1:0] tr_pd_rvc,
    output wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] tr_pd_target,
    output wire tr_way_valid,
    output wire [1:0] tr_way,
    output wire [`HF_BPU_META_W-1:0] tr_meta
);

  localparam DEPTH = `HF_FTQ_DEPTH;
  localparam IDX_W = `HF_FTQ_IDX_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam META_W = `HF_BPU_META_W;

  localparam PD_OFF = 0;
  localparam PD_CFI = PD_OFF + SLOTS * OFF_W;
  localparam PD_RVC = PD_CFI + SLOTS * CFI_W;
  localparam PD_TARGET = PD_RVC + SLOTS;
  localparam PD_W = PD_TARGET + SLOTS * VA_W;

  // The straddle transfers (2,448 bits) are kept in flops and written in the port cycle. A
  // macro here would be written straight from a flop of the delivery stage, whose
  // clock-to-output is shorter than the macro's hold time.
  reg [CFI_W-1:0] sd_cfi_reg[0:DEPTH-1];
  reg [VA_W-1:0] sd_target_reg[0:DEPTH-1];
  integer i;

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (sw_valid && sw_index == i[IDX_W-1:0]) begin
        sd_cfi_reg[i] <= sw_cfi;
        sd_target_reg[i] <= sw_cfi <= `HF_CFI_CALL ? sw_target : {VA_W{1'b0}};
      end
    end
  end

  // The view of the entry at the train pointer is loaded one cycle ahead with the metadata.
  // Any write to its row in the load cycle or later marks it stale, and the row is read
  // again. This also drops the undefined macro read of a row written in the same cycle.
  reg loaded_reg;
  reg [PTR_W-1:0] view_ptr_reg;
  wire [IDX_W-1:0] view_index = view_ptr_reg[IDX_W-1:0];
  wire [IDX_W-1:0] next_index = view_next[IDX_W-1:0];

  // the commit port arrives late, so the compare with the next commit pointer is split
  wire next_at_commit = (view_next == commit_reg);
  wire next_at_commit_inc = (view_next == commit_inc);
  wire next_pending = commit_fire ? !next_at_commit_inc : !next_at_commit;

  wire view_hit = entry_write[view_index];
  wire load_hit = entry_write[next_index];
  wire hold = loaded_reg && !view_hit && (view_ptr_reg == view_next);
  wire load = !pred_flush && next_pending && !hold;

  always @(posedge clk) begin
    if (!rst_n || pred_flush) begin
      loaded_reg   <= 1'b0;
      view_ptr_reg <= {PTR_W{1'b0}};
    end else if (load) begin
      loaded_reg   <= !load_hit;
      view_ptr_reg <= view_next;
    end else if (view_hit) begin
      loaded_reg <= 1'b0;
    end
  end

  assign view_ready = loaded_reg && (view_ptr_reg == train_reg);

  // entry fields
  reg [VA_W-1:0] start_pc_reg;
  reg [OFF_W-1:0] end_reg;
  reg taken_reg;
  reg [VA_W-1:0] target_reg;
  reg [CFI_W-1:0] cfi_reg;
  reg mispred_reg;
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS*OFF_W-1:0] slot_off_reg;
  reg [SLOTS*CFI_W-1:0] slot_cfi_reg;
  reg [SLOTS-1:0] pd_valid_reg;
  reg pd_straddle_reg;
  reg [CFI_W-1:0] sd_cfi_view_reg;
  reg [VA_W-1:0] sd_target_view_reg;
  reg way_valid_reg;
  reg [1:0] way_reg;

  always @(posedge clk) begin
    if (load) begin
      start_pc_reg <= row_start_pc;
      end_reg <= row_end;
      taken_reg <= row_taken;
      target_reg <= row_target;
      cfi_reg <= row_cfi;
      mispred_reg <= row_mispred;
      slot_valid_reg <= row_slot_valid;
      slot_off_reg <= row_slot_off;
      slot_cfi_reg <= row_slot_cfi;
      pd_valid_reg <= row_pd_valid;
      pd_straddle_reg <= row_pd_straddle;
      sd_cfi_view_reg <= sd_cfi_reg[next_index];
      sd_target_view_reg <= sd_target_reg[next_index];
      way_valid_reg <= row_way_valid;
      way_reg <= row_way;
    end
  end

  // predecoded transfers, each macro read only for an entry whose transfers it holds
  wire [PD_W-1:0] pd_row;
  wire pd_re = load && |row_pd_valid && !row_pd_straddle;

  hf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (META_W),
      .ADDR_W(IDX_W)
  ) u_meta (
      .clk(clk),
      .re(load),
      .raddr(next_index),
      .rdata(tr_meta),
      .we(f2_valid),
      .waddr(f2_index),
      .wdata(f2_meta)
  );

  hf_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (PD_W),
      .ADDR_W(IDX_W)
  ) u_pd (
      .clk(clk),
      .re(pd_re),
      .raddr(next_index),
      .rdata(pd_row),
      .we(pw_valid),
      .waddr(pw_index),
      .wdata({pw_slot_target, pw_slot_rvc, pw_slot_cfi, pw_slot_off})
  );

  // training view
  assign tr_start_pc = start_pc_reg;
  assign tr_end = end_reg;
  assign tr_taken = taken_reg;
  assign tr_target = target_reg;
  assign tr_cfi = cfi_reg;
  assign tr_mispred = mispred_reg;
  assign tr_slot_valid = slot_valid_reg;
  assign tr_slot_off = slot_off_reg;
  assign tr_slot_cfi = slot_cfi_reg;
  assign tr_pd_valid = pd_valid_reg;
  assign tr_pd_off = pd_straddle_reg ? {SLOTS * OFF_W{1'b0}} : pd_row[PD_OFF+:SLOTS*OFF_W];
  assign tr_pd_cfi = pd_straddle_reg ? {{(SLOTS - 1) * CFI_W{1'b0}}, sd_cfi_view_reg} :
      pd_row[PD_CFI+:SLOTS*CFI_W];
  assign tr_pd_rvc = pd_straddle_reg ? {{(SLOTS - 1) {1'b0}}, 1'b1} : pd_row[PD_RVC+:SLOTS];
  assign tr_pd_target = pd_straddle_reg ? {pd_row[PD_TARGET+VA_W+:VA_W], sd_target_view_reg} :
      pd_row[PD_TARGET+:SLOTS*VA_W];
  assign tr_way_valid = way_valid_reg;
  assign tr_way = way_reg;

endmodule
