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
    output wire [3:0] show_count,
    output wire [`HF_DEC_W-1:0] m_uop_valid,
    input wire m_uop_ready,
    output wire [`HF_DEC_W*`HF_UOP_W-1:0] m_uop_data
);

  localparam LANES = `HF_DEC_W;
  localparam BANKS = `HF_UC_BLOCK_UOPS;
  localparam BANK_W = `HF_UC_CNT_W - 1;
  localparam DEPTH = `HF_UOPQ_DEPTH;
  localparam ROWS = DEPTH / BANKS;
  localparam POS_W = `HF_UOPQ_POS_W;
  localparam ROW_W = POS_W - BANK_W;
  localparam CNT_W = POS_W + 1;
  localparam GROUP_W = 4;
  localparam UOP_W = `HF_UOP_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam FTQ_LSB = `HF_UOP_FTQ_LSB;

  `include "hf_ftq_ptr.vh"
  `include "hf_ftq_drop.vh"

  // Entry j is row j / BANKS of bank j % BANKS. The entries are one vector so that synthesis keeps
  // them as flops with their own row enables instead of inferring a memory, which the flow
  // refuses above 4,096 bits.
  reg [DEPTH*UOP_W-1:0] entry_reg;
  reg [  DEPTH-1:0] valid_reg;
  reg [  POS_W-1:0] head_reg;
  reg [GROUP_W-1:0] shown_reg;

  // occupancy from the valid bits, which stay contiguous from the head
  reg [  CNT_W-1:0] occupied;

  always @* begin : occupancy
    integer j;
    occupied = {CNT_W{1'b0}};
    for (j = 0; j < DEPTH; j = j + 1) begin
      occupied = occupied + {{CNT_W - 1{1'b0}}, valid_reg[j]};
    end
  end

  // The credit count given to D0 and the delivery stage is registered without the
  // redirect's clears, so it is an upper bound for one cycle after a drop.
  reg [CNT_W-1:0] count_reg;
  assign count = count_reg;
  wire [POS_W-1:0] tail = head_reg + occupied[POS_W-1:0];

  // Group at the rename port, held while stalled. The run of valid entries at the head,
  // up to the lanes, is registered a cycle ahead, so that the group leaves flops.
  reg [LANES-1:0] run_reg;
  reg [GROUP_W-1:0] avail;

  always @* begin : run_count
    integer k;
    avail = {GROUP_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (run_reg[k] && (k == LANES - 1 || !run_reg[k+1])) begin
        avail = avail | (k[GROUP_W-1:0] + 1'b1);
      end
    end
  end

  wire [GROUP_W-1:0] group = shown_reg != 0 ? shown_reg : avail;
  wire flush = rd_valid && (rd_all || rd_flush_self);
  wire take = m_uop_ready && group != 0 && !fence_hold;

  assign m_uop_valid = rst_n ? ~({LANES{1'b1}} << group) : {LANES{1'b0}};
  assign show_count = group;

  // write rotator: lane i to bank (tail + i) mod BANKS
  reg [BANKS*UOP_W-1:0] rot_uop[0:BANK_W];
  reg [BANKS-1:0] rot_valid[0:BANK_W];

  always @* begin : write_rotate
    integer s;
    integer b;
    integer from;
    rot_uop[0]   = in_uop;
    rot_valid[0] = in_valid;
    for (s = 0; s < BANK_W; s = s + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        from = tail[s] ? (b + BANKS - (1 << s)) % BANKS : b;
        rot_uop[s+1][UOP_W*b+:UOP_W] = rot_uop[s][UOP_W*from+:UOP_W];
        rot_valid[s+1][b] = rot_valid[s][from];
      end
    end
  end

  wire [BANKS*UOP_W-1:0] bank_in = rot_uop[BANK_W];
  wire [BANKS-1:0] bank_write = rot_valid[BANK_W];

  // a bank below the tail's bank takes its lane in the row after the tail's
  reg [ROW_W-1:0] write_row[0:BANKS-1];
  reg [ROW_W-1:0] read_row [0:BANKS-1];

  always @* begin : row_select
    integer b;
    for (b = 0; b < BANKS; b = b + 1) begin
      write_row[b] = tail[POS_W-1:BANK_W] + {{ROW_W - 1{1'b0}}, b < tail[BANK_W-1:0]};
      read_row[b]  = head_reg[POS_W-1:BANK_W] + {{ROW_W - 1{1'b0}}, b < head_reg[BANK_W-1:0]};
    end
  end

  always @(posedge clk) begin : bank_update
    integer b;
    integer r;
    for (b = 0; b < BANKS; b = b + 1) begin
      for (r = 0; r < ROWS; r = r + 1) begin
        if (bank_write[b] && write_row[b] == r[ROW_W-1:0]) begin
          entry_reg[UOP_W*(BANKS*r+b)+:UOP_W] <= bank_in[UOP_W*b+:UOP_W];
        end
      end
    end
  end

  // read rotator: bank (head + k) mod BANKS to lane k
  reg [BANKS*UOP_W-1:0] bank_out;
  reg [BANKS*UOP_W-1:0] read_rot [0:BANK_W];

  always @* begin : read_rotate
    integer b;
    integer r;
    integer s;
    integer from;
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_out[UOP_W*b+:UOP_W] = {UOP_W{1'b0}};
      for (r = 0; r < ROWS; r = r + 1) begin
        if (read_row[b] == r[ROW_W-1:0]) begin
          bank_out[UOP_W*b+:UOP_W] = entry_reg[UOP_W*(BANKS*r+b)+:UOP_W];
        end
      end
    end
    read_rot[0] = bank_out;
    for (s = 0; s < BANK_W; s = s + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        from = head_reg[s] ? (b + (1 << s)) % BANKS : b;
        read_rot[s+1][UOP_W*b+:UOP_W] = read_rot[s][UOP_W*from+:UOP_W];
      end
    end
  end

  assign m_uop_data = read_rot[BANK_W][LANES*UOP_W-1:0];

  // Valid bits. The redirect only clears them. An entry written in this cycle is
  // compared by the pointer it is written with, in its input lane before a rotator of
  // its own, so that the late valid bits of the delivery stage meet the redirect only
  // at the end. One process calls the functions, so that their variables have one
  // driver.
  reg [BANKS-1:0] in_live;
  reg [BANKS-1:0] live_rot  [0:BANK_W];
  reg [BANKS-1:0] bank_live;
  reg [DEPTH-1:0] written;
  reg [DEPTH-1:0] taken;
  reg [DEPTH-1:0] kill;
  reg [PTR_W-1:0] entry_ptr;
  reg [POS_W-1:0] offset;

  always @* begin : valid_scan
    integer i;
    integer j;
    integer s;
    integer b;
    reg [BANK_W-1:0] source;
    for (i = 0; i < BANKS; i = i + 1) begin
      in_live[i] = in_valid[i] && !dropped(in_uop[UOP_W*i+FTQ_LSB+:PTR_W]);
    end
    live_rot[0] = in_live;
    for (s = 0; s < BANK_W; s = s + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        source = b[BANK_W-1:0] - (tail[s] ? {{BANK_W - 1{1'b0}}, 1'b1} << s : {BANK_W{1'b0}});
        live_rot[s+1][b] = live_rot[s][source];
      end
    end
    bank_live = live_rot[BANK_W];
    for (j = 0; j < DEPTH; j = j + 1) begin
      written[j] = bank_live[j%BANKS] && write_row[j%BANKS] == j[POS_W-1:BANK_W];
      entry_ptr = entry_reg[UOP_W*j+FTQ_LSB+:PTR_W];
      offset   = j[POS_W-1:0] - head_reg;
      taken[j] = take && {1'b0, offset} < {{POS_W - GROUP_W + 1{1'b0}}, group};
      kill[j]  = dropped(entry_ptr);
    end
  end

  // The valid bits run from the head without a gap, and this cycle's writes land right
  // after the old entries (a redirect that clears an old entry clears every write too).
  // The run at the next head is therefore the surviving entries there, followed by the
  // writes. It is formed for both heads, and the late rename ready picks one.
  wire [POS_W-1:0] head_after = head_reg + {{POS_W - GROUP_W{1'b0}}, group};
  wire [CNT_W-1:0] behind_after = occupied - {{CNT_W - GROUP_W{1'b0}}, group};
  reg [LANES-1:0] run_stay;
  reg [LANES-1:0] run_after;

  always @* begin : run_scan
    integer i;
    integer k;
    reg [POS_W-1:0] stay_position;
    reg [POS_W-1:0] after_position;
    for (k = 0; k < LANES; k = k + 1) begin
      stay_position = head_reg + k[POS_W-1:0];
      after_position = head_after + k[POS_W-1:0];
      run_stay[k] = valid_reg[stay_position] && !kill[stay_position];
      run_after[k] = valid_reg[after_position] && !kill[after_position];
      for (i = 0; i <= k; i = i + 1) begin
        if (occupied == k[CNT_W-1:0] - i[CNT_W-1:0]) begin
          run_stay[k] = run_stay[k] || in_live[i];
        end
        if (behind_after == k[CNT_W-1:0] - i[CNT_W-1:0]) begin
          run_after[k] = run_after[k] || in_live[i];
        end
      end
    end
  end

  // The input lanes are a prefix, so the credit after this cycle's writes is formed for
  // every number of lanes and picked by the last valid lane, after the late valid bits.
  wire [CNT_W-1:0] count_kept = occupied - (take ? {{CNT_W - GROUP_W{1'b0}}, group} : {CNT_W{1'b0}});
  wire [BANKS:0] in_size = {in_valid, 1'b1} & ~{1'b0, in_valid};
  reg [CNT_W-1:0] count_next;

  always @* begin : count_written
    integer n;
    count_next = {CNT_W{1'b0}};
    for (n = 0; n <= BANKS; n = n + 1) begin
      count_next = count_next | ({CNT_W{in_size[n]}} & (count_kept + n[CNT_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fence_hold) begin
      valid_reg <= {DEPTH{1'b0}};
      run_reg   <= {LANES{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      head_reg  <= {POS_W{1'b0}};
      shown_reg <= {GROUP_W{1'b0}};
    end else begin
      valid_reg <= valid_reg & ~taken & ~kill | written;
      run_reg   <= take ? run_after : run_stay;
      count_reg <= count_next;
      head_reg  <= head_reg + (take ? {{POS_W - GROUP_W{1'b0}}, group} : {POS_W{1'b0}});
      shown_reg <= !flush && group != 0 && !m_uop_ready ? group : {GROUP_W{1'b0}};
    end
  end

endmodule
