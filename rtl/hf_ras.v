`include "hf_defs.vh"

module hf_ras (
    input wire clk,
    input wire rst_n,
    output wire [`HF_VA_W-1:0] top_addr,
    output wire top_live,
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
  localparam COUNT_W = POS_W + 1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH;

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
  reg [COUNT_W-1:0] ckpt_count_reg[0:NODES-1];
  reg [COUNT_W-1:0] spec_count_reg;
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

  // youngest of a set of nodes, each bit against an OR of the bits above it
  function [NODES-1:0] highest_one;
    input [NODES-1:0] bits;
    integer k;
    begin
      highest_one = {NODES{1'b0}};
      for (k = 0; k < NODES; k = k + 1) begin
        highest_one[k] = bits[k] && !(|(bits >> (k + 1)));
      end
    end
  endfunction

  // live entries after a push or pop, saturating at both ends
  function [COUNT_W-1:0] count_step;
    input [COUNT_W-1:0] count;
    input push;
    input pop;
    begin
      if (push) begin
        count_step = (count == FULL_COUNT) ? count : count + 1'b1;
      end else if (pop) begin
        count_step = (count == {COUNT_W{1'b0}}) ? count : count - 1'b1;
      end else begin
        count_step = count;
      end
    end
  endfunction

  // Top of stack at a position: the youngest live node written there, taking nodes at or
  // before the new head first, else the committed entry.
  function [VA_W-1:0] search_top;
    input [POS_W-1:0] pos;
    input [NODES-1:0] live;
    input [NODES-1:0] recent;
    reg [NODES-1:0] match;
    reg [NODES-1:0] youngest;
    integer k;
    begin
      for (k = 0; k < NODES; k = k + 1) begin
        match[k] = live[k] && (node_pos_reg[k] == pos);
      end
      youngest = highest_one((|(match & recent)) ? (match & recent) : match);
      if (|match) begin
        search_top = {VA_W{1'b0}};
        for (k = 0; k < NODES; k = k + 1) begin
          search_top = search_top | ({VA_W{youngest[k]}} & node_addr_reg[k]);
        end
      end else begin
        search_top = stack_reg[pos];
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
  wire [COUNT_W-1:0] count_from = rep_valid ? ckpt_count_reg[rep_index] : spec_count_reg;
  wire [COUNT_W-1:0] spec_count_next = count_step(count_from, spec_push, spec_pop);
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
  wire [NODES-1:0] upto_op = upto_mask(op_index);
  wire [NODES-1:0] live_step = node_valid_reg & ~op_onehot;
  wire [POS_W-1:0] pos_below = spec_pos_reg - 1'b1;

  // The F2 op bits arrive late, so the top for each of its outcomes is searched from
  // registers and the op only selects among them.
  wire [VA_W-1:0] top_same = search_top(spec_pos_reg, live_step, upto_op);
  wire [VA_W-1:0] top_pop = search_top(pos_below, live_step, upto_op);
  wire [VA_W-1:0] top_op = op_push ? op_push_addr : op_pop ? top_pop : top_same;

  // A repair restores the position and live nodes, and the top is searched from them in the
  // next cycle, so the search never starts at the checkpoint read. No block reaches F2 in
  // that cycle, because the arrival cycle of a redirect issues none.
  reg search_reg;
  wire [VA_W-1:0] top_search = search_top(spec_pos_reg, node_valid_reg, upto_head);
  wire spec_load = op_valid || rep_valid;
  wire top_load = op_fire || search_reg;
  wire [VA_W-1:0] top_next = op_fire ? top_op : top_search;

  // speculative state
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      node_valid_reg <= {NODES{1'b0}};
      spec_pos_reg <= {POS_W{1'b0}};
      spec_count_reg <= {COUNT_W{1'b0}};
      head_reg <= {IDX_W{1'b0}};
    end else if (spec_load) begin
      node_valid_reg <= live_nodes;
      spec_pos_reg <= spec_pos_next;
      spec_count_reg <= spec_count_next;
      head_reg <= head_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      search_reg <= 1'b0;
      top_reg <= {VA_W{1'b0}};
    end else begin
      search_reg <= rep_valid;
      if (top_load) begin
        top_reg <= top_next;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NODES; i = i + 1) begin
        ckpt_pos_reg[i] <= {POS_W{1'b0}};
        ckpt_count_reg[i] <= {COUNT_W{1'b0}};
      end
    end else if (op_fire) begin
      ckpt_pos_reg[op_index] <= spec_pos_reg;
      ckpt_count_reg[op_index] <= spec_count_reg;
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
  assign top_live = |spec_count_reg;

endmodule
