`include "hf_defs.vh"

module hf_ras (
    input wire clk,
    input wire rst_n,
    output wire [`HF_VA_W-1:0] top_addr,
    input wire op_valid,
    // nodes are indexed by entry, the wrap bit is not needed
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] op_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire op_push,
    input wire op_pop,
    input wire [`HF_VA_W-1:0] op_push_addr,
    input wire rep_valid,
    input wire rep_clear,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_FTQ_PTR_W-1:0] rep_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire rep_push,
    input wire rep_pop,
    input wire [`HF_VA_W-1:0] rep_push_addr,
    input wire cm_valid,
    input wire cm_clear,
    input wire cm_push,
    input wire cm_pop,
    input wire [`HF_VA_W-1:0] cm_push_addr
);

  localparam VA_W = `HF_VA_W;
  localparam DEPTH = `HF_RAS_DEPTH;
  localparam POS_W = `HF_RAS_PTR_W;
  localparam NODES = `HF_RAS_SPEC;
  localparam IDX_W = `HF_FTQ_IDX_W;

  integer i;

  // committed stack
  reg [VA_W-1:0] stack_reg[0:DEPTH-1];
  reg [POS_W-1:0] commit_pos_reg;

  // speculative overlay, one node per ftq entry
  reg [VA_W-1:0] node_addr_reg[0:NODES-1];
  reg [POS_W-1:0] node_pos_reg[0:NODES-1];
  reg [NODES-1:0] node_valid_reg;
  reg [POS_W-1:0] ckpt_pos_reg[0:NODES-1];
  reg [POS_W-1:0] spec_pos_reg;
  reg [IDX_W-1:0] head_reg;
  reg [VA_W-1:0] top_reg;

  // entries at or before an index in allocation order
  function [NODES-1:0] upto_mask;
    input [IDX_W-1:0] index;
    integer k;
    begin
      upto_mask = {NODES{1'b0}};
      for (k = 0; k < NODES; k = k + 1) begin
        upto_mask[k] = (k <= index);
      end
    end
  endfunction

  function [NODES-1:0] highest_one;
    input [NODES-1:0] bits;
    integer k;
    reg found;
    begin
      highest_one = {NODES{1'b0}};
      found = 1'b0;
      for (k = NODES - 1; k >= 0; k = k - 1) begin
        if (bits[k] && !found) begin
          highest_one[k] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  wire [IDX_W-1:0] rep_index = rep_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] op_index = op_ptr[IDX_W-1:0];
  wire [NODES-1:0] rep_onehot = {{(NODES - 1) {1'b0}}, 1'b1} << rep_index;
  wire [NODES-1:0] op_onehot = {{(NODES - 1) {1'b0}}, 1'b1} << op_index;
  wire clear = rep_clear | cm_clear;

  // nodes younger than the repaired block, up to the youngest op
  wire [NODES-1:0] upto_rep = upto_mask(rep_index);
  wire [NODES-1:0] upto_head = upto_mask(head_reg);
  wire [NODES-1:0] younger_than_rep = (rep_index <= head_reg) ? (upto_head & ~upto_rep) :
      (upto_head | ~upto_rep);

  // speculative step: a repair takes precedence, the f2 op is then for a discarded block
  wire [POS_W-1:0] rep_base = ckpt_pos_reg[rep_index];
  wire op_fire = op_valid & ~rep_valid;
  wire spec_push = rep_valid ? rep_push : op_fire & op_push;
  wire spec_pop = rep_valid ? rep_pop : op_fire & op_pop;
  wire [POS_W-1:0] spec_from = rep_valid ? rep_base : spec_pos_reg;
  wire [VA_W-1:0] spec_push_addr = rep_valid ? rep_push_addr : op_push_addr;
  wire [IDX_W-1:0] spec_index = rep_valid ? rep_index : op_index;
  wire [POS_W-1:0] spec_pos_next = spec_push ? spec_from + 1'b1 :
      spec_pop ? spec_from - 1'b1 : spec_from;
  wire [IDX_W-1:0] head_next = rep_valid ? rep_index : op_fire ? op_index : head_reg;

  reg [NODES-1:0] live_nodes;
  always @(*) begin
    live_nodes = node_valid_reg;
    if (rep_valid) begin
      live_nodes = node_valid_reg & ~younger_than_rep & ~rep_onehot;
    end else if (op_fire) begin
      live_nodes = node_valid_reg & ~op_onehot;
    end
    if (spec_push) begin
      live_nodes = live_nodes | (rep_valid ? rep_onehot : op_onehot);
    end
  end

  // Committed nodes stay live until their entry is reused. Entries are reused in allocation
  // order, so any later write to the same position belongs to a younger live node.
  wire [NODES-1:0] upto_head_next = upto_mask(head_next);

  // top after this cycle, the youngest live write to the new position or the committed entry
  reg  [NODES-1:0] pos_match;
  always @(*) begin
    for (i = 0; i < NODES; i = i + 1) begin
      pos_match[i] = live_nodes[i] && (node_pos_reg[i] == spec_pos_next);
    end
  end

  wire [NODES-1:0] match_recent = pos_match & upto_head_next;
  wire [NODES-1:0] match_youngest = highest_one((|match_recent) ? match_recent : pos_match);

  reg  [ VA_W-1:0] match_addr;
  always @(*) begin
    match_addr = {VA_W{1'b0}};
    for (i = 0; i < NODES; i = i + 1) begin
      match_addr = match_addr | ({VA_W{match_youngest[i]}} & node_addr_reg[i]);
    end
  end

  wire [VA_W-1:0] top_next = clear ? {VA_W{1'b0}} : spec_push ? spec_push_addr :
      (|pos_match) ? match_addr : stack_reg[spec_pos_next];

  // speculative state
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      node_valid_reg <= {NODES{1'b0}};
      spec_pos_reg <= {POS_W{1'b0}};
      head_reg <= {IDX_W{1'b0}};
      top_reg <= {VA_W{1'b0}};
    end else begin
      node_valid_reg <= live_nodes;
      spec_pos_reg <= spec_pos_next;
      head_reg <= head_next;
      top_reg <= top_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NODES; i = i + 1) begin
        ckpt_pos_reg[i] <= {POS_W{1'b0}};
      end
    end else if (op_fire) begin
      ckpt_pos_reg[op_index] <= spec_pos_reg;
    end
  end

  always @(posedge clk) begin
    if (spec_push) begin
      node_addr_reg[spec_index] <= spec_push_addr;
      node_pos_reg[spec_index]  <= spec_pos_next;
    end
  end

  // committed stack
  wire [POS_W-1:0] commit_push_pos = commit_pos_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      commit_pos_reg <= {POS_W{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        stack_reg[i] <= {VA_W{1'b0}};
      end
    end else if (cm_valid) begin
      if (cm_push) begin
        commit_pos_reg <= commit_push_pos;
        stack_reg[commit_push_pos] <= cm_push_addr;
      end else if (cm_pop) begin
        commit_pos_reg <= commit_pos_reg - 1'b1;
      end
    end
  end

  assign top_addr = top_reg;

endmodule
