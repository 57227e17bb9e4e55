// array enables and data-register loads of the BTB, the micro-BTB and the TAGE banks

module hf_btb_power_checker #(
    parameter ENTRY_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire req_valid,
    input wire enq,
    input wire write_valid_reg,
    input wire [1:0] write_way_reg,
    input wire [3:0] bypass,
    input wire [3:0] ram_re,
    input wire [3:0] ram_we,
    input wire [ENTRY_W-1:0] write_data_reg,
    input wire [ENTRY_W-1:0] bypass_data_reg
);

  wire [3:0] write_expected = sweep_valid ? 4'hf : write_valid_reg ? 4'h1 << write_way_reg : 4'h0;

  // a read enables the four ways, a write the one way it writes, the sweep all four
  a_btb_read_enables :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re == {4{req_valid}});
  a_btb_write_enables :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we == write_expected);

  // the write register loads only for an accepted update, the bypass register only for a
  // read of the set and way being written
  a_btb_write_register_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !enq |=> $stable(write_data_reg));
  a_btb_bypass_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(req_valid && |bypass) |=> $stable(bypass_data_reg));

  // the cases above must all occur
  int idle_cycles;
  int read_cycles;
  int write_beside_read;
  int bypassed_reads;
  always @(posedge clk) begin
    if (rst_n && !sweep_valid) begin
      if (!req_valid && !write_valid_reg) idle_cycles++;
      if (req_valid) read_cycles++;
      if (req_valid && write_valid_reg) write_beside_read++;
      if (req_valid && |bypass) bypassed_reads++;
    end
  end

  final begin
    $display("POWER btb: %0d idle cycles, %0d reads (%0d bypassed), %0d writes beside a read",
             idle_cycles, read_cycles, bypassed_reads, write_beside_read);
    if (read_cycles > 0 && (idle_cycles == 0 || read_cycles == bypassed_reads))
      $error("power checks of the BTB saw no idle cycle or no read from the arrays");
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
    parameter DATA_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire init_valid,
    input wire rd_valid,
    input wire wr_valid,
    input wire same_row,
    input wire write_valid_reg,
    input wire ram_re,
    input wire ram_we,
    input wire [DATA_W-1:0] write_data_reg,
    input wire [DATA_W-1:0] bypass_data_reg
);

  // the array is read only for a read and written only by the sweep or the write register
  a_bank_read_enable :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re == rd_valid);
  a_bank_write_enable :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we == (init_valid || write_valid_reg));
  a_bank_write_register_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_valid |=> $stable(write_data_reg));
  a_bank_bypass_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_valid && same_row) |=> $stable(bypass_data_reg));

endmodule

bind hf_btb hf_btb_power_checker #(
    .ENTRY_W(ENTRY_W)
) u_btb_power_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_valid(sweep_valid),
    .req_valid(req_valid),
    .enq(enq),
    .write_valid_reg(write_valid_reg),
    .write_way_reg(write_way_reg),
    .bypass(bypass),
    .ram_re({g_way[3].u_ram.re, g_way[2].u_ram.re, g_way[1].u_ram.re, g_way[0].u_ram.re}),
    .ram_we({g_way[3].u_ram.we, g_way[2].u_ram.we, g_way[1].u_ram.we, g_way[0].u_ram.we}),
    .write_data_reg(write_data_reg),
    .bypass_data_reg(s1_bypass_data_reg)
);

bind hf_ubtb hf_ubtb_power_checker #(
    .DATA_W (DATA_W),
    .ENTRIES(ENTRIES)
) u_ubtb_power_checker (.*);

bind hf_tage_bank hf_tage_bank_power_checker #(
    .DATA_W(DATA_W)
) u_bank_power_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_valid(init_valid),
    .rd_valid(rd_valid),
    .wr_valid(wr_valid),
    .same_row(same_row),
    .write_valid_reg(write_valid_reg),
    .ram_re(u_ram.re),
    .ram_we(u_ram.we),
    .write_data_reg(write_data_reg),
    .bypass_data_reg(bypass_data_reg)
);
