`include "hf_defs.vh"

module hf_btb (
    input wire clk,
    input wire rst_n,
    input wire sweep_valid,
    input wire [9:0] sweep_idx,
    input wire req_valid,
    input wire [`HF_VA_W-1:0] req_pc,
    output wire resp_hit,
    output wire [1:0] resp_way,
    output wire [`HF_BTB_SLOTS-1:0] resp_slot_valid,
    output wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] resp_slot_off,
    output wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] resp_slot_cfi,
    output wire [`HF_BTB_SLOTS-1:0] resp_slot_rvc,
    output wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] resp_slot_target,
    output wire [`HF_BTB_SLOTS-1:0] resp_slot_tway_valid,
    output wire [`HF_BTB_SLOTS*2-1:0] resp_slot_tway,
    output wire resp_ft_way_valid,
    output wire [1:0] resp_ft_way,
    output wire resp_cut,
    output wire [`HF_BTB_META_W-1:0] resp_meta,
    input wire upd_valid,
    input wire [`HF_VA_W-1:0] upd_pc,
    input wire [`HF_OFF_W-1:0] upd_end,
    input wire upd_taken,
    input wire [`HF_VA_W-1:0] upd_target,
    input wire [`HF_BTB_SLOTS-1:0] upd_pd_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] upd_pd_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] upd_pd_cfi,
    input wire [`HF_BTB_SLOTS-1:0] upd_pd_rvc,
    input wire [`HF_BTB_SLOTS*`HF_VA_W-1:0] upd_pd_target,
    input wire upd_next_way_valid,
    input wire [1:0] upd_next_way,
    input wire [`HF_BTB_META_W-1:0] upd_meta
);

  localparam VA_W = `HF_VA_W;
  localparam OFF_W = `HF_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam WAYS = `HF_BTB_WAYS;
  localparam SETS = `HF_BTB_SETS;
  localparam SET_W = 10;
  localparam WIN_W = `HF_WIN_OFF_W;
  localparam TAG_LSB = WIN_W + SET_W;
  localparam TAG_W = `HF_BTB_TAG_W;
  localparam META_W = `HF_BTB_META_W;
  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};

  // slot fields, lsb first
  localparam S_VALID = 0;
  localparam S_OFF = 1;
  localparam S_CFI = S_OFF + OFF_W;
  localparam S_RVC = S_CFI + CFI_W;
  localparam S_TARGET = S_RVC + 1;
  localparam S_TWAY_VALID = S_TARGET + VA_W;
  localparam S_TWAY = S_TWAY_VALID + 1;
  localparam SLOT_W = S_TWAY + 2;

  // entry fields, lsb first
  localparam E_TAG = 0;
  localparam E_START = E_TAG + TAG_W;
  localparam E_SLOT = E_START + OFF_W;
  localparam E_FT_VALID = E_SLOT + SLOTS * SLOT_W;
  localparam E_FT_WAY = E_FT_VALID + 1;
  localparam E_CUT = E_FT_WAY + 2;
  localparam ENTRY_W = E_CUT + 1;

  // metadata fields, lsb first
  localparam M_HIT = 0;
  localparam M_WAY = 1;
  localparam M_VALID = 3;
  localparam M_ENTRY = M_VALID + WAYS;
  localparam M_USED = M_ENTRY + ENTRY_W;

  // the tag hashes the 24 address bits above the set index only
  // verilator lint_off UNUSEDSIGNAL
  function [TAG_W-1:0] tag_of;
    input [VA_W-1:0] addr;
    begin
      tag_of = addr[TAG_LSB+:TAG_W] ^ addr[TAG_LSB+TAG_W+:TAG_W];
    end
  endfunction

  // the start parcel spreads the blocks of one window over the upper set bits
  function [SET_W-1:0] set_of;
    input [VA_W-1:0] addr;
    begin
      set_of = addr[WIN_W+:SET_W] ^ {addr[OFF_W:1], {(SET_W - OFF_W) {1'b0}}};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // valid bits and the write register
  reg [WAYS-1:0] valid_reg[0:SETS-1];
  reg [1:0] rr_reg;
  reg write_valid_reg;
  reg [SET_W-1:0] write_set_reg;
  reg [1:0] write_way_reg;
  reg [ENTRY_W-1:0] write_data_reg;

  // read request (F0)
  wire [SET_W-1:0] req_set = set_of(req_pc);

  // The read address reaches the 96 macro pins of the ways through a gate of this unit, so
  // that the flow buffers that net here and the req_pc input drives only a few loads.
  wire [SET_W-1:0] read_set = req_set & {SET_W{req_valid}};

  // An accepted entry is written in the next cycle, and the sweep writes zero entries, so
  // that every write pin passes the sweep multiplexer. Driven straight from the write
  // register, the pins would miss the macros' hold time at the fast corner.
  wire [WAYS-1:0] ram_we;
  wire [SET_W-1:0] ram_waddr = sweep_valid ? sweep_idx : write_set_reg;
  wire [ENTRY_W-1:0] ram_wdata = sweep_valid ? {ENTRY_W{1'b0}} : write_data_reg;

  // a read of the set and way being written takes the written entry
  wire [WAYS-1:0] bypass = ram_we & {WAYS{ram_waddr == req_set}};

  // F1 stage registers
  reg s1_valid_reg;
  reg [TAG_W-1:0] s1_tag_reg;
  reg [OFF_W-1:0] s1_start_reg;
  reg [WAYS-1:0] s1_vbits_reg;
  reg [WAYS-1:0] s1_bypass_reg;
  reg [ENTRY_W-1:0] s1_bypass_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= req_valid;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      s1_tag_reg <= tag_of(req_pc);
      s1_start_reg <= req_pc[1+:OFF_W];
      s1_vbits_reg <= valid_reg[req_set];
      s1_bypass_reg <= bypass;
    end
    if (req_valid && |bypass) begin
      s1_bypass_data_reg <= ram_wdata;
    end
  end

  // arrays, one per way
  wire [ENTRY_W-1:0] ram_rdata[0:WAYS-1];
  wire [ENTRY_W-1:0] upd_entry;
  wire upd_write;
  wire [SET_W-1:0] upd_set = set_of(upd_pc);
  wire [1:0] upd_way;

  genvar gw;
  generate
    for (gw = 0; gw < WAYS; gw = gw + 1) begin : g_way
      assign ram_we[gw] = sweep_valid || (write_valid_reg && write_way_reg == gw);

      // Each way takes its write address through a gate of its own, so that no single gate
      // drives the address pins of all ways.
      wire [SET_W-1:0] way_waddr = ram_waddr & {SET_W{ram_we[gw]}};

      hf_ram_1r1w #(
          .DEPTH (SETS),
          .WIDTH (ENTRY_W),
          .ADDR_W(SET_W)
      ) u_ram (
          .clk  (clk),
          .re   (req_valid),
          .raddr(read_set),
          .rdata(ram_rdata[gw]),
          .we   (ram_we[gw]),
          .waddr(way_waddr),
          .wdata(ram_wdata)
      );
    end
  endgenerate

  // F1 tag compare
  reg [ENTRY_W-1:0] s1_entry[0:WAYS-1];
  reg [WAYS-1:0] s1_match;
  reg s1_hit;
  reg [1:0] s1_way;
  always @* begin : tag_compare
    integer k;
    for (k = 0; k < WAYS; k = k + 1) begin
      s1_entry[k] = s1_bypass_reg[k] ? s1_bypass_data_reg : ram_rdata[k];
      s1_match[k] = s1_vbits_reg[k] && s1_entry[k][E_TAG+:TAG_W] == s1_tag_reg &&
          s1_entry[k][E_START+:OFF_W] == s1_start_reg;
    end
    s1_hit = |s1_match;
    s1_way = 2'd0;
    for (k = WAYS - 1; k >= 0; k = k - 1) begin
      if (s1_match[k]) begin
        s1_way = k[1:0];
      end
    end
  end

  // F2 response registers
  reg s2_hit_reg;
  reg [1:0] s2_way_reg;
  reg [WAYS-1:0] s2_vbits_reg;
  reg [ENTRY_W-1:0] s2_entry_reg;

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_hit_reg   <= s1_hit;
      s2_way_reg   <= s1_way;
      s2_vbits_reg <= s1_vbits_reg;
      s2_entry_reg <= s1_entry[s1_way];
    end
  end

  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_resp
      wire [SLOT_W-1:0] slot = s2_entry_reg[E_SLOT+gs*SLOT_W+:SLOT_W];
      assign resp_slot_valid[gs] = s2_hit_reg && slot[S_VALID];
      assign resp_slot_off[gs*OFF_W+:OFF_W] = slot[S_OFF+:OFF_W];
      assign resp_slot_cfi[gs*CFI_W+:CFI_W] = slot[S_CFI+:CFI_W];
      assign resp_slot_rvc[gs] = slot[S_RVC];
      assign resp_slot_target[gs*VA_W+:VA_W] = slot[S_TARGET+:VA_W];
      assign resp_slot_tway_valid[gs] = slot[S_TWAY_VALID];
      assign resp_slot_tway[gs*2+:2] = slot[S_TWAY+:2];
    end
  endgenerate

  assign resp_hit = s2_hit_reg;
  assign resp_way = s2_way_reg;
  assign resp_ft_way_valid = s2_hit_reg && s2_entry_reg[E_FT_VALID];
  assign resp_ft_way = s2_entry_reg[E_FT_WAY+:2];
  assign resp_cut = s2_hit_reg && s2_entry_reg[E_CUT];
  assign resp_meta = {
    {(META_W - M_USED) {1'b0}}, s2_entry_reg, s2_vbits_reg, s2_way_reg, s2_hit_reg
  };

  // old entry as read at prediction
  wire meta_hit = upd_meta[M_HIT];
  wire [1:0] meta_way = upd_meta[M_WAY+:2];
  wire [WAYS-1:0] meta_vbits = upd_meta[M_VALID+:WAYS];
  wire [ENTRY_W-1:0] old_entry = upd_meta[M_ENTRY+:ENTRY_W];
  wire [OFF_W-1:0] start_off = upd_pc[1+:OFF_W];

  reg [SLOT_W-1:0] old_slot[0:SLOTS-1];
  reg [SLOT_W-1:0] new_slot[0:SLOTS-1];
  reg [SLOTS-1:0] old_keep;
  reg [SLOTS-1:0] new_in;
  reg [OFF_W-1:0] pd_off;
  reg [CFI_W-1:0] pd_cfi;
  reg [OFF_W-1:0] pd_last;
  reg pd_indirect;
  reg pd_exit;
  reg [SLOT_W-1:0] slot_tmp;

  // new slots from predecode, carrying the target way of a slot that stays
  always @* begin : new_slots
    integer i;
    integer j;
    for (i = 0; i < SLOTS; i = i + 1) begin
      old_slot[i] = old_entry[E_SLOT+i*SLOT_W+:SLOT_W];
      old_keep[i] = meta_hit && old_slot[i][S_VALID] && old_slot[i][S_OFF+:OFF_W] > upd_end;
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      pd_off = upd_pd_off[i*OFF_W+:OFF_W];
      pd_cfi = upd_pd_cfi[i*CFI_W+:CFI_W];
      pd_last = pd_off + {{(OFF_W - 1) {1'b0}}, !upd_pd_rvc[i]};
      pd_indirect = pd_cfi == `HF_CFI_JALR || pd_cfi == `HF_CFI_ICALL || pd_cfi == `HF_CFI_RET;
      pd_exit = upd_taken && pd_last == upd_end;
      new_in[i] = upd_pd_valid[i] && pd_off >= start_off && pd_off <= upd_end;
      slot_tmp = {SLOT_W{1'b0}};
      slot_tmp[S_VALID] = 1'b1;
      slot_tmp[S_OFF+:OFF_W] = pd_off;
      slot_tmp[S_CFI+:CFI_W] = pd_cfi;
      slot_tmp[S_RVC] = upd_pd_rvc[i];
      slot_tmp[S_TARGET+:VA_W] = (pd_indirect && pd_exit) ? upd_target :
          upd_pd_target[i*VA_W+:VA_W];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (meta_hit && old_slot[j][S_VALID] && old_slot[j][S_OFF+:OFF_W] == pd_off &&
            old_slot[j][S_CFI+:CFI_W] == pd_cfi) begin
          slot_tmp[S_TWAY_VALID] = old_slot[j][S_TWAY_VALID];
          slot_tmp[S_TWAY+:2] = old_slot[j][S_TWAY+:2];
        end
      end
      if (pd_exit && upd_next_way_valid) begin
        slot_tmp[S_TWAY_VALID] = 1'b1;
        slot_tmp[S_TWAY+:2] = upd_next_way;
      end
      new_slot[i] = slot_tmp;
    end
  end

  // The block's own transfers go first and the old slots after its end fill
  // the rest, so a block that ended early keeps the branches it did not reach.
  reg [SLOT_W-1:0] merged[0:SLOTS-1];
  reg [SLOT_W-1:0] new_first;
  reg [SLOT_W-1:0] old_first;
  always @* begin
    new_first = new_in[0] ? new_slot[0] : new_slot[1];
    old_first = old_keep[0] ? old_slot[0] : old_slot[1];
    if (new_in[0] && new_in[1]) begin
      merged[0] = new_slot[0];
      merged[1] = new_slot[1];
    end else if (|new_in) begin
      merged[0] = new_first;
      merged[1] = |old_keep ? old_first : {SLOT_W{1'b0}};
    end else begin
      merged[0] = {SLOT_W{1'b0}};
      merged[1] = {SLOT_W{1'b0}};
    end
  end

  // A block is cut after slot 1 once it has been seen to exit past it, so a
  // window whose later transfers are never taken stays one block. The cut
  // stays while slot 1 does and is dropped when the block runs through the
  // window not taken.
  wire [OFF_W-1:0] slot1_last = merged[1][S_OFF+:OFF_W] + {{(OFF_W - 1) {1'b0}}, !merged[1][S_RVC]};
  wire exit_past = upd_taken && upd_end > slot1_last;
  wire ran_through = !upd_taken && upd_end == LAST_PARCEL;
  wire old_cut_same = meta_hit && old_entry[E_CUT] && old_slot[1][S_VALID] &&
      old_slot[1][S_OFF+:OFF_W] == merged[1][S_OFF+:OFF_W] &&
      old_slot[1][S_RVC] == merged[1][S_RVC];
  wire new_cut = merged[1][S_VALID] && slot1_last != LAST_PARCEL &&
      (exit_past || (!ran_through && old_cut_same));

  reg ft_valid;
  reg [1:0] ft_way;
  always @* begin
    ft_valid = meta_hit && old_entry[E_FT_VALID];
    ft_way   = old_entry[E_FT_WAY+:2];
    if (!upd_taken && upd_next_way_valid) begin
      ft_valid = 1'b1;
      ft_way   = upd_next_way;
    end
  end

  assign upd_entry = {new_cut, ft_way, ft_valid, merged[1], merged[0], start_off, tag_of(upd_pc)};
  // an unchanged entry is not rewritten
  assign upd_write = |new_in && !(meta_hit && upd_entry == old_entry);

  // write way
  reg [1:0] free_way;
  reg free_found;
  always @* begin : free_way_select
    integer k;
    free_way   = 2'd0;
    free_found = 1'b0;
    for (k = WAYS - 1; k >= 0; k = k - 1) begin
      if (!meta_vbits[k]) begin
        free_way   = k[1:0];
        free_found = 1'b1;
      end
    end
  end

  assign upd_way = meta_hit ? meta_way : free_found ? free_way : rr_reg;

  wire enq = upd_valid && upd_write;
  wire alloc = enq && !meta_hit;
  // An entry that names a transfer inside a not-taken block where predecode
  // found none is stale. One whose slots all lie after the block's end is
  // kept, because a replay or flush can cut a block before its first slot.
  reg [SLOTS-1:0] old_inside;
  always @* begin : stale_slots
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      old_inside[i] = old_slot[i][S_VALID] && old_slot[i][S_OFF+:OFF_W] <= upd_end;
    end
  end
  wire drop = upd_valid && meta_hit && !(|new_in) && !upd_taken && |old_inside;

  // write register and round robin
  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      rr_reg <= 2'd0;
    end else begin
      write_valid_reg <= enq;
      if (sweep_valid) begin
        rr_reg <= 2'd0;
      end else if (alloc) begin
        rr_reg <= rr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (enq) begin
      write_set_reg  <= upd_set;
      write_way_reg  <= upd_way;
      write_data_reg <= upd_entry;
    end
  end

  // Valid bits are set at acceptance, so reads from the next cycle see the entry.
  always @(posedge clk) begin : valid_bits
    integer i;
    if (!rst_n) begin
      for (i = 0; i < SETS; i = i + 1) begin
        valid_reg[i] <= {WAYS{1'b0}};
      end
    end else if (sweep_valid) begin
      valid_reg[sweep_idx] <= {WAYS{1'b0}};
    end else if (enq) begin
      valid_reg[upd_set][upd_way] <= 1'b1;
    end else if (drop) begin
      valid_reg[upd_set][meta_way] <= 1'b0;
    end
  end

endmodule
