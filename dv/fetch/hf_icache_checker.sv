`include "hf_defs.vh"

module hf_icache_checker (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    input wire rd_ready,
    input wire rd_probe,
    input wire rd_protect,
    input wire [`HF_IC_WAYS-1:0] rd_ways,
    input wire cmp_reread,
    input wire cmp_valid,
    input wire cmp_hit,
    input wire cmp_way_read,
    input wire [`HF_IC_WAYS-1:0] tag_en,
    input wire [2*`HF_IC_WAYS-1:0] data_en,
    input wire cmp_wait,
    input wire cmp_alloc,
    input wire [`HF_AXI_ID_W-1:0] cmp_id,
    input wire fl_valid,
    input wire [`HF_AXI_ID_W-1:0] fl_id,
    input wire fl_install,
    input wire fl_error,
    input wire [`HF_IC_MSHR-1:0] busy_reg,
    input wire [`HF_IC_MSHR-1:0] busy_match,
    input wire [`HF_IC_MSHR-1:0] held_match,
    input wire compare,
    input wire [`HF_IC_WAYS-1:0] way_hit,
    input wire [`HF_IC_WAYS-1:0] ways_read,
    input wire [1:0] hit_way,
    input wire held_hit,
    input wire [1:0] held_way,
    input wire [`HF_WIN_BYTES*8-1:0] hit_data,
    input wire [`HF_WIN_BYTES*8-1:0] held_data,
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`HF_AXI_ID_W-1:0] m_axi_arid,
    input wire [`HF_PA_W-1:0] m_axi_araddr,
    input wire [7:0] m_axi_arlen,
    input wire [2:0] m_axi_arsize,
    input wire [1:0] m_axi_arburst,
    input wire [3:0] m_axi_arcache,
    input wire [2:0] m_axi_arprot,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire [`HF_AXI_ID_W-1:0] m_axi_rid,
    input wire m_axi_rlast
);

  localparam IDS = 1 << `HF_AXI_ID_W;

  // outstanding bursts and beat counts seen on the bus
  reg [IDS-1:0] outstanding;
  reg [2:0] beats[0:IDS-1];
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (i = 0; i < IDS; i = i + 1) beats[i] <= 3'd0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) outstanding[m_axi_arid] <= 1'b1;
      if (m_axi_rvalid && m_axi_rready) begin
        beats[m_axi_rid] <= m_axi_rlast ? 3'd0 : beats[m_axi_rid] + 3'd1;
        if (m_axi_rlast) outstanding[m_axi_rid] <= 1'b0;
      end
    end
  end

  // address channel
  a_ar_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid);
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd3 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'd1 &&
      m_axi_arcache == 4'b0010 && m_axi_arprot == 3'b100 && m_axi_araddr[5:0] == 6'd0);
  a_ar_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !outstanding[m_axi_arid]);

  // data channel
  a_rready :
  assert property (@(posedge clk) m_axi_rready == rst_n);
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> outstanding[m_axi_rid]);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> m_axi_rlast == (beats[m_axi_rid] == 3'd3));

  // miss buffers and installs
  a_alloc_waits :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_alloc |-> cmp_wait);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_alloc |-> !busy_reg[cmp_id]);
  // the buffer search encodes its results with AND-OR selects
  a_one_busy_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(busy_match));
  a_one_held_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(held_match));
  // a compare merges the hit way and data of the arrays and of a held buffer by OR
  reg compare_live;
  always @(posedge clk) compare_live <= rst_n && compare;
  a_one_way_hit :
  assert property (@(posedge clk) disable iff (!rst_n) compare_live |-> $onehot0(way_hit));
  a_held_way_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_live && held_hit && |way_hit |-> held_way == hit_way);
  a_held_data_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_live && held_hit && |(way_hit & ways_read) |-> held_data == hit_data);
  a_merge_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_wait && !cmp_alloc |-> busy_reg[cmp_id]);
  a_stall_on_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_ready |-> (fl_valid && !fl_error) || cmp_reread);
  // arrays are enabled only by a read, a reread or an install
  wire read = rd_valid && rd_ready;
  a_arrays_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read && !fl_install && !cmp_reread |-> tag_en == '0 && data_en == '0);
  a_reread_one_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_reread |-> !read && !fl_install && tag_en == '1 && $countones(data_en) == 1);
  a_reread_delivers :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_reread ##1 cmp_valid |-> cmp_hit && cmp_way_read);
  a_probe_reads_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && rd_probe |-> data_en == '0 && tag_en == '1);
  a_read_ways_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && !rd_probe |-> $countones(data_en) == $countones(rd_ways) && tag_en == '1);
  // completion queue: a buffer waits from the cycle after its last beat, for at most two
  // cycles and only while rd_protect is high, and buffers complete in the order of their last beats
  reg [IDS-1:0] queued;
  reg [1:0] waited[0:IDS-1];
  reg overdue;
  reg older_waits;
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (q = 0; q < IDS; q = q + 1) begin
        if (fl_valid && fl_id == q) queued[q] <= 1'b0;
        else if (queued[q]) waited[q] <= waited[q] + 2'd1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        queued[m_axi_rid] <= 1'b1;
        waited[m_axi_rid] <= 2'd0;
      end
    end
  end

  always @(*) begin
    overdue = 1'b0;
    older_waits = 1'b0;
    for (q = 0; q < IDS; q = q + 1) begin
      if (queued[q] && waited[q] == 2'd2 && !(fl_valid && fl_id == q)) overdue = 1'b1;
      if (queued[q] && waited[q] > waited[fl_id]) older_waits = 1'b1;
    end
  end

  a_completion_queued :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> queued[fl_id]);
  a_completion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue);
  a_completion_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_protect && |queued |-> fl_valid);
  a_protect_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_protect && fl_valid |-> waited[fl_id] == 2'd2);
  a_completion_order :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> !older_waits);
  a_install_clean :
  assert property (@(posedge clk) disable iff (!rst_n) fl_install |-> fl_valid && !fl_error);

endmodule
