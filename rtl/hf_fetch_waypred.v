`include "hf_defs.vh"

module hf_fetch_waypred (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire new_alloc,
    input wire [`HF_FTQ_PTR_W-1:0] fq_ptr,
    input wire [`HF_VA_W-1:0] fq_start_pc,
    input wire fq_taken,
    input wire fq_way_valid,
    input wire [1:0] fq_way,
    output wire new_way_valid,
    output wire [1:0] new_way,
    output wire new_way_inherit,
    output wire new_protect,
    input wire resolve,
    input wire [`HF_FTQ_PTR_W-1:0] resolve_ptr,
    input wire deliver,
    input wire hw_valid,
    input wire uc_pop,
    input wire if2_fault,
    input wire [`HF_VA_W-1:0] if2_va,
    input wire if2_taken,
    input wire [1:0] hit_way
);

  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam WIN_MSB = VA_W - `HF_WIN_OFF_W - 1;
  localparam SETS = `HF_IC_SETS;
  localparam SET_W = `HF_IC_SET_W;
  localparam NL_LINES = SETS * `HF_IC_WAYS;
  localparam NL_W = SET_W + 2;
  localparam SET_MSB = SET_W + 5;

  // redirect kill by ftq age
  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // last allocated block
  reg last_valid_reg;
  reg [PTR_W-1:0] last_ptr_reg;
  reg last_all_reg;
  reg last_first_reg;
  reg [WIN_MSB:0] last_win_reg;
  reg last_taken_reg;
  reg [SET_W-1:0] last_set_reg;
  reg last_way_valid_reg;
  reg [1:0] last_way_reg;

  // last delivered block
  reg del_valid_reg;
  reg [WIN_MSB:0] del_next_win_reg;
  reg del_taken_reg;
  reg [SET_W-1:0] del_set_reg;
  reg [1:0] del_way_reg;

  // next-line and per-set way tables
  reg [NL_LINES-1:0] nl_valid_reg;
  reg [1:0] nl_way_reg[0:NL_LINES-1];
  reg [SETS-1:0] set_valid_reg;
  reg [1:0] set_way_reg[0:SETS-1];

  // table write, registered and forwarded to the reads of the next cycle
  reg set_write_reg;
  reg [SET_W-1:0] set_write_index_reg;
  reg nl_write_reg;
  reg [NL_W-1:0] nl_write_index_reg;
  reg [1:0] write_way_reg;

  // a redirect whose first block is not yet allocated
  reg redirect_reg;
  reg redirect_all_reg;
  reg redirect_backend_reg;
  reg [PTR_W-1:0] redirect_ptr_reg;

  // predicted way of a new block
  wire [WIN_MSB:0] new_win = fq_start_pc[VA_W-1:`HF_WIN_OFF_W];
  wire [WIN_MSB:0] last_next_win = last_win_reg + 1'b1;
  wire seq_block = last_valid_reg && !last_taken_reg && new_win == last_next_win;
  wire same_line = |fq_start_pc[5:`HF_WIN_OFF_W];
  // a block behind a not-taken block that ends inside its window starts in the same line
  wire same_window = last_valid_reg && !last_taken_reg && new_win == last_win_reg;
  wire [NL_W-1:0] nl_index = {last_set_reg, last_way_reg};
  wire nl_pending = nl_write_reg && nl_write_index_reg == nl_index;
  wire nl_hit = nl_pending || nl_valid_reg[nl_index];
  wire [1:0] nl_way = nl_pending ? write_way_reg : nl_way_reg[nl_index];
  wire seq_way_valid = last_way_valid_reg && (same_window || (seq_block && (same_line || nl_hit)));
  wire [1:0] seq_way = same_window || same_line ? last_way_reg : nl_way;
  wire [SET_W-1:0] new_set = fq_start_pc[SET_MSB:6];
  wire set_pending = set_write_reg && set_write_index_reg == new_set;
  wire set_hit = set_pending || set_valid_reg[new_set];
  wire [1:0] set_way = set_pending ? write_way_reg : set_way_reg[new_set];

  // The set way table is often stale right after a redirect, and a replay there
  // breaks the redirect latency budget, so the first block reads every way. Its
  // sequential successor does the same until IF2 has found the first block's way.
  // Blocks that survive a redirect and are dequeued after it keep the normal rules.
  wire first_block = redirect_reg && !rd_valid && (redirect_all_reg || younger(
      fq_ptr, redirect_ptr_reg
  ));
  wire first_all = first_block && !fq_way_valid;
  wire follow_all = last_all_reg && (same_window || seq_block);
  wire read_all = !fq_way_valid && (first_all || follow_all);

  assign new_way_valid = fq_way_valid || (!read_all && (seq_way_valid || set_hit));
  assign new_way = fq_way_valid ? fq_way : seq_way_valid ? seq_way : set_way;
  assign new_way_inherit = !fq_way_valid && !first_block &&
      (same_window || (seq_block && same_line));

  // The first block of a backend redirect and its sequential successor keep refill installs
  // off their IF1 reads. The flag leaves out the drop input of this cycle, which may pass only
  // one gate, so a block dequeued beside an early redirect after a backend one is flagged too.
  wire first_backend = redirect_reg && redirect_backend_reg;
  assign new_protect = first_backend || (last_first_reg && (same_window || seq_block));

  always @(posedge clk) begin
    if (!rst_n) begin
      redirect_reg <= 1'b0;
    end else if (rd_valid) begin
      redirect_reg <= 1'b1;
    end else if (new_alloc && first_block) begin
      redirect_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      redirect_all_reg <= rd_all || !rd_keep;
      redirect_backend_reg <= rd_all;
      redirect_ptr_reg <= rd_ptr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else if (new_alloc) begin
      last_valid_reg <= 1'b1;
    end else if (dropped(last_ptr_reg)) begin
      last_valid_reg <= 1'b0;
    end
  end

  // the hit way found in IF2 replaces the prediction for later successors
  wire last_resolve = last_valid_reg && resolve && resolve_ptr == last_ptr_reg;

  always @(posedge clk) begin
    if (new_alloc) begin
      last_ptr_reg <= fq_ptr;
      last_win_reg <= new_win;
      last_taken_reg <= fq_taken;
      last_set_reg <= fq_start_pc[SET_MSB:6];
      last_way_valid_reg <= new_way_valid;
      last_way_reg <= new_way;
      last_all_reg <= first_all;
      last_first_reg <= first_backend;
    end else if (last_resolve) begin
      last_way_valid_reg <= 1'b1;
      last_way_reg <= hit_way;
      last_all_reg <= 1'b0;
    end
  end

  // next-line way table
  wire del_seq = del_valid_reg && !del_taken_reg &&
      if2_va[VA_W-1:`HF_WIN_OFF_W] == del_next_win_reg && !(|if2_va[5:`HF_WIN_OFF_W]);
  wire nl_write = hw_valid && del_seq;
  wire [NL_W-1:0] nl_write_index = {del_set_reg, del_way_reg};

  // The hit way reaches the tables a cycle after IF2, so the compare result drives
  // only the write register and not the enables of every table entry.
  always @(posedge clk) begin
    if (!rst_n) begin
      set_write_reg <= 1'b0;
      nl_write_reg  <= 1'b0;
    end else begin
      set_write_reg <= hw_valid;
      nl_write_reg  <= nl_write;
    end
  end

  always @(posedge clk) begin
    if (hw_valid) begin
      set_write_index_reg <= if2_va[SET_MSB:6];
      nl_write_index_reg <= nl_write_index;
      write_way_reg <= hit_way;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      nl_valid_reg  <= {NL_LINES{1'b0}};
      set_valid_reg <= {SETS{1'b0}};
      del_valid_reg <= 1'b0;
    end else begin
      if (nl_write_reg) begin
        nl_valid_reg[nl_write_index_reg] <= 1'b1;
      end
      if (set_write_reg) begin
        set_valid_reg[set_write_index_reg] <= 1'b1;
      end
      if (deliver) begin
        del_valid_reg <= !if2_fault;
      end else if (uc_pop) begin
        del_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (set_write_reg) begin
      set_way_reg[set_write_index_reg] <= write_way_reg;
    end
    if (nl_write_reg) begin
      nl_way_reg[nl_write_index_reg] <= write_way_reg;
    end
    if (deliver) begin
      del_next_win_reg <= if2_va[VA_W-1:`HF_WIN_OFF_W] + 1'b1;
      del_taken_reg <= if2_taken;
      del_set_reg <= if2_va[SET_MSB:6];
      del_way_reg <= hit_way;
    end
  end

  wire unused_ok = &{1'b0, fq_start_pc[`HF_WIN_OFF_W-1:0], if2_va[`HF_WIN_OFF_W-1:0]};

endmodule
