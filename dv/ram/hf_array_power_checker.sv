// array enables and data-register loads of the BTB, the micro-BTB and the TAGE banks

module hf_btb_power_checker #(
    parameter ENTRY_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire req_bank,
    input wire drain,
    input wire head_bank,
    input wire [1:0] head_way,
    input wire [3:0] fwd_hit,
    input wire [7:0] ram_en,
    input wire [7:0] ram_we,
    input wire [4*ENTRY_W-1:0] fwd_data_regs
);

  wire [7:0] read_expected = !req_valid ? 8'h00 : req_bank ? 8'hf0 : 8'h0f;
  wire [7:0] write_expected = drain ? 8'h01 << {head_bank, head_way} : 8'h00;

  // a read enables the four ways of its bank, a drain the one way it writes
  a_btb_read_enables :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_en & ~ram_we) == read_expected);
  a_btb_write_enables :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we == write_expected);

  // a forwarding register loads only for a read that hits the queue in its way
  genvar way;
  generate
    for (way = 0; way < 4; way = way + 1) begin : g_way
      a_btb_forward_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(req_valid && fwd_hit[way]) |=> $stable(fwd_data_regs[way*ENTRY_W+:ENTRY_W]));
    end
  endgenerate

  // the cases above must all occur
  int idle_cycles;
  int read_cycles;
  int drain_beside_read;
  int reads_without_forward;
  always @(posedge clk) begin
    if (rst_n && !sweep_valid) begin
      if (!req_valid && !drain) idle_cycles++;
      if (req_valid) read_cycles++;
      if (req_valid && drain) drain_beside_read++;
      if (req_valid && fwd_hit == 4'b0000) reads_without_forward++;
    end
  end

  final begin
    $display("POWER btb: %0d idle cycles, %0d reads (%0d without forwarding), %0d drains beside a read",
             idle_cycles, read_cycles, reads_without_forward, drain_beside_read);
    if (read_cycles > 0 && (idle_cycles == 0 || reads_without_forward == 0))
      $error("power checks of the BTB saw no idle cycle or no unforwarded read");
  end

endmodule

module hf_ubtb_power_checker #(
    parameter DATA_W = 8,
    parameter ENTRIES = 64
) (
    input wire clk,
    input wire rst_n,
    input wire lk_valid,
    input wire wt_valid,
    input wire [DATA_W-1:0] lk_data,
    input wire [1:0] lk_way_sel,
    input wire lk_way_valid_sel,
    input wire [ENTRIES-1:0] lk_match,
    input wire [ENTRIES-1:0] wt_match
);

  // without a lookup the read multiplexer and the way-training match stay at zero
  a_ubtb_lookup_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lk_valid |-> lk_match == '0 && lk_data == '0 && lk_way_sel == 2'd0 && !lk_way_valid_sel);
  a_ubtb_train_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !wt_valid |-> wt_match == '0);

  int idle_cycles;
  always @(posedge clk) begin
    if (rst_n && !lk_valid) idle_cycles++;
  end

  final begin
    $display("POWER ubtb: %0d cycles without a lookup", idle_cycles);
  end

endmodule

module hf_tage_bank_power_checker #(
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire init_valid,
    input wire rd_valid,
    input wire drain_valid,
    input wire ram_en,
    input wire [DEPTH-1:0] valid_reg
);

  // the array is enabled only for a sweep write, a read or the drain of a queued write
  a_bank_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_en == (init_valid || rd_valid || drain_valid));
  a_bank_drain_queued :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> valid_reg[0]);

endmodule

bind hf_btb hf_btb_power_checker #(
    .ENTRY_W(ENTRY_W)
) u_btb_power_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_valid(sweep_valid),
    .req_valid(req_valid),
    .req_bank(req_bank),
    .drain(drain),
    .head_bank(head_set[0]),
    .head_way(head_way),
    .fwd_hit(fwd_hit),
    .ram_en({
      g_bank[1].g_way[3].u_ram.en,
      g_bank[1].g_way[2].u_ram.en,
      g_bank[1].g_way[1].u_ram.en,
      g_bank[1].g_way[0].u_ram.en,
      g_bank[0].g_way[3].u_ram.en,
      g_bank[0].g_way[2].u_ram.en,
      g_bank[0].g_way[1].u_ram.en,
      g_bank[0].g_way[0].u_ram.en
    }),
    .ram_we({
      g_bank[1].g_way[3].u_ram.we,
      g_bank[1].g_way[2].u_ram.we,
      g_bank[1].g_way[1].u_ram.we,
      g_bank[1].g_way[0].u_ram.we,
      g_bank[0].g_way[3].u_ram.we,
      g_bank[0].g_way[2].u_ram.we,
      g_bank[0].g_way[1].u_ram.we,
      g_bank[0].g_way[0].u_ram.we
    }),
    .fwd_data_regs({s1_fwd_data_reg[3], s1_fwd_data_reg[2], s1_fwd_data_reg[1], s1_fwd_data_reg[0]})
);

bind hf_ubtb hf_ubtb_power_checker #(
    .DATA_W (DATA_W),
    .ENTRIES(ENTRIES)
) u_ubtb_power_checker (.*);

bind hf_tage_bank hf_tage_bank_power_checker #(
    .DEPTH(DEPTH)
) u_bank_power_checker (.*);
