`include "hf_defs.vh"

module hf_icache (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    output wire rd_ready,
    input wire [7:0] rd_set,
    input wire rd_half,
    input wire [`HF_IC_WAYS-1:0] rd_ways,
    input wire cmp_valid,
    input wire [`HF_PPN_W-1:0] cmp_tag,
    output wire cmp_hit,
    output wire [1:0] cmp_way,
    output wire cmp_way_read,
    output wire [`HF_WIN_BYTES*8-1:0] cmp_data,
    output wire cmp_wait,
    output wire [`HF_AXI_ID_W-1:0] cmp_id,
    output wire cmp_alloc,
    output wire fl_valid,
    output wire [`HF_AXI_ID_W-1:0] fl_id,
    output wire fl_install,
    output wire [1:0] fl_way,
    output wire fl_error,
    input wire inv_all,
    input wire nofill_all,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`HF_AXI_ID_W-1:0] m_axi_arid,
    output wire [`HF_PA_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`HF_AXI_ID_W-1:0] m_axi_rid,
    input wire [`HF_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast
);

  localparam WAYS = `HF_IC_WAYS;
  localparam SETS = `HF_IC_SETS;
  localparam SET_W = 8;
  localparam TAG_W = `HF_PPN_W;
  localparam HALF_W = `HF_WIN_BYTES * 8;
  localparam BEAT_W = `HF_AXI_DATA_W;
  localparam BEATS = 4;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam MSHRS = `HF_IC_MSHR;
  localparam ID_W = `HF_AXI_ID_W;
  localparam LINE_OFF_W = 6;

  localparam AXI_LEN = 8'd3;
  localparam AXI_SIZE = 3'd4;
  localparam AXI_INCR = 2'd1;
  localparam AXI_CACHE = 4'b0010;
  localparam AXI_PROT = 3'b100;

  // miss buffers
  reg [MSHRS-1:0] busy_reg;
  reg [MSHRS-1:0] nofill_reg;
  reg [MSHRS-1:0] error_reg;
  reg [MSHRS-1:0] ar_pending_reg;
  reg [TAG_W-1:0] ms_tag_reg[0:MSHRS-1];
  reg [SET_W-1:0] ms_set_reg[0:MSHRS-1];
  reg [1:0] beat_reg[0:MSHRS-1];
  reg [BEAT_W-1:0] ms_data_reg[0:MSHRS*BEATS-1];

  // completion, one cycle after the last beat
  reg done_reg;
  reg [ID_W-1:0] done_id_reg;

  // read address channel
  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [`HF_PA_W-1:0] ar_addr_reg;

  // lines
  reg [WAYS-1:0] line_valid_reg[0:SETS-1];
  reg [1:0] victim_reg;

  // last read
  reg [SET_W-1:0] rd_set_reg;
  reg [WAYS-1:0] rd_ways_reg;
  reg rd_half_reg;

  // install
  // a completion under a fence.i invalidate installs nothing, like a no-fill buffer
  wire done_quiet = nofill_reg[done_id_reg] || inv_all;
  wire done_fill = done_reg && !done_quiet && !error_reg[done_id_reg];
  wire [SET_W-1:0] inst_set = ms_set_reg[done_id_reg];
  wire [WAYS-1:0] inst_set_valid = line_valid_reg[inst_set];
  wire inst_has_free = !(&inst_set_valid);
  reg [1:0] inst_free_way;
  integer f;

  always @(*) begin
    inst_free_way = 2'd0;
    for (f = WAYS - 1; f >= 0; f = f - 1) begin
      if (!inst_set_valid[f]) begin
        inst_free_way = f[1:0];
      end
    end
  end

  wire [1:0] inst_way = inst_has_free ? inst_free_way : victim_reg;
  wire [HALF_W-1:0] inst_lo = {ms_data_reg[{done_id_reg, 2'd1}], ms_data_reg[{done_id_reg, 2'd0}]};
  wire [HALF_W-1:0] inst_hi = {ms_data_reg[{done_id_reg, 2'd3}], ms_data_reg[{done_id_reg, 2'd2}]};

  assign rd_ready = !done_fill;
  wire rd_fire = rd_valid && rd_ready;

  // arrays
  wire [TAG_W-1:0] tag_rdata[0:WAYS-1];
  wire [HALF_W-1:0] lo_rdata[0:WAYS-1];
  wire [HALF_W-1:0] hi_rdata[0:WAYS-1];
  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_way
      wire inst_here = done_fill && inst_way == g;
      wire data_read = rd_fire && rd_ways[g];

      hf_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (TAG_W),
          .ADDR_W(SET_W)
      ) u_tag (
          .clk  (clk),
          .en   (rd_fire || inst_here),
          .we   (inst_here),
          .addr (inst_here ? inst_set : rd_set),
          .wdata(ms_tag_reg[done_id_reg]),
          .rdata(tag_rdata[g])
      );

      hf_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (HALF_W),
          .ADDR_W(SET_W)
      ) u_data_lo (
          .clk  (clk),
          .en   ((data_read && !rd_half) || inst_here),
          .we   (inst_here),
          .addr (inst_here ? inst_set : rd_set),
          .wdata(inst_lo),
          .rdata(lo_rdata[g])
      );

      hf_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (HALF_W),
          .ADDR_W(SET_W)
      ) u_data_hi (
          .clk  (clk),
          .en   ((data_read && rd_half) || inst_here),
          .we   (inst_here),
          .addr (inst_here ? inst_set : rd_set),
          .wdata(inst_hi),
          .rdata(hi_rdata[g])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_fire) begin
      rd_set_reg  <= rd_set;
      rd_ways_reg <= rd_ways;
      rd_half_reg <= rd_half;
    end
  end

  // tag compare
  wire [WAYS-1:0] set_valid = line_valid_reg[rd_set_reg];
  reg [WAYS-1:0] way_hit;
  reg [1:0] hit_way;
  reg [HALF_W-1:0] hit_data;
  integer c;

  always @(*) begin
    hit_way  = 2'd0;
    hit_data = {HALF_W{1'b0}};
    for (c = 0; c < WAYS; c = c + 1) begin
      way_hit[c] = set_valid[c] && tag_rdata[c] == cmp_tag;
      if (way_hit[c]) begin
        hit_way = c[1:0];
      end
      hit_data = hit_data | ({HALF_W{way_hit[c]}} & (rd_half_reg ? hi_rdata[c] : lo_rdata[c]));
    end
  end

  assign cmp_hit = |way_hit;
  assign cmp_way = hit_way;
  assign cmp_way_read = |(way_hit & rd_ways_reg);
  assign cmp_data = hit_data;

  // miss buffer search
  reg [MSHRS-1:0] ms_match;
  reg [ID_W-1:0] match_id;
  reg [ID_W-1:0] free_id;
  integer m;

  always @(*) begin
    match_id = {ID_W{1'b0}};
    free_id  = {ID_W{1'b0}};
    for (m = MSHRS - 1; m >= 0; m = m - 1) begin
      ms_match[m] = busy_reg[m] && !nofill_reg[m] && ms_tag_reg[m] == cmp_tag &&
          ms_set_reg[m] == rd_set_reg;
      if (ms_match[m]) begin
        match_id = m[ID_W-1:0];
      end
      if (!busy_reg[m]) begin
        free_id = m[ID_W-1:0];
      end
    end
  end

  wire miss = cmp_valid && !cmp_hit;
  wire match_any = |ms_match;
  wire match_done = done_reg && ms_match[done_id_reg];
  wire merge = miss && match_any && !match_done;
  wire alloc = miss && !match_any && !(&busy_reg);

  assign cmp_wait = merge || alloc;
  assign cmp_id = merge ? match_id : free_id;
  assign cmp_alloc = alloc;

  // refill beats
  wire r_fire = m_axi_rvalid && rst_n;
  wire r_last_beat = r_fire && beat_reg[m_axi_rid] == LAST_BEAT;
  wire r_error = m_axi_rresp[1];

  // read address channel
  reg [ID_W-1:0] pend_id;
  integer a;

  always @(*) begin
    pend_id = {ID_W{1'b0}};
    for (a = MSHRS - 1; a >= 0; a = a - 1) begin
      if (ar_pending_reg[a]) begin
        pend_id = a[ID_W-1:0];
      end
    end
  end

  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire ar_load_pend = ar_free && |ar_pending_reg;
  wire ar_load_new = ar_free && !(|ar_pending_reg) && alloc;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load_pend || ar_load_new) begin
      ar_valid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load_pend) begin
      ar_id_reg   <= pend_id;
      ar_addr_reg <= {ms_tag_reg[pend_id], ms_set_reg[pend_id][5:0], {LINE_OFF_W{1'b0}}};
    end else if (ar_load_new) begin
      ar_id_reg   <= free_id;
      ar_addr_reg <= {cmp_tag, rd_set_reg[5:0], {LINE_OFF_W{1'b0}}};
    end
  end

  assign m_axi_arvalid = ar_valid_reg && rst_n;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = ar_addr_reg;
  assign m_axi_arlen = AXI_LEN;
  assign m_axi_arsize = AXI_SIZE;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot = AXI_PROT;
  assign m_axi_rready = rst_n;

  // buffer state
  integer b;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {MSHRS{1'b0}};
      nofill_reg <= {MSHRS{1'b0}};
      error_reg <= {MSHRS{1'b0}};
      ar_pending_reg <= {MSHRS{1'b0}};
      done_reg <= 1'b0;
      done_id_reg <= {ID_W{1'b0}};
    end else begin
      done_reg <= r_last_beat;
      if (r_last_beat) begin
        done_id_reg <= m_axi_rid;
      end
      for (b = 0; b < MSHRS; b = b + 1) begin
        if (alloc && free_id == b[ID_W-1:0]) begin
          busy_reg[b] <= 1'b1;
          nofill_reg[b] <= nofill_all;
          error_reg[b] <= 1'b0;
          ar_pending_reg[b] <= !ar_load_new;
        end else begin
          if (done_reg && done_id_reg == b[ID_W-1:0]) begin
            busy_reg[b] <= 1'b0;
          end
          if (nofill_all && busy_reg[b]) begin
            nofill_reg[b] <= 1'b1;
          end
          if (r_fire && m_axi_rid == b[ID_W-1:0] && r_error) begin
            error_reg[b] <= 1'b1;
          end
          if (ar_load_pend && pend_id == b[ID_W-1:0]) begin
            ar_pending_reg[b] <= 1'b0;
          end
        end
      end
    end
  end

  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < MSHRS; r = r + 1) begin
        beat_reg[r] <= 2'd0;
      end
    end else if (r_fire) begin
      beat_reg[m_axi_rid] <= beat_reg[m_axi_rid] + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      ms_tag_reg[free_id] <= cmp_tag;
      ms_set_reg[free_id] <= rd_set_reg;
    end
    if (r_fire) begin
      ms_data_reg[{m_axi_rid, beat_reg[m_axi_rid]}] <= m_axi_rdata;
    end
  end

  // line valid bits
  integer v;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (v = 0; v < SETS; v = v + 1) begin
        line_valid_reg[v] <= {WAYS{1'b0}};
      end
      victim_reg <= 2'd0;
    end else begin
      if (inv_all) begin
        for (v = 0; v < SETS; v = v + 1) begin
          line_valid_reg[v] <= {WAYS{1'b0}};
        end
      end else if (done_fill) begin
        line_valid_reg[inst_set][inst_way] <= 1'b1;
      end
      if (done_fill && !inst_has_free) begin
        victim_reg <= victim_reg + 2'd1;
      end
    end
  end

  assign fl_valid = done_reg;
  assign fl_id = done_id_reg;
  assign fl_install = done_fill;
  assign fl_way = inst_way;
  assign fl_error = done_reg && !done_quiet && error_reg[done_id_reg];

  // rlast is implied by the beat count
  wire unused_ok = &{1'b0, m_axi_rlast, m_axi_rresp[0]};

endmodule
