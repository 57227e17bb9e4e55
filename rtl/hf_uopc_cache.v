`include "hf_defs.vh"

module hf_uopc_cache (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire [1:0] priv,
    input wire [63:0] satp,
    input wire [`HF_VA_W-1:0] lk_va,
    input wire [`HF_OFF_W-1:0] lk_end,
    output wire lk_hit,
    output wire [`HF_UC_WAY_W-1:0] lk_way,
    output wire lk_pair,
    output wire [`HF_UC_WAY_W-1:0] lk_pair_way,
    input wire rd_valid,
    input wire [`HF_UC_SET_W-1:0] rd_set,
    input wire [`HF_UC_WAY_W-1:0] rd_way,
    input wire rd_pair,
    input wire [`HF_UC_WAY_W-1:0] rd_pair_way,
    input wire [`HF_VA_W-1:0] cmp_va,
    output wire cmp_ok,
    output wire [`HF_UC_BLOCK_UOPS-1:0] cmp_mask,
    output wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] cmp_uops,
    output wire [`HF_OFF_W-1:0] cmp_end,
    output wire cmp_skip,
    output wire cmp_dangle,
    output wire [`HF_PARCELS-1:0] cmp_cfi_end,
    output wire cmp_jal_valid,
    output wire [`HF_OFF_W-1:0] cmp_jal_end,
    input wire redirect_valid,
    input wire redirect_all,
    input wire [`HF_FTQ_PTR_W-1:0] redirect_ptr,
    input wire redirect_mispred,
    input wire fence_hold,
    input wire fill_valid,
    input wire [`HF_FTQ_PTR_W-1:0] fill_ptr,
    input wire [`HF_VA_W-1:0] fill_va,
    input wire [`HF_UC_BLOCK_UOPS-1:0] fill_mask,
    input wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] fill_uops,
    input wire [`HF_OFF_W-1:0] fill_end,
    input wire fill_skip,
    input wire fill_dangle,
    input wire [`HF_PARCELS-1:0] fill_cfi_end,
    input wire fill_jal_valid,
    input wire [`HF_OFF_W-1:0] fill_jal_end,
    input wire inv_all,
    output wire ev_fill
);

  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam SETS = `HF_UC_SETS;
  localparam SET_W = `HF_UC_SET_W;
  localparam WAYS = `HF_UC_WAYS;
  localparam WAY_W = `HF_UC_WAY_W;
  localparam LINES = SETS * WAYS;
  localparam LINE_UOPS = `HF_UC_LINE_UOPS;
  localparam SLOT_W = `HF_UC_SLOT_W;
  localparam PTAG_W = `HF_UC_PTAG_W;
  localparam PARCELS = `HF_PARCELS;
  localparam ASID_W = `HF_ASID_W;
  localparam WIN_MSB = VA_W - `HF_WIN_OFF_W - 1;
  localparam [WAY_W-1:0] LAST_WAY = WAYS - 1;
  localparam INDEX_W = WAY_W + SET_W;

  // full tag: window address, asid, privilege and translation mode
  localparam TAG_W = WIN_MSB + 1 + ASID_W + 4;

  // line fields, lsb first
  localparam L_TAG = 0;
  localparam L_START = L_TAG + TAG_W;
  localparam L_PART = L_START + OFF_W;
  localparam L_PAIR = L_PART + 1;
  localparam L_MASK = L_PAIR + 1;
  localparam L_SLOTS = L_MASK + LINE_UOPS;
  localparam L_END = L_SLOTS + LINE_UOPS * SLOT_W;
  localparam L_SKIP = L_END + OFF_W;
  localparam L_DANGLE = L_SKIP + 1;
  localparam L_CFI_END = L_DANGLE + 1;
  localparam L_JAL_VALID = L_CFI_END + PARCELS;
  localparam L_JAL_END = L_JAL_VALID + 1;
  localparam LINE_W = L_JAL_END + OFF_W;

  // translation context of fetch
  wire [3:0] satp_mode = satp[63:60];
  wire sv39 = satp_mode == `HF_SATP_SV39;
  wire sv48 = satp_mode == `HF_SATP_SV48;
  wire translate = priv != `HF_PRIV_M && (sv39 || sv48);
  wire [1:0] mode = translate ? {sv48, sv39} : 2'd0;
  wire [ASID_W-1:0] asid = translate ? satp[59:44] : {ASID_W{1'b0}};
  wire [ASID_W+3:0] context_bits = {asid, priv, mode};

  wire unused_bits = (^satp[43:0]) ^ lk_va[0] ^ cmp_va[0];

  // the set index bits are left out of the partial tag
  localparam HIGH_W = VA_W - `HF_WIN_OFF_W - SET_W;
  function automatic [PTAG_W-1:0] partial_tag;
    input [HIGH_W-1:0] high;
    begin
      partial_tag = high[PTAG_W-1:0] ^ {{(2 * PTAG_W - HIGH_W) {1'b0}}, high[HIGH_W-1:PTAG_W]} ^
          context_bits;
    end
  endfunction

  function automatic [TAG_W-1:0] full_tag;
    input [WIN_MSB:0] window;
    begin
      full_tag = {context_bits, window};
    end
  endfunction

  // way-major order, so a lookup of one way selects among the 32 sets of that way only
  function automatic [INDEX_W-1:0] line_index;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    begin
      line_index = {way, set};
    end
  endfunction

  // tag state in flops
  reg [LINES-1:0] valid_reg;
  reg [LINES-1:0] tail_reg;
  reg [LINES-1:0] pair_reg;
  reg [LINES-1:0] skip_reg;
  reg [LINES-1:0] jump_reg;
  reg [LINES*PTAG_W-1:0] ptag_reg;
  reg [LINES*OFF_W-1:0] start_reg;
  reg [LINES*OFF_W-1:0] end_reg;
  reg [LINES*WAY_W-1:0] link_reg;
  reg [WAY_W-1:0] victim_reg;

  // A block filled after a straddle starts one parcel in, so its micro-ops also serve a
  // block that starts at parcel 1 of the window, such as the target of a redirect.
  localparam [OFF_W-1:0] SECOND_PARCEL = 1;

  `include "hf_uc_set.vh"

  // lookup
  wire [ SET_W-1:0] lk_set = uc_set(lk_va[SET_W+`HF_WIN_OFF_W-1:2]);
  wire [PTAG_W-1:0] lk_ptag = partial_tag(lk_va[VA_W-1:`HF_WIN_OFF_W+SET_W]);
  reg  [  WAYS-1:0] lk_match;
  reg  [ WAY_W-1:0] lk_first;
  reg               lk_first_pair;
  reg  [ WAY_W-1:0] lk_first_link;

  always @* begin : lookup
    integer w;
    reg [INDEX_W-1:0] e;
    lk_first = {WAY_W{1'b0}};
    lk_first_pair = 1'b0;
    lk_first_link = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      e = line_index(lk_set, w[WAY_W-1:0]);
      lk_match[w] = valid_reg[e] && !tail_reg[e] && ptag_reg[PTAG_W*e+:PTAG_W] == lk_ptag &&
          (start_reg[OFF_W*e+:OFF_W] == lk_va[OFF_W:1] || (skip_reg[e] && start_reg[OFF_W*e+:OFF_W] == {OFF_W{1'b0}} &&
          lk_va[OFF_W:1] == SECOND_PARCEL)) &&
          (end_reg[OFF_W*e+:OFF_W] >= lk_end || jump_reg[e]);
      if (lk_match[w]) begin
        lk_first = w[WAY_W-1:0];
        lk_first_pair = pair_reg[e];
        lk_first_link = link_reg[WAY_W*e+:WAY_W];
      end
    end
  end

  assign lk_hit = enable && |lk_match;
  assign lk_way = lk_first;
  assign lk_pair = lk_first_pair;
  assign lk_pair_way = lk_first_link;

  `include "hf_ftq_ptr.vh"

  // a backend mispredict keeps the fill of the block it names
  function automatic named;
    input [`HF_FTQ_PTR_W-1:0] ptr;
    begin
      named = redirect_valid && (redirect_all || younger(ptr, redirect_ptr) ||
                                 (ptr == redirect_ptr && !redirect_mispred));
    end
  endfunction

  // The fill request is registered before it fans out into the tag state of its set,
  // and the fill is done from the register in the next cycle.
  reg req_valid_reg;
  reg [`HF_FTQ_PTR_W-1:0] req_ptr_reg;
  reg [VA_W-1:0] req_va_reg;
  reg [`HF_UC_BLOCK_UOPS-1:0] req_mask_reg;
  reg [`HF_UC_BLOCK_UOPS*SLOT_W-1:0] req_uops_reg;
  reg [OFF_W-1:0] req_end_reg;
  reg req_skip_reg;
  reg req_dangle_reg;
  reg [PARCELS-1:0] req_cfi_end_reg;
  reg req_jal_valid_reg;
  reg [OFF_W-1:0] req_jal_end_reg;
  reg [SETS-1:0] req_set_hot_reg;
  // write address of the data macros only, so that their address pins do not load the
  // set compare of the victim choice
  reg [SET_W-1:0] write_set_reg;
  reg [PTAG_W-1:0] req_ptag_reg;
  reg [ASID_W+3:0] req_context_reg;
  wire unused_req = req_va_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= fill_valid && enable && !inv_all && !fence_hold && !named(fill_ptr);
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      req_ptr_reg <= fill_ptr;
      req_va_reg <= fill_va;
      req_mask_reg <= fill_mask;
      req_uops_reg <= fill_uops;
      req_end_reg <= fill_end;
      req_skip_reg <= fill_skip;
      req_dangle_reg <= fill_dangle;
      req_cfi_end_reg <= fill_cfi_end;
      req_jal_valid_reg <= fill_jal_valid;
      req_jal_end_reg <= fill_jal_end;
      req_set_hot_reg <= {{(SETS - 1) {1'b0}}, 1'b1} << uc_set(fill_va[SET_W+`HF_WIN_OFF_W-1:2]);
      write_set_reg <= uc_set(fill_va[SET_W+`HF_WIN_OFF_W-1:2]);
      req_ptag_reg <= partial_tag(fill_va[VA_W-1:`HF_WIN_OFF_W+SET_W]);
      req_context_reg <= context_bits;
    end
  end

  // fill victims: lines of the same block are replaced, then free ways, then round robin
  wire [SET_W-1:0] fill_set = uc_set(req_va_reg[SET_W+`HF_WIN_OFF_W-1:2]);
  wire [PTAG_W-1:0] fill_ptag = req_ptag_reg;
  wire fill_two = |req_mask_reg[`HF_UC_BLOCK_UOPS-1:LINE_UOPS];

  // A line that ends at a JAL or CALL serves a block predicted past that end, because the
  // delivery stage ends the block at the jump and redirects as predecode would.
  wire fill_jump = req_jal_valid_reg && req_jal_end_reg == req_end_reg && !req_dangle_reg;
  // tag state of the fill's set, selected by the one-hot set of the request
  reg [WAYS-1:0] set_valid;
  reg [WAYS-1:0] set_tail;
  reg [WAYS-1:0] set_pair;
  reg [WAYS-1:0] set_skip;
  reg [WAYS-1:0] set_jump;
  reg [WAYS*WAY_W-1:0] set_link;
  reg [WAYS*PTAG_W-1:0] set_ptag;
  reg [WAYS*OFF_W-1:0] set_start;
  reg [WAYS*OFF_W-1:0] set_end;

  always @* begin : set_read
    integer w;
    integer t;
    reg [INDEX_W-1:0] e;
    set_link  = {WAYS * WAY_W{1'b0}};
    set_ptag  = {WAYS * PTAG_W{1'b0}};
    set_start = {WAYS * OFF_W{1'b0}};
    set_end   = {WAYS * OFF_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      set_valid[w] = |(valid_reg[SETS*w+:SETS] & req_set_hot_reg);
      set_tail[w]  = |(tail_reg[SETS*w+:SETS] & req_set_hot_reg);
      set_pair[w]  = |(pair_reg[SETS*w+:SETS] & req_set_hot_reg);
      set_skip[w]  = |(skip_reg[SETS*w+:SETS] & req_set_hot_reg);
      set_jump[w]  = |(jump_reg[SETS*w+:SETS] & req_set_hot_reg);
      for (t = 0; t < SETS; t = t + 1) begin
        e = line_index(t[SET_W-1:0], w[WAY_W-1:0]);
        set_link[WAY_W*w+:WAY_W] = set_link[WAY_W*w+:WAY_W] |
            ({WAY_W{req_set_hot_reg[t]}} & link_reg[WAY_W*e+:WAY_W]);
        set_ptag[PTAG_W*w+:PTAG_W] = set_ptag[PTAG_W*w+:PTAG_W] |
            ({PTAG_W{req_set_hot_reg[t]}} & ptag_reg[PTAG_W*e+:PTAG_W]);
        set_start[OFF_W*w+:OFF_W] = set_start[OFF_W*w+:OFF_W] |
            ({OFF_W{req_set_hot_reg[t]}} & start_reg[OFF_W*e+:OFF_W]);
        set_end[OFF_W*w+:OFF_W] = set_end[OFF_W*w+:OFF_W] |
            ({OFF_W{req_set_hot_reg[t]}} & end_reg[OFF_W*e+:OFF_W]);
      end
    end
  end

  // ways of the fill's set that IF1 reads in the write cycle
  reg [WAYS-1:0] read_ways;

  always @* begin : ways_read
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      read_ways[w] = rd_valid && rd_set == fill_set &&
          (rd_way == w[WAY_W-1:0] || (rd_pair && rd_pair_way == w[WAY_W-1:0]));
    end
  end

  reg [WAYS-1:0] same;
  reg [WAYS-1:0] held;
  reg [WAYS-1:0] replaceable;

  // A line of the same block that ends at or beyond the fill's end, with the same skip
  // flag, already serves every lookup the fill would, so the fill is dropped. Rewriting
  // it would fail the reads of a loop that runs from it.
  always @* begin : victims
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      same[w] = set_valid[w] && !set_tail[w] && set_ptag[PTAG_W*w+:PTAG_W] == fill_ptag &&
          set_start[OFF_W*w+:OFF_W] == req_va_reg[OFF_W:1];
      held[w] = same[w] && set_skip[w] == req_skip_reg &&
          (set_end[OFF_W*w+:OFF_W] >= req_end_reg || set_jump[w]);
    end
    for (w = 0; w < WAYS; w = w + 1) begin
      replaceable[w] = !set_valid[w] || same[w] || (set_pair[w] && same[set_link[WAY_W*w+:WAY_W]]);
    end
  end

  // partner of each way's line, one-hot
  reg [WAYS-1:0] partner_hot[0:WAYS-1];

  always @* begin : partners
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      partner_hot[w] = {{(WAYS - 1) {1'b0}}, set_valid[w] && set_pair[w]} <<
          set_link[WAY_W*w+:WAY_W];
    end
  end

  // The victim choice is kept in one-hot form from the ways read to the write enables,
  // because the read port inputs arrive late in the cycle.
  wire [ WAYS-1:0] free = replaceable & ~read_ways;
  wire [ WAYS-1:0] victim_hot = {{(WAYS - 1) {1'b0}}, 1'b1} << victim_reg;
  wire [ WAYS-1:0] next_hot = {victim_hot[WAYS-2:0], victim_hot[WAYS-1]};
  wire [WAY_W-1:0] victim_next = victim_reg == LAST_WAY ? {WAY_W{1'b0}} : victim_reg + 1'b1;
  reg  [ WAYS-1:0] first_hot;
  reg  [ WAYS-1:0] second_hot;

  always @* begin : free_order
    integer w;
    reg [WAYS-1:0] below;
    reg [WAYS-1:0] rest_below;
    below = {WAYS{1'b0}};
    rest_below = {WAYS{1'b0}};
    for (w = 1; w < WAYS; w = w + 1) begin
      below[w] = below[w-1] || free[w-1];
    end
    first_hot = free & ~below;
    for (w = 1; w < WAYS; w = w + 1) begin
      rest_below[w] = rest_below[w-1] || (free[w-1] && below[w-1]);
    end
    second_hot = free & below & ~rest_below;
  end

  wire free_any = |free;
  wire free_two = |second_hot;
  wire [WAYS-1:0] head_hot = free_any ? first_hot : victim_hot;
  wire [WAYS-1:0] spare_hot = |(victim_hot & head_hot) ? next_hot : victim_hot;
  wire [WAYS-1:0] tail_hot = free_two ? second_hot : spare_hot;
  wire [WAYS-1:0] tail_written = {WAYS{fill_two}} & tail_hot;
  wire evict = !free_any || (fill_two && !free_two);

  reg [WAY_W-1:0] head_way;
  reg [WAY_W-1:0] tail_way;

  always @* begin : way_numbers
    integer w;
    head_way = {WAY_W{1'b0}};
    tail_way = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      head_way = head_way | ({WAY_W{head_hot[w]}} & w[WAY_W-1:0]);
      tail_way = tail_way | ({WAY_W{tail_hot[w]}} & w[WAY_W-1:0]);
    end
  end

  // The data macros leave a read undefined when its row is written in that cycle, so a
  // fill never writes a way that IF1 reads. Free ways exclude them, and a fill whose
  // round-robin victim is read is dropped and moves the pointer on. The check uses the
  // pointer, not the late victim choice, and may drop a fill whose second victim was free.
  wire victim_read = |(read_ways & victim_hot);
  wire next_read = |(read_ways & next_hot);
  wire evict_read = evict && (victim_read || (fill_two && next_read));

  // a redirect of the request or the write cycle cancels the fill
  wire fill_live = req_valid_reg && enable && !inv_all && !fence_hold && !named(req_ptr_reg);
  wire fill_new = fill_live && !(|held);
  wire do_fill = fill_new && !evict_read;

  // ways of the set written and cleared by this fill, where a replaced line that was half
  // of a pair takes its partner with it
  reg [WAYS-1:0] clear_ways;

  always @* begin : fill_ways
    integer w;
    clear_ways = {WAYS{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      clear_ways[w] = same[w] || (set_pair[w] && same[set_link[WAY_W*w+:WAY_W]]);
    end
    for (w = 0; w < WAYS; w = w + 1) begin
      clear_ways = clear_ways | ({WAYS{head_hot[w] || tail_written[w]}} & partner_hot[w]);
    end
  end

  wire [ WAYS-1:0] write_ways = {WAYS{do_fill}} & (head_hot | tail_written);
  reg  [LINES-1:0] clear_lines;
  reg  [LINES-1:0] write_lines;

  always @* begin : fill_lines
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      clear_lines[SETS*w+:SETS] = {SETS{clear_ways[w]}} & req_set_hot_reg;
      write_lines[SETS*w+:SETS] = {SETS{write_ways[w]}} & req_set_hot_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || inv_all) begin
      valid_reg  <= {LINES{1'b0}};
      victim_reg <= {WAY_W{1'b0}};
    end else if (do_fill) begin
      valid_reg <= (valid_reg & ~clear_lines) | write_lines;
      if (evict) begin
        victim_reg <= victim_next;
      end
    end else if (fill_new) begin
      victim_reg <= victim_next;
    end
  end

  always @(posedge clk) begin : tag_write
    integer w;
    integer t;
    reg [INDEX_W-1:0] e;
    for (w = 0; w < WAYS; w = w + 1) begin
      for (t = 0; t < SETS; t = t + 1) begin
        e = line_index(t[SET_W-1:0], w[WAY_W-1:0]);
        if (write_lines[e]) begin
          tail_reg[e] <= !head_hot[w];
          pair_reg[e] <= fill_two;
          ptag_reg[PTAG_W*e+:PTAG_W] <= fill_ptag;
          start_reg[OFF_W*e+:OFF_W] <= req_va_reg[OFF_W:1];
          skip_reg[e] <= req_skip_reg;
          end_reg[OFF_W*e+:OFF_W] <= req_end_reg;
          jump_reg[e] <= fill_jump;
          link_reg[WAY_W*e+:WAY_W] <= head_hot[w] ? tail_way : head_way;
        end
      end
    end
  end

  // line images
  wire [TAG_W-1:0] fill_tag = {req_context_reg, req_va_reg[VA_W-1:`HF_WIN_OFF_W]};
  wire [LINE_W-L_END-1:0] fill_meta = {
    req_jal_end_reg, req_jal_valid_reg, req_cfi_end_reg, req_dangle_reg, req_skip_reg, req_end_reg
  };
  wire [LINE_W-1:0] head_image = {
    fill_meta,
    req_uops_reg[0+:LINE_UOPS*SLOT_W],
    req_mask_reg[0+:LINE_UOPS],
    fill_two,
    1'b0,
    req_va_reg[OFF_W:1],
    fill_tag
  };
  wire [LINE_W-1:0] tail_image = {
    fill_meta,
    req_uops_reg[LINE_UOPS*SLOT_W+:LINE_UOPS*SLOT_W],
    req_mask_reg[LINE_UOPS+:LINE_UOPS],
    fill_two,
    1'b1,
    req_va_reg[OFF_W:1],
    fill_tag
  };

  // data ways, one read and one write port each
  reg [WAYS-1:0] read_head_hot_reg;
  reg [WAYS-1:0] read_tail_hot_reg;
  reg read_pair_reg;
  reg read_valid_reg;
  wire [LINE_W-1:0] way_data[0:WAYS-1];

  always @(posedge clk) begin
    if (rd_valid) begin
      read_head_hot_reg <= {{(WAYS - 1) {1'b0}}, 1'b1} << rd_way;
      read_tail_hot_reg <= {{(WAYS - 1) {1'b0}}, 1'b1} << rd_pair_way;
      read_pair_reg <= rd_pair;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= rd_valid;
    end
  end

  wire cmp_valid = read_valid_reg;

  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_way
      wire read_this = rd_valid && (rd_way == g || (rd_pair && rd_pair_way == g));

      // The read address of a way is held at zero while the way is not read. This keeps
      // the macros of idle ways still and gives each bit of rd_set one gate per way
      // instead of the address pins of every macro.
      wire [SET_W-1:0] read_set = {SET_W{read_this}} & rd_set;

      hf_ram_1r1w #(
          .DEPTH (SETS),
          .WIDTH (LINE_W),
          .ADDR_W(SET_W)
      ) u_data (
          .clk(clk),
          .re(read_this),
          .raddr(read_set),
          .rdata(way_data[g]),
          .we(write_ways[g]),
          .waddr(write_set_reg),
          .wdata(head_hot[g] ? head_image : tail_image)
      );
    end
  endgenerate

  // full check of the line or pair read in the previous cycle
  // line select of the ways read, one-hot
  reg [LINE_W-1:0] head_data;
  reg [LINE_W-1:0] tail_data;

  always @* begin : line_select
    integer w;
    head_data = {LINE_W{1'b0}};
    tail_data = {LINE_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      head_data = head_data | ({LINE_W{read_head_hot_reg[w]}} & way_data[w]);
      tail_data = tail_data | ({LINE_W{read_tail_hot_reg[w]}} & way_data[w]);
    end
  end
  wire [TAG_W-1:0] cmp_tag = full_tag(cmp_va[VA_W-1:`HF_WIN_OFF_W]);
  wire head_exact = head_data[L_START+:OFF_W] == cmp_va[OFF_W:1];
  wire head_after = head_data[L_SKIP] && head_data[L_START+:OFF_W] == {OFF_W{1'b0}} &&
      cmp_va[OFF_W:1] == SECOND_PARCEL;
  wire head_ok = head_data[L_TAG+:TAG_W] == cmp_tag && (head_exact || head_after) &&
      !head_data[L_PART] && head_data[L_PAIR] == read_pair_reg;
  wire tail_ok = tail_data[L_TAG+:TAG_W] == cmp_tag &&
      tail_data[L_START+:OFF_W] == head_data[L_START+:OFF_W] &&
      tail_data[L_PART];

  assign cmp_ok = cmp_valid && head_ok && (!read_pair_reg || tail_ok);
  assign cmp_mask = {
    read_pair_reg ? tail_data[L_MASK+:LINE_UOPS] : {LINE_UOPS{1'b0}}, head_data[L_MASK+:LINE_UOPS]
  };
  assign cmp_uops = {tail_data[L_SLOTS+:LINE_UOPS*SLOT_W], head_data[L_SLOTS+:LINE_UOPS*SLOT_W]};
  assign cmp_end = head_data[L_END+:OFF_W];
  assign cmp_skip = head_data[L_SKIP] && head_exact;
  assign cmp_dangle = head_data[L_DANGLE];
  assign cmp_cfi_end = head_data[L_CFI_END+:PARCELS];
  assign cmp_jal_valid = head_data[L_JAL_VALID];
  assign cmp_jal_end = head_data[L_JAL_END+:OFF_W];

  assign ev_fill = do_fill;

endmodule
