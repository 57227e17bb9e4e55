`include "hf_defs.vh"

module hf_fetch_outq #(
    parameter ENTRY_W = 64
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire push,
    input wire push_hint,
    input wire [ENTRY_W-1:0] push_entry,
    input wire [`HF_FTQ_PTR_W-1:0] push_ptr,
    output wire [2:0] count,
    output wire head_valid,
    input wire pop,
    output wire [ENTRY_W-1:0] head_entry,
    output wire [`HF_FTQ_PTR_W-1:0] head_ptr
);

  localparam DEPTH = 4;
  localparam IDX_W = 2;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam IDX_MSB = PTR_W - 2;

  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] ptr_reg[0:DEPTH-1];
  reg [IDX_W-1:0] head_reg;
  reg [2:0] count_reg;

  // redirect kill by ftq age
  function automatic discarded;
    input [PTR_W-1:0] ptr;
    begin
      discarded = rd_valid && (rd_all ||
          (ptr[PTR_W-1] != rd_ptr[PTR_W-1] ? ptr[IDX_MSB:0] < rd_ptr[IDX_MSB:0] :
                                             ptr[IDX_MSB:0] > rd_ptr[IDX_MSB:0]) ||
          (ptr == rd_ptr && (!rd_keep || rd_flush_self)));
    end
  endfunction

  // survivors form a prefix from the head
  reg [2:0] survive;
  reg [IDX_W-1:0] slot;
  reg alive;
  integer i;

  always @(*) begin
    survive = 3'd0;
    alive   = 1'b1;
    for (i = 0; i < DEPTH; i = i + 1) begin
      slot  = head_reg + i[IDX_W-1:0];
      alive = alive && (i < count_reg) && !discarded(ptr_reg[slot]);
      if (alive) begin
        survive = survive + 3'd1;
      end
    end
  end

  // Predecode applies the redirect and the flush to the head itself, so the head is
  // offered from flops and a dropped head is only seen valid in the cycle it is dropped.
  assign count = count_reg;
  assign head_valid = count_reg != 3'd0;
  assign head_entry = entry_reg[head_reg];
  assign head_ptr = ptr_reg[head_reg];

  wire do_pop = pop && survive != 3'd0 && !flush;
  wire [2:0] kept = flush ? 3'd0 : survive - {2'd0, do_pop};
  wire [IDX_W-1:0] head_next = head_reg + {{(IDX_W - 1) {1'b0}}, do_pop};

  // A block is pushed only when every older block survives, so it always lands after
  // the current tail. The free slot there is written whenever a push can come, which
  // keeps the late push valid off the entry enables.
  wire [IDX_W-1:0] tail = head_reg + count_reg[IDX_W-1:0];
  wire room = push_hint && count_reg < DEPTH;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {IDX_W{1'b0}};
      count_reg <= 3'd0;
    end else begin
      head_reg  <= head_next;
      count_reg <= kept + {2'd0, push};
    end
  end

  always @(posedge clk) begin
    if (room) begin
      entry_reg[tail] <= push_entry;
      ptr_reg[tail]   <= push_ptr;
    end
  end

endmodule
