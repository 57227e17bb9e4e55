`include "hf_defs.vh"

module hf_uopc_fill (
    input wire clk,
    input wire rst_n,
    input wire rd_valid,
    input wire rd_all,
    input wire rd_keep,
    input wire rd_flush_self,
    input wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    input wire rd_mispred,
    input wire fence_hold,
    input wire inv_all,
    input wire empty_valid,
    input wire empty_dropped,
    input wire [`HF_FTQ_PTR_W-1:0] empty_ptr,
    input wire [`HF_VA_W-1:0] empty_va,
    input wire [`HF_DEC_W-1:0] lane_valid,
    input wire [`HF_DEC_W*`HF_UOP_W-1:0] lane_uop,
    input wire [`HF_DEC_W-1:0] lane_last,
    input wire [`HF_DEC_W*`HF_OFF_W-1:0] lane_start,
    output wire fill_valid,
    output wire [`HF_FTQ_PTR_W-1:0] fill_ptr,
    output wire [`HF_VA_W-1:0] fill_va,
    output wire [`HF_UC_BLOCK_UOPS-1:0] fill_mask,
    output wire [`HF_UC_BLOCK_UOPS*`HF_UC_SLOT_W-1:0] fill_uops,
    output wire [`HF_OFF_W-1:0] fill_end,
    output wire fill_skip,
    output wire fill_dangle,
    output wire [`HF_PARCELS-1:0] fill_cfi_end,
    output wire fill_jal_valid,
    output wire [`HF_OFF_W-1:0] fill_jal_end
);

  localparam LANES = `HF_DEC_W;
  localparam SLOTS = `HF_UC_BLOCK_UOPS;
  localparam SLOT_W = `HF_UC_SLOT_W;
  localparam UOP_W = `HF_UOP_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam CNT_W = `HF_UC_CNT_W;
  localparam PARCELS = `HF_PARCELS;
  localparam BASE_W = VA_W - `HF_WIN_OFF_W;
  localparam FTQ_LSB = `HF_UOP_FTQ_LSB;
  localparam COLLECTORS = 2;

  `include "hf_ftq_ptr.vh"

  // A backend mispredict rewrites the block it names to end at the mispredicted
  // instruction, and the micro-ops decoded for that block stay valid, so the block is
  // still filled. Any other redirect stops the fill of the block it names.
  function automatic discarded;
    input [PTR_W-1:0] ptr;
    begin
      discarded = rd_valid && (rd_all || younger(ptr, rd_ptr) ||
                               (ptr == rd_ptr && (!rd_keep || (rd_flush_self && !rd_mispred))));
    end
  endfunction

  function automatic named;
    input [PTR_W-1:0] ptr;
    begin
      named = rd_valid && ptr == rd_ptr && !rd_mispred;
    end
  endfunction

  // D2: the decoded lanes are registered before collection, with the redirect of their
  // D1 cycle that names their block
  reg [LANES-1:0] d2_valid_reg;
  reg [LANES-1:0] d2_named_reg;
  reg [UOP_W-1:0] d2_lane_reg[0:LANES-1];
  wire [LANES*UOP_W-1:0] d2_uop;
  reg [LANES-1:0] d2_last_reg;
  reg [LANES*OFF_W-1:0] d2_start_reg;
  reg [LANES-1:0] d1_named;

  always @(posedge clk) begin
    if (!rst_n || fence_hold || inv_all) begin
      d2_valid_reg <= {LANES{1'b0}};
    end else begin
      d2_valid_reg <= lane_valid;
    end
  end

  always @(posedge clk) begin
    if (|lane_valid) begin
      d2_named_reg <= d1_named;
      d2_last_reg  <= lane_last;
      d2_start_reg <= lane_start;
    end
  end

  genvar gd;
  generate
    for (gd = 0; gd < LANES; gd = gd + 1) begin : g_d2
      always @(posedge clk) begin
        if (|lane_valid) begin
          d2_lane_reg[gd] <= lane_uop[UOP_W*gd+:UOP_W];
        end
      end

      assign d2_uop[UOP_W*gd+:UOP_W] = d2_lane_reg[gd];
    end
  endgenerate

  // lanes of this group by block: a prefix continuing or starting one block, then one new block
  wire [PTR_W-1:0] lane_ptr[0:LANES-1];
  wire [SLOT_W-1:0] lane_slot[0:LANES-1];
  wire [LANES-1:0] unused_lane;
  reg [LANES-1:0] held_first;
  reg [LANES-1:0] held_second;
  reg second_held;
  reg [3:0] second_lo;

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      wire [UOP_W-1:0] uop = d2_uop[UOP_W*gl+:UOP_W];

      // stored form: window parcel, then the micro-op without pc, ftq and pred_taken
      assign lane_ptr[gl] = uop[FTQ_LSB+:PTR_W];
      assign lane_slot[gl] = {
        uop[UOP_W-1:`HF_UOP_PRED_TAKEN+1], uop[`HF_UOP_PRED_TAKEN-1:`HF_UOP_OP_LSB], uop[OFF_W:1]
      };
      assign unused_lane[gl] = uop[`HF_UOP_PRED_TAKEN] ^ uop[0] ^ (^uop[VA_W-1:`HF_WIN_OFF_W]);
    end
  endgenerate

  always @* begin : lane_redirect
    integer k;
    for (k = 0; k < LANES; k = k + 1) begin
      d1_named[k] = named(lane_uop[UOP_W*k+FTQ_LSB+:PTR_W]);
    end
  end

  always @* begin : split
    integer k;
    held_first  = {LANES{1'b0}};
    held_second = {LANES{1'b0}};
    second_held = 1'b0;
    second_lo   = LANES[3:0];
    for (k = 0; k < LANES; k = k + 1) begin
      if (d2_valid_reg[k] && lane_ptr[k] == lane_ptr[0]) begin
        held_first[k] = 1'b1;
      end else if (d2_valid_reg[k]) begin
        held_second[k] = 1'b1;
        if (!second_held) begin
          second_lo = k[3:0];
        end
        second_held = 1'b1;
      end
    end
  end

  // a redirect of the D2 cycle drops a block's lanes, and the second block with the first
  wire first_drop = discarded(lane_ptr[0]);
  wire second_drop = discarded(lane_ptr[second_lo[2:0]]);
  wire first_any = d2_valid_reg[0] && !first_drop;
  wire second_any = second_held && !second_drop;
  wire [LANES-1:0] in_first = first_drop ? {LANES{1'b0}} : held_first;
  wire [LANES-1:0] in_second = second_drop ? {LANES{1'b0}} : held_second;
  wire first_last = |(in_first & d2_last_reg);
  wire second_last = |(in_second & d2_last_reg);

  // collector state
  reg [COLLECTORS-1:0] busy_reg;
  reg [COLLECTORS-1:0] done_reg;
  reg [COLLECTORS-1:0] bad_reg;
  reg [PTR_W-1:0] ptr_reg[0:COLLECTORS-1];
  reg [BASE_W-1:0] base_reg[0:COLLECTORS-1];
  reg [OFF_W-1:0] start_reg[0:COLLECTORS-1];
  reg [CNT_W-1:0] count_reg[0:COLLECTORS-1];
  reg [SLOTS*SLOT_W-1:0] uops_reg[0:COLLECTORS-1];
  reg [OFF_W-1:0] end_reg[0:COLLECTORS-1];
  reg [COLLECTORS-1:0] skip_reg;
  reg [COLLECTORS-1:0] dangle_reg;
  reg [PARCELS-1:0] cfi_end_reg[0:COLLECTORS-1];
  reg [COLLECTORS-1:0] jal_valid_reg;
  reg [OFF_W-1:0] jal_end_reg[0:COLLECTORS-1];

  // block in progress, tracked even when it has no collector
  reg open_reg;
  reg [PTR_W-1:0] open_ptr_reg;
  reg open_has_reg;
  reg open_index_reg;

  // redirects and fences end collection
  reg [COLLECTORS-1:0] abort;
  always @* begin : abort_scan
    integer c;
    for (c = 0; c < COLLECTORS; c = c + 1) begin
      abort[c] = discarded(ptr_reg[c]) || named(ptr_reg[c]);
    end
  end

  // write port: one finished block per cycle
  wire write_index = !done_reg[0];
  wire write_now = |done_reg;

  // A block that holds no micro-op (the block after a straddling transfer that ends at
  // parcel 0) waits here for a cycle in which no collector writes. A second one that
  // comes while it waits is not filled. The drop broadcast of the capture cycle is late,
  // so it only decides the valid bit.
  reg empty_reg;
  reg [PTR_W-1:0] empty_ptr_reg;
  reg [BASE_W-1:0] empty_base_reg;
  wire empty_write = empty_reg && !write_now;
  wire empty_load = empty_valid && (!empty_reg || empty_write);
  wire empty_cancel = discarded(empty_ptr_reg) || named(empty_ptr_reg);

  always @(posedge clk) begin
    if (!rst_n || fence_hold || inv_all) begin
      empty_reg <= 1'b0;
    end else if (empty_load) begin
      empty_reg <= !empty_dropped;
    end else if (empty_write || empty_cancel) begin
      empty_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (empty_load) begin
      empty_ptr_reg  <= empty_ptr;
      empty_base_reg <= empty_va[VA_W-1:`HF_WIN_OFF_W];
    end
  end

  wire unused_empty_va = ^empty_va[`HF_WIN_OFF_W-1:0];

  // A redirect or fence in the write cycle cancels the write in the cache, so that the
  // write request leaves flops only. An empty block's line starts at parcel 0 with the
  // skip flag, ends at parcel 0 and holds nothing.
  assign fill_valid = write_now ? !bad_reg[write_index] : empty_reg;
  assign fill_ptr = write_now ? ptr_reg[write_index] : empty_ptr_reg;
  assign fill_va = write_now ? {base_reg[write_index], start_reg[write_index], 1'b0} :
      {empty_base_reg, {OFF_W{1'b0}}, 1'b0};
  assign fill_uops = uops_reg[write_index];
  assign fill_end = write_now ? end_reg[write_index] : {OFF_W{1'b0}};
  assign fill_skip = !write_now || skip_reg[write_index];
  assign fill_dangle = write_now && dangle_reg[write_index];
  assign fill_cfi_end = write_now ? cfi_end_reg[write_index] : {PARCELS{1'b0}};
  assign fill_jal_valid = write_now && jal_valid_reg[write_index];
  assign fill_jal_end = jal_end_reg[write_index];

  reg [SLOTS-1:0] mask_out;
  always @* begin : mask_build
    integer k;
    for (k = 0; k < SLOTS; k = k + 1) begin
      mask_out[k] = write_now && k < count_reg[write_index];
    end
  end
  assign fill_mask = mask_out;

  // collector choice
  wire [COLLECTORS-1:0] avail = ~busy_reg | (done_reg & (write_index ? 2'b10 : 2'b01));
  wire continues = open_reg && first_any && lane_ptr[0] == open_ptr_reg;
  wire first_new = first_any && !continues;

  // lanes of a block that a redirect in this cycle rewrites are not collected
  wire first_named = named(lane_ptr[0]) || d2_named_reg[0];
  wire second_named = named(lane_ptr[second_lo[2:0]]) || d2_named_reg[second_lo[2:0]];
  wire first_has = !first_named && (continues ? open_has_reg : |avail);
  wire first_index = continues ? open_index_reg : !avail[0];
  wire [COLLECTORS-1:0] avail_second = avail & ~((first_new && first_has) ?
      (first_index ? 2'b10 : 2'b01) : 2'b00);
  wire second_has = second_any && !second_named && |avail_second;
  wire second_index = !avail_second[0];

  // segment contents per collector
  reg [COLLECTORS-1:0] load;
  reg [COLLECTORS-1:0] seg_new;
  reg [COLLECTORS-1:0] seg_last;
  reg [LANES-1:0] seg_lanes[0:COLLECTORS-1];
  reg [3:0] seg_lo[0:COLLECTORS-1];

  always @* begin : route
    integer c;
    for (c = 0; c < COLLECTORS; c = c + 1) begin
      load[c] = 1'b0;
      seg_new[c] = 1'b0;
      seg_last[c] = 1'b0;
      seg_lanes[c] = {LANES{1'b0}};
      seg_lo[c] = 4'd0;
      if (first_any && first_has && first_index == c[0]) begin
        load[c] = 1'b1;
        seg_new[c] = first_new;
        seg_last[c] = first_last;
        seg_lanes[c] = in_first;
      end
      if (second_has && second_index == c[0]) begin
        load[c] = 1'b1;
        seg_new[c] = 1'b1;
        seg_last[c] = second_last;
        seg_lanes[c] = in_second;
        seg_lo[c] = second_lo;
      end
    end
  end

  wire open_dropped = discarded(open_ptr_reg);

  // new slot images and block facts
  reg [SLOTS*SLOT_W-1:0] uops_next[0:COLLECTORS-1];
  reg [CNT_W-1:0] count_next[0:COLLECTORS-1];
  reg [PARCELS-1:0] cfi_end_next[0:COLLECTORS-1];
  reg [COLLECTORS-1:0] jal_valid_next;
  reg [OFF_W-1:0] jal_end_next[0:COLLECTORS-1];
  reg [COLLECTORS-1:0] bad_next;
  reg [OFF_W-1:0] end_next[0:COLLECTORS-1];
  reg [COLLECTORS-1:0] dangle_next;
  reg [COLLECTORS-1:0] skip_next;
  reg [OFF_W-1:0] start_next[0:COLLECTORS-1];
  reg [BASE_W-1:0] base_next[0:COLLECTORS-1];

  always @* begin : append
    integer c;
    integer j;
    integer k;
    reg [CNT_W-1:0] position;
    reg [OFF_W-1:0] parcel;
    reg [4:0] last_parcel;
    reg [CFI_W-1:0] kind;
    reg [OFF_W-1:0] first_start;
    reg [CNT_W-1:0] first_count;
    position = {CNT_W{1'b0}};
    first_count = {CNT_W{1'b0}};
    parcel = {OFF_W{1'b0}};
    last_parcel = 5'd0;
    kind = `HF_CFI_NONE;
    first_start = {OFF_W{1'b0}};
    for (c = 0; c < COLLECTORS; c = c + 1) begin
      uops_next[c] = uops_reg[c];
      count_next[c] = seg_new[c] ? {CNT_W{1'b0}} : count_reg[c];
      cfi_end_next[c] = seg_new[c] ? {PARCELS{1'b0}} : cfi_end_reg[c];
      jal_valid_next[c] = seg_new[c] ? 1'b0 : jal_valid_reg[c];
      jal_end_next[c] = jal_end_reg[c];
      bad_next[c] = seg_new[c] ? 1'b0 : bad_reg[c];
      end_next[c] = end_reg[c];
      dangle_next[c] = seg_new[c] ? 1'b0 : dangle_reg[c];
      skip_next[c] = skip_reg[c];
      start_next[c] = start_reg[c];
      base_next[c] = base_reg[c];
      if (seg_new[c]) begin
        first_start   = d2_start_reg[OFF_W*seg_lo[c]+:OFF_W];
        start_next[c] = first_start;
        base_next[c]  = d2_uop[UOP_W*seg_lo[c]+`HF_WIN_OFF_W+:BASE_W];
        skip_next[c]  = d2_uop[UOP_W*seg_lo[c]+1+:OFF_W] != first_start;
      end
      first_count = count_next[c];
      for (k = 0; k < LANES; k = k + 1) begin
        if (seg_lanes[c][k]) begin
          position = first_count + k[CNT_W-1:0] - {1'b0, seg_lo[c]};
          parcel = d2_uop[UOP_W*k+1+:OFF_W];
          last_parcel = {1'b0, parcel} + {4'd0, !d2_uop[UOP_W*k+`HF_UOP_RVC]};
          kind = d2_uop[UOP_W*k+`HF_UOP_CFI_LSB+:CFI_W];
          for (j = 0; j < SLOTS; j = j + 1) begin
            if (position == j[CNT_W-1:0]) begin
              uops_next[c][SLOT_W*j+:SLOT_W] = lane_slot[k];
            end
          end
          if (position == SLOTS[CNT_W-1:0] || d2_uop[UOP_W*k+`HF_UOP_XCPT]) begin
            bad_next[c] = 1'b1;
          end
          count_next[c] = position + 1'b1;
          if (kind != `HF_CFI_NONE && !last_parcel[4]) begin
            cfi_end_next[c][last_parcel[OFF_W-1:0]] = 1'b1;
          end
          if ((kind == `HF_CFI_JAL || kind == `HF_CFI_CALL) && !last_parcel[4] &&
              !jal_valid_next[c]) begin
            jal_valid_next[c] = 1'b1;
            jal_end_next[c]   = last_parcel[OFF_W-1:0];
          end
          end_next[c] = last_parcel[4] ? {OFF_W{1'b1}} : last_parcel[OFF_W-1:0];
          dangle_next[c] = last_parcel[4];
        end
      end
    end
  end

  // collector valid and done flags
  wire [COLLECTORS-1:0] wrote = write_now ? (write_index ? 2'b10 : 2'b01) : 2'b00;

  // a block that ends without a last lane (its end was cut after issue) frees its collector
  wire [COLLECTORS-1:0] orphan = (first_new && open_reg && open_has_reg) ?
      (open_index_reg ? 2'b10 : 2'b01) : 2'b00;

  always @(posedge clk) begin : flags
    integer c;
    if (!rst_n || fence_hold || inv_all) begin
      busy_reg <= {COLLECTORS{1'b0}};
      done_reg <= {COLLECTORS{1'b0}};
      open_reg <= 1'b0;
      open_has_reg <= 1'b0;
    end else begin
      for (c = 0; c < COLLECTORS; c = c + 1) begin
        if (load[c]) begin
          busy_reg[c] <= 1'b1;
          done_reg[c] <= seg_last[c];
        end else if (wrote[c] || abort[c] || orphan[c]) begin
          busy_reg[c] <= 1'b0;
          done_reg[c] <= 1'b0;
        end
      end
      if (second_any) begin
        open_reg <= !second_last;
        open_ptr_reg <= lane_ptr[second_lo[2:0]];
        open_has_reg <= second_has;
        open_index_reg <= second_index;
      end else if (first_any) begin
        open_reg <= !first_last;
        open_ptr_reg <= lane_ptr[0];
        open_has_reg <= first_has;
        open_index_reg <= first_index;
      end else begin
        open_has_reg <= open_has_reg && !abort[open_index_reg];
        open_reg <= open_reg && !open_dropped;
      end
    end
  end

  always @(posedge clk) begin : contents
    integer c;
    for (c = 0; c < COLLECTORS; c = c + 1) begin
      if (load[c]) begin
        if (seg_new[c]) begin
          ptr_reg[c] <= lane_ptr[seg_lo[c][2:0]];
        end
        base_reg[c] <= base_next[c];
        start_reg[c] <= start_next[c];
        count_reg[c] <= count_next[c];
        uops_reg[c] <= uops_next[c];
        end_reg[c] <= end_next[c];
        skip_reg[c] <= skip_next[c];
        dangle_reg[c] <= dangle_next[c];
        cfi_end_reg[c] <= cfi_end_next[c];
        jal_valid_reg[c] <= jal_valid_next[c];
        jal_end_reg[c] <= jal_end_next[c];
        bad_reg[c] <= bad_next[c];
      end
    end
  end

endmodule
