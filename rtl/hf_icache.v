`include "hf_defs.vh"

module hf_icache (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    output wire rd_ready,
    input wire [`HF_IC_SET_W-1:0] rd_set,
    input wire [`HF_IC_WIN_W-1:0] rd_half,
    input wire [`HF_IC_WAYS-1:0] rd_ways,
    input wire rd_probe,
    input wire rd_protect,
    output wire pf_room,
    input wire cmp_valid,
    input wire [`HF_PPN_W-1:0] cmp_tag,
    output wire cmp_hit,
    output wire [1:0] cmp_way,
    output wire cmp_way_read,
    input wire cmp_reread_ok,
    output wire cmp_reread,
    output wire [`HF_WIN_BYTES*8-1:0] cmp_data,
    output wire cmp_wait,
    output wire [`HF_AXI_ID_W-1:0] cmp_id,
    output wire ev_miss,
    output wire fl_valid,
    output wire [`HF_AXI_ID_W-1:0] fl_id,
    output wire fl_install,
    output wire [1:0] fl_way,
    output wire fl_error,
    input wire [`HF_IC_MSHR-1:0] hold,
    output wire ev_pf_issue,
    output wire ev_pf_used,
    output wire ev_pf_evict,
    output wire ev_pf_drop,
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
  localparam SET_W = `HF_IC_SET_W;
  localparam TAG_W = `HF_PPN_W;
  localparam LINE_W = `HF_IC_LINE_BYTES * 8;
  localparam HALF_W = LINE_W / 2;
  localparam WIN_W = `HF_WIN_BYTES * 8;
  localparam WIN_SEL_W = `HF_IC_WIN_W;
  localparam MSHRS = `HF_IC_MSHR;
  localparam ID_W = `HF_AXI_ID_W;
  localparam PLRU_W = 3;
  localparam COUNT_W = 11;
  localparam DRAIN_W = 12;

  // lines
  reg [WAYS-1:0] line_valid_reg[0:SETS-1];
  reg [PLRU_W-1:0] plru_reg[0:SETS-1];
  reg [WAYS-1:0] line_pf_reg[0:SETS-1];
  reg [COUNT_W-1:0] pf_count_reg;
  reg [DRAIN_W-1:0] pf_drain_reg;

  // last read
  reg [SET_W-1:0] rd_set_reg;
  reg [WAYS-1:0] rd_ways_reg;
  reg [WIN_SEL_W-1:0] rd_half_reg;
  reg rd_probe_reg;

  // miss buffers
  wire ms_match_any;
  wire [ID_W-1:0] ms_match_id;
  wire ms_match_done;
  wire ms_match_prefetch;
  wire ms_held_hit;
  wire [1:0] ms_held_way;
  wire [MSHRS-1:0] ms_held;
  wire [MSHRS*TAG_W-1:0] ms_tags;
  wire [MSHRS*LINE_W-1:0] ms_lines;
  wire ms_free_any;
  wire [ID_W-1:0] ms_free_id;
  wire ms_room;
  wire ms_alloc;
  wire ms_alloc_prefetch;
  wire ms_merge_demand;
  wire done_valid;
  wire [ID_W-1:0] done_id;
  wire [TAG_W-1:0] done_tag;
  wire [SET_W-1:0] done_set;
  wire done_nofill;
  wire done_error;
  wire done_prefetch;
  wire [MSHRS*SET_W-1:0] ms_sets;
  wire ms_ahead_valid;
  wire [SET_W-1:0] ms_ahead_set;
  wire [HALF_W-1:0] inst_lo;
  wire [HALF_W-1:0] inst_hi;
  // verilator lint_off UNUSEDSIGNAL
  wire [MSHRS-1:0] ms_busy;
  // verilator lint_on UNUSEDSIGNAL

  // tree pseudo-LRU over four ways: bit 2 picks the pair, bits 1 and 0 the way in it
  function automatic [1:0] plru_victim;
    input [PLRU_W-1:0] state;
    begin
      plru_victim = state[2] ? {1'b1, state[0]} : {1'b0, state[1]};
    end
  endfunction

  function automatic [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] state;
    input [1:0] way;
    begin
      plru_touch = state;
      plru_touch[2] = !way[1];
      if (way[1]) begin
        plru_touch[0] = !way[0];
      end else begin
        plru_touch[1] = !way[0];
      end
    end
  endfunction

  function automatic [WIN_W-1:0] window_of;
    input [LINE_W-1:0] line;
    input [WIN_SEL_W-1:0] index;
    begin
      window_of = line[index*WIN_W+:WIN_W];
    end
  endfunction

  // install
  // A completion under a fence.i invalidate writes nothing, like a no-fill buffer.
  // The ports report it from flops, without inv_all, because the fetch pipeline is
  // emptied in that cycle.
  wire done_ok = done_valid && !done_nofill && !done_error;
  wire done_fill = done_ok && !inv_all;
  wire [SET_W-1:0] inst_set = done_set;
  wire [WAYS-1:0] inst_set_valid = line_valid_reg[inst_set];
  reg [1:0] inst_way_reg;
  wire [1:0] inst_way = inst_way_reg;

  // reread of the hit way in the compare cycle
  wire reread;
  reg [WAYS-1:0] way_hit;
  reg [1:0] hit_way;

  wire rd_open = !done_ok && !reread;
  wire rd_fire = rd_valid && rd_open;
  assign rd_ready = !done_ok;

  // arrays; the top window bit (VA[5]) picks the half-line data array
  wire read_hi = rd_half[WIN_SEL_W-1];
  wire reread_hi = rd_half_reg[WIN_SEL_W-1];
  wire [TAG_W-1:0] tag_rdata[0:WAYS-1];
  wire [HALF_W-1:0] lo_rdata[0:WAYS-1];
  wire [HALF_W-1:0] hi_rdata[0:WAYS-1];
  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_way
      wire inst_here = done_fill && inst_way == g;
      wire data_read = rd_fire && !rd_probe && rd_ways[g];
      wire reread_here = reread && hit_way == g;
      // A reread reads the tags of its set again as well, because a macro output is
      // undefined after a cycle with the macro idle.
      wire [SET_W-1:0] way_addr = inst_here ? inst_set : reread ? rd_set_reg : rd_set;

      hf_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (TAG_W),
          .ADDR_W(SET_W)
      ) u_tag (
          .clk  (clk),
          .en   (rd_fire || reread || inst_here),
          .we   (inst_here),
          .addr (way_addr),
          .wdata(done_tag),
          .rdata(tag_rdata[g])
      );

      hf_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (HALF_W),
          .ADDR_W(SET_W)
      ) u_data_lo (
          .clk  (clk),
          .en   ((data_read && !read_hi) || (reread_here && !reread_hi) || inst_here),
          .we   (inst_here),
          .addr (way_addr),
          .wdata(inst_lo),
          .rdata(lo_rdata[g])
      );

      hf_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (HALF_W),
          .ADDR_W(SET_W)
      ) u_data_hi (
          .clk  (clk),
          .en   ((data_read && read_hi) || (reread_here && reread_hi) || inst_here),
          .we   (inst_here),
          .addr (way_addr),
          .wdata(inst_hi),
          .rdata(hi_rdata[g])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_fire) begin
      rd_set_reg   <= rd_set;
      rd_ways_reg  <= rd_probe ? {WAYS{1'b0}} : rd_ways;
      rd_half_reg  <= rd_half;
      rd_probe_reg <= rd_probe;
    end else if (reread) begin
      rd_ways_reg <= 4'b0001 << hit_way;
    end
  end

  // tag compare
  reg [WAYS-1:0] set_valid_reg;
  wire [WAYS-1:0] set_valid = set_valid_reg;
  reg [WIN_W-1:0] hit_data;
  integer c;

  // A line sits in at most one way of a set, so the hit way is an OR of the hits.
  // Only ways that were read give data. The window is taken from the line as both
  // halves show it, and only the half that was read is ever selected.
  always @(*) begin
    hit_way  = 2'd0;
    hit_data = {WIN_W{1'b0}};
    for (c = 0; c < WAYS; c = c + 1) begin
      way_hit[c] = set_valid[c] && tag_rdata[c] == cmp_tag;
      hit_way = hit_way | ({2{way_hit[c]}} & c[1:0]);
      hit_data = hit_data | ({WIN_W{way_hit[c] && rd_ways_reg[c]}} &
          window_of({hi_rdata[c], lo_rdata[c]}, rd_half_reg));
    end
  end

  // The compare after a reread sees the same tags, read again from the same set,
  // because no install takes place in a reread cycle. The port reports the need from
  // the compare alone, and the fetch pipeline gates it with the two inputs as the read
  // enable does here.
  wire reread_want = !rd_probe_reg && |way_hit && !ms_held_hit && !(|(way_hit & rd_ways_reg)) &&
      !done_ok;
  assign reread = cmp_valid && cmp_reread_ok && reread_want;
  assign cmp_reread = reread_want;

  // Data of a held buffer. The buffer unit finds the held hit with its own tag
  // compare, and the compare is made again here for the window select, so that the
  // hit does not wait behind the select's fanout. At most one held buffer holds a line.
  reg [WIN_W-1:0] ms_held_data;
  integer h;

  always @(*) begin
    ms_held_data = {WIN_W{1'b0}};
    for (h = 0; h < MSHRS; h = h + 1) begin
      ms_held_data = ms_held_data | ({WIN_W{ms_held[h] &&
          ms_sets[h*SET_W+:SET_W] == rd_set_reg && ms_tags[h*TAG_W+:TAG_W] == cmp_tag}} &
          window_of(ms_lines[h*LINE_W+:LINE_W], rd_half_reg));
    end
  end

  // A line still held for a woken block answers from its buffer. When the arrays hold
  // it too, it sits in the way the buffer installed and holds the buffer's data, so
  // the two answers are merged by OR and the held hit stays off the data path.
  assign cmp_hit = |way_hit || ms_held_hit;
  assign cmp_way = ms_held_way | hit_way;
  assign cmp_way_read = ms_held_hit || |(way_hit & rd_ways_reg);
  assign cmp_data = ms_held_data | hit_data;

  // miss handling
  // The wait outcome does not depend on cmp_valid, and only a valid compare acts on it.
  wire demand = cmp_valid && !rd_probe_reg;
  wire miss_merge = !cmp_hit && ms_match_any && !ms_match_done;
  wire miss_alloc = !cmp_hit && !ms_match_any && ms_free_any;
  wire alloc_demand = demand && miss_alloc;
  wire alloc_probe = cmp_valid && rd_probe_reg && !cmp_hit && !ms_match_any && ms_room;

  assign ms_alloc = alloc_demand || alloc_probe;
  assign ms_alloc_prefetch = alloc_probe;
  assign ms_merge_demand = demand && miss_merge;
  // cmp_wait and cmp_id are read only when cmp_hit is low, so they leave out the hit
  assign cmp_wait = !rd_probe_reg && (ms_match_any ? !ms_match_done : ms_free_any);
  assign cmp_id = ms_match_any ? ms_match_id : ms_free_id;
  assign pf_room = ms_room;

  hf_icache_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .key_tag(cmp_tag),
      .key_set(rd_set_reg),
      .match_any(ms_match_any),
      .match_id(ms_match_id),
      .match_done(ms_match_done),
      .match_prefetch(ms_match_prefetch),
      .held_hit(ms_held_hit),
      .held_way(ms_held_way),
      .held(ms_held),
      .tags(ms_tags),
      .lines(ms_lines),
      .free_any(ms_free_any),
      .free_id(ms_free_id),
      .room(ms_room),
      .alloc(ms_alloc),
      .alloc_prefetch(ms_alloc_prefetch),
      .merge_demand(ms_merge_demand),
      .sets(ms_sets),
      .protect(rd_protect),
      .ahead_valid(ms_ahead_valid),
      .ahead_set(ms_ahead_set),
      .done_valid(done_valid),
      .done_id(done_id),
      .done_tag(done_tag),
      .done_set(done_set),
      .done_nofill(done_nofill),
      .done_error(done_error),
      .done_prefetch(done_prefetch),
      .done_lo(inst_lo),
      .done_hi(inst_hi),
      .done_install(done_fill),
      .done_way(inst_way),
      .hold(hold),
      .inv_all(inv_all),
      .nofill_all(nofill_all),
      .busy(ms_busy),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rerror(m_axi_rresp[1])
  );

  // replacement state, the compare hit applied before the install of the same cycle
  wire touch_hit = cmp_valid && cmp_hit;
  wire [PLRU_W-1:0] plru_hit_next = plru_touch(plru_reg[rd_set_reg], cmp_way);
  wire [PLRU_W-1:0] plru_inst_base = (touch_hit && rd_set_reg == inst_set) ? plru_hit_next :
      plru_reg[inst_set];
  wire [PLRU_W-1:0] plru_inst_next = plru_touch(plru_inst_base, inst_way);

  integer p;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (p = 0; p < SETS; p = p + 1) begin
        plru_reg[p] <= {PLRU_W{1'b0}};
      end
    end else begin
      if (touch_hit) begin
        plru_reg[rd_set_reg] <= plru_hit_next;
      end
      if (done_fill) begin
        plru_reg[inst_set] <= plru_inst_next;
      end
    end
  end

  // Install way of the buffer that heads the completion queue next, chosen from the
  // set's state as this cycle leaves it, which is the state at the start of the
  // install cycle. A head that keeps waiting has its way chosen again.
  wire next_done = ms_ahead_valid;
  wire [SET_W-1:0] next_set = ms_ahead_set;
  wire next_inst_here = done_fill && inst_set == next_set;
  wire [WAYS-1:0] next_valid = inv_all ? {WAYS{1'b0}} :
      line_valid_reg[next_set] | ({WAYS{next_inst_here}} & (4'b0001 << inst_way));
  wire [PLRU_W-1:0] next_plru = next_inst_here ? plru_inst_next :
      (touch_hit && rd_set_reg == next_set) ? plru_hit_next : plru_reg[next_set];
  reg [1:0] next_free_way;
  integer f;

  always @(*) begin
    next_free_way = 2'd0;
    for (f = WAYS - 1; f >= 0; f = f - 1) begin
      if (!next_valid[f]) begin
        next_free_way = f[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (next_done) begin
      inst_way_reg <= !(&next_valid) ? next_free_way : plru_victim(next_plru);
    end
  end

  // prefetched lines not yet used by a demand access
  wire [WAYS-1:0] cmp_set_pf = line_pf_reg[rd_set_reg];
  wire pf_hit_used = demand && |way_hit && !ms_held_hit && cmp_set_pf[hit_way];
  wire pf_merge_used = ms_merge_demand && ms_match_prefetch;
  wire [WAYS-1:0] inst_set_pf = line_pf_reg[inst_set];
  wire pf_used_here = pf_hit_used && rd_set_reg == inst_set && hit_way == inst_way;
  wire pf_evict = done_fill && inst_set_valid[inst_way] && inst_set_pf[inst_way] && !pf_used_here;
  wire pf_install = done_fill && done_prefetch;
  wire [COUNT_W-1:0] pf_count_kept = pf_count_reg - {{(COUNT_W - 1) {1'b0}}, pf_hit_used} -
      {{(COUNT_W - 1) {1'b0}}, pf_evict};
  wire pf_draining = pf_drain_reg != {DRAIN_W{1'b0}};

  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (q = 0; q < SETS; q = q + 1) begin
        line_pf_reg[q] <= {WAYS{1'b0}};
      end
      pf_count_reg <= {COUNT_W{1'b0}};
      pf_drain_reg <= {DRAIN_W{1'b0}};
    end else if (inv_all) begin
      for (q = 0; q < SETS; q = q + 1) begin
        line_pf_reg[q] <= {WAYS{1'b0}};
      end
      pf_count_reg <= {COUNT_W{1'b0}};
      pf_drain_reg <= pf_drain_reg - {{(DRAIN_W - 1) {1'b0}}, pf_draining} + {1'b0, pf_count_kept};
    end else begin
      if (pf_hit_used) begin
        line_pf_reg[rd_set_reg][hit_way] <= 1'b0;
      end
      if (done_fill) begin
        line_pf_reg[inst_set][inst_way] <= done_prefetch;
      end
      pf_count_reg <= pf_count_kept + {{(COUNT_W - 1) {1'b0}}, pf_install};
      pf_drain_reg <= pf_drain_reg - {{(DRAIN_W - 1) {1'b0}}, pf_draining};
    end
  end

  // events, one cycle after the cycle they describe
  reg ev_miss_reg;
  reg ev_pf_issue_reg;
  reg ev_pf_used_reg;
  reg ev_pf_evict_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_miss_reg <= 1'b0;
      ev_pf_issue_reg <= 1'b0;
      ev_pf_used_reg <= 1'b0;
      ev_pf_evict_reg <= 1'b0;
    end else begin
      ev_miss_reg <= alloc_demand;
      ev_pf_issue_reg <= alloc_probe;
      ev_pf_used_reg <= pf_hit_used || pf_merge_used;
      ev_pf_evict_reg <= pf_evict;
    end
  end

  assign ev_miss = ev_miss_reg;
  assign ev_pf_issue = ev_pf_issue_reg;
  assign ev_pf_used = ev_pf_used_reg;
  assign ev_pf_evict = ev_pf_evict_reg;
  assign ev_pf_drop = pf_draining;

  // Valid bits of the compared set as the cycle leaves them, so that the compare
  // reads a register instead of a 256-to-1 select.
  wire [SET_W-1:0] cmp_set_next = rd_fire ? rd_set : rd_set_reg;
  wire cmp_inst_here = done_fill && inst_set == cmp_set_next;
  wire [WAYS-1:0] cmp_valid_next = inv_all ? {WAYS{1'b0}} :
      line_valid_reg[cmp_set_next] | ({WAYS{cmp_inst_here}} & (4'b0001 << inst_way));

  always @(posedge clk) begin
    if (!rst_n) begin
      set_valid_reg <= {WAYS{1'b0}};
    end else if (rd_fire || done_fill || inv_all) begin
      set_valid_reg <= cmp_valid_next;
    end
  end

  // line valid bits
  integer v;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (v = 0; v < SETS; v = v + 1) begin
        line_valid_reg[v] <= {WAYS{1'b0}};
      end
    end else begin
      if (inv_all) begin
        for (v = 0; v < SETS; v = v + 1) begin
          line_valid_reg[v] <= {WAYS{1'b0}};
        end
      end else if (done_fill) begin
        line_valid_reg[inst_set][inst_way] <= 1'b1;
      end
    end
  end

  assign fl_valid = done_valid;
  assign fl_id = done_id;
  assign fl_install = done_ok;
  assign fl_way = inst_way;
  assign fl_error = done_valid && !done_nofill && done_error;

  // rlast is implied by the beat count
  wire unused_ok = &{1'b0, m_axi_rlast, m_axi_rresp[0]};

endmodule
