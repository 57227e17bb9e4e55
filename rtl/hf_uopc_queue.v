`include "hf_defs.vh"

module hf_uopc_queue (
    input wire clk,
    input wire rst_n,
    input wire [`HF_UC_BLOCK_UOPS-1:0] in_valid,
    input wire [`HF_UC_BLOCK_UOPS*`HF_UOP_W-1:0] in_uop,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire fence_hold,
    output wire [5:0] count,
    output wire [`HF_DEC_W-1:0] m_uop_valid,
    input wire m_uop_ready,
    output reg [`HF_DEC_W*`HF_UOP_W-1:0] m_uop_data
);

  localparam LANES = `HF_DEC_W;
  localparam IN_LANES = `HF_UC_BLOCK_UOPS;
  localparam BANK_W = 3;
  localparam ROWS = 4;
  localparam ROW_W = 2;
  localparam DEPTH = LANES * ROWS;
  localparam POS_W = BANK_W + ROW_W;
  localparam CNT_W = POS_W + 1;
  localparam UOP_W = `HF_UOP_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam FTQ_LSB = `HF_UOP_FTQ_LSB;

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // entry j lives in bank j % 8, row j / 8; rows 0-1 and 2-3 are separate arrays
  // so that each stays under the 4,096-bit flop limit
  localparam HALF = DEPTH / 2;
  reg [UOP_W-1:0] mem_low[0:HALF-1];
  reg [UOP_W-1:0] mem_high[0:HALF-1];
  reg [POS_W-1:0] head_reg;
  reg [CNT_W-1:0] count_reg;
  reg [BANK_W:0] shown_reg;

  assign count = count_reg;


  // group at the rename port, held while stalled; only a flush may withdraw it
  wire [BANK_W:0] avail = count_reg > LANES ? LANES[BANK_W:0] : count_reg[BANK_W:0];
  wire [BANK_W:0] group = shown_reg != 0 ? shown_reg : avail;
  wire flush = rd_valid && (rd_all || rd_flush_self);
  wire take = m_uop_ready && group != 0 && !flush && !fence_hold;

  assign m_uop_valid = rst_n ? ~({LANES{1'b1}} << group) : {LANES{1'b0}};

  // banked read, rotated into lanes
  reg [UOP_W-1:0] bank_out [0:LANES-1];
  reg [ROW_W-1:0] read_row;

  always @* begin : bank_read
    integer bank;
    integer k;
    for (bank = 0; bank < LANES; bank = bank + 1) begin
      read_row = head_reg[POS_W-1:BANK_W] + {{ROW_W - 1{1'b0}}, bank[BANK_W-1:0] < head_reg[BANK_W-1:0]};
      bank_out[bank] = read_row[ROW_W-1] ? mem_high[{read_row[0], bank[BANK_W-1:0]}] :
          mem_low[{read_row[0], bank[BANK_W-1:0]}];
    end
    for (k = 0; k < LANES; k = k + 1) begin
      m_uop_data[UOP_W*k+:UOP_W] = bank_out[(head_reg[BANK_W-1:0]+k[BANK_W-1:0])%LANES];
    end
  end

  // redirect kill
  reg [DEPTH-1:0] kill;
  reg [CNT_W-1:0] survivors;
  reg [POS_W-1:0] offset;
  reg [PTR_W-1:0] entry_ptr;

  always @* begin : kill_scan
    integer j;
    survivors = {CNT_W{1'b0}};
    for (j = 0; j < DEPTH; j = j + 1) begin
      offset = j[POS_W-1:0] - head_reg;
      entry_ptr = j < HALF ? mem_low[j%HALF][FTQ_LSB+:PTR_W] : mem_high[j%HALF][FTQ_LSB+:PTR_W];
      kill[j] = dropped(entry_ptr);
      if ({1'b0, offset} < count_reg && !kill[j]) begin
        survivors = survivors + 1'b1;
      end
    end
  end

  // write from the decoders or the micro-op cache, lanes contiguous from 0
  wire [POS_W-1:0] tail = head_reg + count_reg[POS_W-1:0];
  reg  [CNT_W-1:0] in_count;

  always @* begin : input_count
    integer k;
    in_count = {CNT_W{1'b0}};
    for (k = 0; k < IN_LANES; k = k + 1) begin
      in_count = in_count + {{CNT_W - 1{1'b0}}, in_valid[k]};
    end
  end

  // lane k goes to position tail + k: bank (tail + k) % 8, row (tail + k) / 8
  always @(posedge clk) begin : bank_write
    integer k;
    reg [POS_W-1:0] position;
    for (k = 0; k < IN_LANES; k = k + 1) begin
      position = tail + k[POS_W-1:0];
      if (in_valid[k] && !fence_hold) begin
        if (position[POS_W-1]) begin
          mem_high[position[POS_W-2:0]] <= in_uop[UOP_W*k+:UOP_W];
        end else begin
          mem_low[position[POS_W-2:0]] <= in_uop[UOP_W*k+:UOP_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      head_reg  <= {POS_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      shown_reg <= {BANK_W + 1{1'b0}};
    end else begin
      head_reg <= head_reg + (take ? {{POS_W - BANK_W - 1{1'b0}}, group} : {POS_W{1'b0}});
      count_reg <= survivors - (take ? {{CNT_W - BANK_W - 1{1'b0}}, group} : {CNT_W{1'b0}}) +
          in_count;
      shown_reg <= !flush && group != 0 && !m_uop_ready ? group : {BANK_W + 1{1'b0}};
    end
  end

endmodule
