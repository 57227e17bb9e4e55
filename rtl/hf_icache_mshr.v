`include "hf_defs.vh"

module hf_icache_mshr (
    input wire clk,
    input wire rst_n,
    input wire [`HF_PPN_W-1:0] key_tag,
    input wire [`HF_IC_SET_W-1:0] key_set,
    output wire match_any,
    output wire [`HF_AXI_ID_W-1:0] match_id,
    output wire match_done,
    output wire match_prefetch,
    output wire held_hit,
    output wire [1:0] held_way,
    output wire [`HF_IC_MSHR-1:0] held,
    output wire [`HF_IC_MSHR*`HF_PPN_W-1:0] tags,
    output wire [`HF_IC_MSHR*`HF_IC_LINE_BYTES*8-1:0] lines,
    output wire free_any,
    output wire [`HF_AXI_ID_W-1:0] free_id,
    output wire room,
    input wire alloc,
    input wire alloc_prefetch,
    input wire merge_demand,
    output wire [`HF_IC_MSHR*`HF_IC_SET_W-1:0] sets,
    input wire protect,
    output wire ahead_valid,
    output wire [`HF_IC_SET_W-1:0] ahead_set,
    output wire done_valid,
    output wire [`HF_AXI_ID_W-1:0] done_id,
    output wire [`HF_PPN_W-1:0] done_tag,
    output wire [`HF_IC_SET_W-1:0] done_set,
    output wire done_nofill,
    output wire done_error,
    output wire done_prefetch,
    output wire [`HF_IC_LINE_BYTES*4-1:0] done_lo,
    output wire [`HF_IC_LINE_BYTES*4-1:0] done_hi,
    input wire done_install,
    input wire [1:0] done_way,
    input wire [`HF_IC_MSHR-1:0] hold,
    input wire inv_all,
    input wire nofill_all,
    output wire [`HF_IC_MSHR-1:0] busy,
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
    input wire m_axi_rerror
);

  localparam SET_W = `HF_IC_SET_W;
  localparam TAG_W = `HF_PPN_W;
  localparam BEAT_W = `HF_AXI_DATA_W;
  localparam BEATS = 4;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam MSHRS = `HF_IC_MSHR;
  localparam ID_W = `HF_AXI_ID_W;
  localparam LINE_OFF_W = 6;
  localparam QUEUE = 3;
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_LIMIT = 2'd2;

  localparam AXI_LEN = 8'd3;
  localparam AXI_SIZE = 3'd4;
  localparam AXI_INCR = 2'd1;
  localparam AXI_CACHE = 4'b0010;
  localparam AXI_PROT = 3'b100;

  // buffer state
  reg [MSHRS-1:0] busy_reg;
  reg [MSHRS-1:0] held_reg;
  reg [MSHRS-1:0] nofill_reg;
  reg [MSHRS-1:0] error_reg;
  reg [MSHRS-1:0] prefetch_reg;
  reg [MSHRS-1:0] ar_pending_reg;
  reg [TAG_W-1:0] tag_reg[0:MSHRS-1];
  reg [SET_W-1:0] set_reg[0:MSHRS-1];
  reg [1:0] way_reg[0:MSHRS-1];
  reg [1:0] beat_reg[0:MSHRS-1];
  reg [BEAT_W-1:0] data_reg[0:MSHRS*BEATS-1];

  // completion queue, oldest at entry 0
  reg [QUEUE-1:0] queue_valid_reg;
  reg [ID_W-1:0] queue_id_reg[0:QUEUE-1];
  reg [AGE_W-1:0] queue_age_reg[0:QUEUE-1];

  // read address channel
  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [`HF_PA_W-1:0] ar_addr_reg;

  // search by line
  // At most one busy buffer that is not no-fill and at most one held buffer hold a
  // line, because a line that matches or hits never allocates, so the results are
  // encoded with AND-OR selects rather than priority chains.
  reg [MSHRS-1:0] busy_match;
  reg [MSHRS-1:0] held_match;
  reg [ID_W-1:0] busy_id;
  reg [1:0] held_way_or;
  reg busy_prefetch;
  reg [ID_W-1:0] lowest_free;
  reg [3:0] free_count;
  integer m;

  always @(*) begin
    busy_id = {ID_W{1'b0}};
    held_way_or = 2'd0;
    busy_prefetch = 1'b0;
    for (m = 0; m < MSHRS; m = m + 1) begin
      busy_match[m] = busy_reg[m] && !nofill_reg[m] && set_reg[m] == key_set &&
          tag_reg[m] == key_tag;
      held_match[m] = held_reg[m] && set_reg[m] == key_set && tag_reg[m] == key_tag;
      busy_id = busy_id | ({ID_W{busy_match[m]}} & m[ID_W-1:0]);
      busy_prefetch = busy_prefetch | (busy_match[m] && prefetch_reg[m]);
      held_way_or = held_way_or | ({2{held_match[m]}} & way_reg[m]);
    end
  end

  always @(*) begin
    lowest_free = {ID_W{1'b0}};
    free_count = 4'd0;
    for (m = MSHRS - 1; m >= 0; m = m - 1) begin
      if (!busy_reg[m] && !held_reg[m]) begin
        lowest_free = m[ID_W-1:0];
        free_count  = free_count + 4'd1;
      end
    end
  end

  assign match_any = |busy_match;
  assign match_id = busy_id;
  // A completion waits while IF1 reads the first two blocks of a redirect, at most two cycles,
  // so the queue of three never overflows.
  wire done_now = queue_valid_reg[0] && (!protect || queue_age_reg[0] == AGE_LIMIT);
  wire [ID_W-1:0] head_id = queue_id_reg[0];

  assign match_done = done_now && busy_match[head_id];
  assign match_prefetch = busy_prefetch;
  assign held_hit = |held_match;
  assign held_way = held_way_or;
  assign free_any = free_count != 4'd0;
  assign free_id = lowest_free;
  assign room = free_count >= 4'd2;

  // completion
  assign done_valid = done_now;
  assign done_id = head_id;
  assign done_tag = tag_reg[head_id];
  assign done_set = set_reg[head_id];
  assign done_nofill = nofill_reg[head_id];
  assign done_error = error_reg[head_id];
  assign done_prefetch = prefetch_reg[head_id];
  assign done_lo = {data_reg[{head_id, 2'd1}], data_reg[{head_id, 2'd0}]};
  assign done_hi = {data_reg[{head_id, 2'd3}], data_reg[{head_id, 2'd2}]};
  assign busy = busy_reg;
  assign held = held_reg;

  // refill beats
  wire r_fire = m_axi_rvalid;
  wire r_last_beat = r_fire && beat_reg[m_axi_rid] == LAST_BEAT;
  wire r_error = m_axi_rerror;

  // completion queue after this cycle's completion and last beat
  reg [QUEUE-1:0] kept_valid;
  reg [ID_W-1:0] kept_id[0:QUEUE-1];
  reg [AGE_W-1:0] kept_age[0:QUEUE-1];
  reg [QUEUE-1:0] push_here;
  integer e;

  always @(*) begin
    for (e = 0; e < QUEUE; e = e + 1) begin
      if (!done_now) begin
        kept_valid[e] = queue_valid_reg[e];
        kept_id[e] = queue_id_reg[e];
        kept_age[e] = queue_age_reg[e];
      end else if (e < QUEUE - 1) begin
        kept_valid[e] = queue_valid_reg[e+1];
        kept_id[e] = queue_id_reg[e+1];
        kept_age[e] = queue_age_reg[e+1];
      end else begin
        kept_valid[e] = 1'b0;
        kept_id[e] = queue_id_reg[e];
        kept_age[e] = queue_age_reg[e];
      end
    end
    push_here[0] = r_last_beat && !kept_valid[0];
    for (e = 1; e < QUEUE; e = e + 1) begin
      push_here[e] = r_last_beat && !kept_valid[e] && kept_valid[e-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= {QUEUE{1'b0}};
    end else begin
      queue_valid_reg <= kept_valid | push_here;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < QUEUE; e = e + 1) begin
      if (push_here[e]) begin
        queue_id_reg[e]  <= m_axi_rid;
        queue_age_reg[e] <= {AGE_W{1'b0}};
      end else begin
        queue_id_reg[e]  <= kept_id[e];
        queue_age_reg[e] <= kept_age[e] + {{(AGE_W - 1) {1'b0}}, kept_valid[e]};
      end
    end
  end

  // the head of the next cycle, for the install way that the parent chooses a cycle ahead
  assign ahead_valid = kept_valid[0] || r_last_beat;
  assign ahead_set = kept_valid[0] ? set_reg[kept_id[0]] : set_reg[m_axi_rid];

  // per buffer, for the held data that the parent selects
  genvar n;
  generate
    for (n = 0; n < MSHRS; n = n + 1) begin : g_ahead
      assign sets[n*SET_W+:SET_W] = set_reg[n];
      assign tags[n*TAG_W+:TAG_W] = tag_reg[n];
      assign lines[n*BEAT_W*BEATS+:BEAT_W*BEATS] = {
        data_reg[n*BEATS+3], data_reg[n*BEATS+2], data_reg[n*BEATS+1], data_reg[n*BEATS]
      };
    end
  endgenerate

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
      ar_addr_reg <= {tag_reg[pend_id], set_reg[pend_id][5:0], {LINE_OFF_W{1'b0}}};
    end else if (ar_load_new) begin
      ar_id_reg   <= lowest_free;
      ar_addr_reg <= {key_tag, key_set[5:0], {LINE_OFF_W{1'b0}}};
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
      held_reg <= {MSHRS{1'b0}};
      nofill_reg <= {MSHRS{1'b0}};
      error_reg <= {MSHRS{1'b0}};
      prefetch_reg <= {MSHRS{1'b0}};
      ar_pending_reg <= {MSHRS{1'b0}};
    end else begin
      for (b = 0; b < MSHRS; b = b + 1) begin
        if (alloc && lowest_free == b[ID_W-1:0]) begin
          busy_reg[b] <= 1'b1;
          nofill_reg[b] <= nofill_all;
          error_reg[b] <= 1'b0;
          prefetch_reg[b] <= alloc_prefetch;
          ar_pending_reg[b] <= !ar_load_new;
        end else begin
          if (done_now && head_id == b[ID_W-1:0]) begin
            busy_reg[b] <= 1'b0;
            held_reg[b] <= done_install;
          end else if (inv_all || !hold[b]) begin
            held_reg[b] <= 1'b0;
          end
          if (nofill_all && busy_reg[b]) begin
            nofill_reg[b] <= 1'b1;
          end
          if (r_fire && m_axi_rid == b[ID_W-1:0] && r_error) begin
            error_reg[b] <= 1'b1;
          end
          if (merge_demand && busy_id == b[ID_W-1:0]) begin
            prefetch_reg[b] <= 1'b0;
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
      tag_reg[lowest_free] <= key_tag;
      set_reg[lowest_free] <= key_set;
    end
    if (done_install) begin
      way_reg[head_id] <= done_way;
    end
    if (r_fire) begin
      data_reg[{m_axi_rid, beat_reg[m_axi_rid]}] <= m_axi_rdata;
    end
  end

endmodule
