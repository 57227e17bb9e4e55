`include "hf_defs.vh"

module hf_bpu_redirect (
    input wire clk,
    input wire rst_n,
    input wire [1:0] priv,
    // only the translation mode of satp matters here
    // verilator lint_off UNUSEDSIGNAL
    input wire [63:0] satp,
    // verilator lint_on UNUSEDSIGNAL
    input wire clearing,
    input wire be_rd_valid,
    input wire [`HF_RDK_W-1:0] be_rd_kind,
    input wire [`HF_FTQ_PTR_W-1:0] be_rd_ptr,
    input wire [`HF_OFF_W-1:0] be_rd_offset,
    input wire be_rd_rvc,
    input wire be_rd_first,
    input wire [`HF_CFI_W-1:0] be_rd_cfi,
    input wire be_rd_taken,
    input wire [63:0] be_rd_target,
    input wire er_valid,
    input wire [`HF_FTQ_PTR_W-1:0] er_ptr,
    input wire [`HF_OFF_W-1:0] er_end,
    input wire er_taken,
    input wire [`HF_VA_W-1:0] er_target,
    input wire [`HF_CFI_W-1:0] er_cfi,
    input wire ovr_pending,
    input wire [`HF_FTQ_PTR_W-1:0] ovr_ptr,
    input wire [`HF_OFF_W-1:0] ovr_end,
    input wire ovr_taken,
    input wire [`HF_VA_W-1:0] ovr_target,
    input wire [`HF_CFI_W-1:0] ovr_cfi,
    input wire [1:0] ovr_hcnt,
    input wire [1:0] ovr_hbits,
    output wire [`HF_FTQ_PTR_W-1:0] lk_ptr,
    input wire lk_final,
    // only the window base and bit 5 are used
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] lk_start_pc,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_BTB_SLOTS-1:0] lk_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] lk_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] lk_slot_cfi,
    output wire [`HF_FTQ_PTR_W-1:0] bl_ptr,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`HF_VA_W-1:0] bl_start_pc,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`HF_BTB_SLOTS-1:0] bl_slot_valid,
    input wire [`HF_BTB_SLOTS*`HF_OFF_W-1:0] bl_slot_off,
    input wire [`HF_BTB_SLOTS*`HF_CFI_W-1:0] bl_slot_cfi,
    input wire bl_next_alloc,
    output wire be_take,
    output wire er_take,
    output wire ovr_win,
    output wire ovr_base_win,
    output wire be_mispred,
    output wire be_flush,
    output wire be_restart,
    output wire be_keep,
    output wire be_target_bad,
    output wire be_target_ovf,
    output wire er_target_ovf,
    output wire cm_hold_valid,
    output wire [`HF_FTQ_PTR_W-1:0] cm_hold_ptr,
    output wire rd_valid,
    output wire rd_all,
    output wire rd_keep,
    output wire rd_flush_self,
    output wire [`HF_FTQ_PTR_W-1:0] rd_ptr,
    output wire [`HF_OFF_W-1:0] rd_end,
    output wire rd_taken,
    output wire [`HF_VA_W-1:0] rd_target,
    output wire [`HF_CFI_W-1:0] rd_cfi,
    output wire [1:0] rd_hcnt,
    output wire [1:0] rd_hbits,
    output wire rd_mispred,
    output wire rd_exit_next,
    output wire rd_base_valid,
    output wire rd_base_all,
    output wire rd_base_keep,
    output wire [`HF_FTQ_PTR_W-1:0] rd_base_ptr,
    output wire drop_valid,
    output wire drop_all,
    output wire drop_keep,
    output wire drop_self,
    output wire [`HF_FTQ_PTR_W-1:0] drop_ptr,
    output wire rec_valid,
    output wire [1:0] rec_src,
    output wire [`HF_FTQ_PTR_W-1:0] rec_ptr,
    output wire [1:0] rec_cnt,
    output wire [1:0] rec_bits,
    output wire rec_taken,
    output wire rec_pathbit,
    output wire rep_valid,
    output wire rep_clear,
    output wire [`HF_FTQ_PTR_W-1:0] rep_ptr,
    output wire [1:0] rep_cnt,
    output wire [1:0] rep_bits,
    output wire rep_push,
    output wire rep_pop,
    output wire [`HF_VA_W-1:0] rep_push_addr
);

  localparam VA_W = `HF_VA_W;
  localparam PTR_W = `HF_FTQ_PTR_W;
  localparam OFF_W = `HF_OFF_W;
  localparam WIN_W = `HF_WIN_OFF_W;
  localparam CFI_W = `HF_CFI_W;
  localparam SLOTS = `HF_BTB_SLOTS;
  localparam [OFF_W-1:0] LAST_PARCEL = {OFF_W{1'b1}};
  localparam IDX_W = `HF_FTQ_IDX_W;
  localparam [IDX_W-1:0] LAST_INDEX = `HF_FTQ_DEPTH - 1;

  `include "hf_ftq_ptr.vh"

  function is_call;
    input [CFI_W-1:0] cfi;
    begin
      is_call = cfi == `HF_CFI_CALL || cfi == `HF_CFI_ICALL;
    end
  endfunction

  // invalid fetch address for the translation mode
  wire untranslated = priv == `HF_PRIV_M || satp[63:60] == `HF_SATP_BARE;
  wire high_bad = !(&be_rd_target[63:47] || ~|be_rd_target[63:47]);
  wire sv39_bad = satp[63:60] == `HF_SATP_SV39 && !(&be_rd_target[47:38] || ~|be_rd_target[47:38]);
  assign be_target_bad = high_bad || (untranslated ? |be_rd_target[63:44] : sv39_bad);

  // bits 63:48 of an invalid start are taken as copies of bit 63
  assign be_target_ovf = be_rd_target[63] != be_rd_target[47];

  // early redirect waiting for the F2 write of its block
  reg er_wait_reg;
  reg [PTR_W-1:0] er_wait_ptr_reg;
  reg [OFF_W-1:0] er_wait_end_reg;
  reg er_wait_taken_reg;
  reg [VA_W-1:0] er_wait_target_reg;
  reg [CFI_W-1:0] er_wait_cfi_reg;

  // backend redirect applied in the cycle after it arrives
  reg be_valid_reg;
  reg be_all_reg;
  reg be_keep_reg;
  reg be_mispred_reg;
  reg [PTR_W-1:0] be_ptr_reg;
  reg [OFF_W-1:0] be_end_reg;
  reg be_taken_reg;
  reg [VA_W-1:0] be_target_reg;
  reg [CFI_W-1:0] be_cfi_reg;
  reg [1:0] be_hcnt_reg;
  reg [1:0] be_hbits_reg;
  reg be_exit_next_reg;

  // return stack and loop repair, one cycle after the redirect
  reg rep_valid_reg;
  reg rep_clear_reg;
  reg [PTR_W-1:0] rep_ptr_reg;
  reg [1:0] rep_cnt_reg;
  reg [1:0] rep_bits_reg;
  reg rep_push_reg;
  reg rep_pop_reg;
  reg [VA_W-1:0] rep_push_addr_reg;

  // a new request while one waits names a younger block and is dropped
  wire er_any = er_wait_reg || er_valid;
  wire [PTR_W-1:0] er_cur_ptr = er_wait_reg ? er_wait_ptr_reg : er_ptr;
  wire [OFF_W-1:0] er_cur_end = er_wait_reg ? er_wait_end_reg : er_end;
  wire er_cur_taken = er_wait_reg ? er_wait_taken_reg : er_taken;
  wire [VA_W-1:0] er_cur_target = er_wait_reg ? er_wait_target_reg : er_target;
  wire [CFI_W-1:0] er_cur_cfi = er_wait_reg ? er_wait_cfi_reg : er_cfi;

  // A direct target or a fall-through takes its 48-bit overflow from the block's sign and the
  // target's top two bits. An indirect exit keeps its predicted target, which never overflows.
  wire er_indirect = er_cur_taken && (er_cur_cfi == `HF_CFI_JALR ||
      er_cur_cfi == `HF_CFI_ICALL || er_cur_cfi == `HF_CFI_RET);
  assign er_target_ovf = !er_indirect && lk_start_pc[VA_W-1] != er_cur_target[VA_W-1] &&
      er_cur_target[VA_W-1] != er_cur_target[VA_W-2];

  // Source priority on the predictor side. The port itself is not used here: an early
  // redirect or override in the arrival cycle names a younger block and is replaced by
  // the registered backend redirect in the next cycle.
  assign be_take = be_rd_valid;
  assign er_take = er_any && !be_valid_reg && lk_final;
  assign ovr_base_win = ovr_pending && !be_valid_reg;
  assign ovr_win = ovr_base_win && !er_take;

  // The backend names blocks older than any predecode request, and an override
  // names a block older than a waiting one, so both discard it.
  wire er_drop = be_take || be_valid_reg || ovr_win || clearing;
  always @(posedge clk) begin
    if (!rst_n) begin
      er_wait_reg <= 1'b0;
    end else begin
      er_wait_reg <= er_any && !er_take && !er_drop;
    end
  end

  always @(posedge clk) begin
    if (er_valid && !er_wait_reg) begin
      er_wait_ptr_reg <= er_ptr;
      er_wait_end_reg <= er_end;
      er_wait_taken_reg <= er_taken;
      er_wait_target_reg <= er_target;
      er_wait_cfi_reg <= er_cfi;
    end
  end

  assign be_mispred = be_rd_kind == `HF_RDK_MISPRED;

  // A mispredicted straddling transfer is the parcel-0 exit of the next block, so the
  // redirect rewrites that block and keeps the named one. A block that holds parcel 15
  // and falls through is always followed by a block at parcel 0, so the test needs only
  // the allocation of the next entry.
  wire be_straddle = be_mispred && be_rd_offset == LAST_PARCEL && !be_rd_rvc && bl_next_alloc;
  wire [PTR_W-1:0] be_next_ptr = be_rd_ptr[IDX_W-1:0] == LAST_INDEX ?
      {~be_rd_ptr[PTR_W-1], {IDX_W{1'b0}}} : be_rd_ptr + 1'b1;
  wire [PTR_W-1:0] be_ptr = be_straddle ? be_next_ptr : be_rd_ptr;
  assign be_flush = be_rd_kind == `HF_RDK_FLUSH;
  assign be_restart = be_rd_kind == `HF_RDK_RESTART;
  assign be_keep = !be_restart && (be_mispred || !be_rd_first);

  assign lk_ptr = er_cur_ptr;
  assign bl_ptr = be_rd_ptr;
  wire [VA_W-1:0] lk_base = {lk_start_pc[VA_W-1:WIN_W], {WIN_W{1'b0}}};
  wire [VA_W-1:0] bl_base = {bl_start_pc[VA_W-1:WIN_W], {WIN_W{1'b0}}};

  // repaired history bits from the slots recorded at F2
  reg [SLOTS-1:0] be_br_before;
  reg [SLOTS-1:0] er_br_upto;
  always @* begin : repair_slots
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      be_br_before[i] = bl_slot_valid[i] && bl_slot_cfi[i*CFI_W+:CFI_W] == `HF_CFI_BR &&
          bl_slot_off[i*OFF_W+:OFF_W] < be_rd_offset && !be_straddle;
      er_br_upto[i] = lk_slot_valid[i] && lk_slot_cfi[i*CFI_W+:CFI_W] == `HF_CFI_BR &&
          lk_slot_off[i*OFF_W+:OFF_W] <= er_cur_end;
    end
  end

  wire [1:0] be_nbefore = {1'b0, be_br_before[0]} + {1'b0, be_br_before[1]};
  wire be_own = be_mispred && be_rd_cfi == `HF_CFI_BR;
  reg [1:0] be_hcnt;
  reg [1:0] be_hbits;
  always @* begin
    be_hcnt  = 2'd0;
    be_hbits = 2'd0;
    if (be_keep) begin
      if (be_own) begin
        be_hcnt  = be_nbefore == 2'd0 ? 2'd1 : 2'd2;
        be_hbits = be_nbefore == 2'd0 ? {1'b0, be_rd_taken} : {be_rd_taken, 1'b0};
      end else begin
        be_hcnt = be_nbefore;
      end
    end
  end

  wire [1:0] er_hcnt = {1'b0, er_br_upto[0]} + {1'b0, er_br_upto[1]};
  wire er_last_taken = er_cur_taken && er_cur_cfi == `HF_CFI_BR;
  wire [1:0] er_hbits = er_hcnt == 2'd2 ? {er_last_taken, 1'b0} :
      er_hcnt == 2'd1 ? {1'b0, er_last_taken} : 2'd0;

  // rewritten end, direction and target of the named block
  wire [OFF_W-1:0] be_last = (be_rd_offset == LAST_PARCEL) ? LAST_PARCEL :
      be_rd_offset + {{(OFF_W - 1) {1'b0}}, !be_rd_rvc};
  wire [OFF_W-1:0] be_end = be_straddle ? {OFF_W{1'b0}} : be_mispred ? be_last :
      be_rd_offset - 1'b1;
  wire be_taken = be_mispred && be_rd_taken;
  wire [CFI_W-1:0] be_cfi = be_taken ? be_rd_cfi : `HF_CFI_NONE;
  wire [CFI_W-1:0] er_cfi_out = er_cur_taken ? er_cur_cfi : `HF_CFI_NONE;
  // a taken 32-bit instruction at the last parcel ends in the next window
  wire be_exit_next = be_taken && be_rd_offset == LAST_PARCEL && !be_rd_rvc && !be_straddle;

  // backend register
  always @(posedge clk) begin
    if (!rst_n) begin
      be_valid_reg <= 1'b0;
    end else begin
      be_valid_reg <= be_take;
    end
  end

  always @(posedge clk) begin
    if (be_take) begin
      be_all_reg <= be_restart;
      be_keep_reg <= be_keep;
      be_mispred_reg <= be_mispred;
      be_ptr_reg <= be_ptr;
      be_end_reg <= be_end;
      be_taken_reg <= be_taken;
      be_target_reg <= be_rd_target[VA_W-1:0];
      be_cfi_reg <= be_cfi;
      be_hcnt_reg <= be_hcnt;
      be_hbits_reg <= be_hbits;
      be_exit_next_reg <= be_exit_next;
    end
  end

  // a commit of the rewritten block waits for the rewrite
  assign cm_hold_valid = be_take && be_keep;
  assign cm_hold_ptr = be_ptr;

  // Predictor-side broadcast: the registered backend redirect, else predecode, else F2.
  // An early redirect is never taken beside a registered one, so the broadcast is formed
  // without it and er_take, which waits for the FTQ read, selects last.
  assign rd_base_valid = be_valid_reg || ovr_pending;
  assign rd_base_all = be_valid_reg && be_all_reg;
  assign rd_base_keep = be_valid_reg ? be_keep_reg : 1'b1;
  assign rd_base_ptr = be_valid_reg ? be_ptr_reg : ovr_ptr;

  assign rd_valid = er_take || rd_base_valid;
  assign rd_all = !er_take && rd_base_all;
  assign rd_keep = er_take || rd_base_keep;
  assign rd_flush_self = be_valid_reg;
  assign rd_ptr = er_take ? er_cur_ptr : rd_base_ptr;
  assign rd_end = er_take ? er_cur_end : be_valid_reg ? be_end_reg : ovr_end;
  assign rd_taken = er_take ? er_cur_taken : be_valid_reg ? be_taken_reg : ovr_taken;
  assign rd_target = er_take ? er_cur_target : be_valid_reg ? be_target_reg : ovr_target;
  assign rd_cfi = er_take ? er_cfi_out : be_valid_reg ? be_cfi_reg : ovr_cfi;
  assign rd_hcnt = er_take ? er_hcnt : be_valid_reg ? be_hcnt_reg : ovr_hcnt;
  assign rd_hbits = er_take ? er_hbits : be_valid_reg ? be_hbits_reg : ovr_hbits;
  assign rd_mispred = be_valid_reg && be_mispred_reg;
  assign rd_exit_next = be_valid_reg && be_exit_next_reg;

  // Fetch, predecode, decode and the queue hold nothing older than a block the backend
  // names, so they drop everything on the port valid alone.
  assign drop_valid = be_take || er_take || (ovr_pending && !be_valid_reg);
  assign drop_all = be_take;
  assign drop_keep = !be_take;
  assign drop_self = be_take;
  assign drop_ptr = er_take ? er_cur_ptr : ovr_ptr;

  // history repair, addressed in the arrival cycle and applied in the next
  wire rec_shift = !clearing && (be_take ? be_keep : 1'b1);
  wire rep_taken = be_take ? be_taken : er_cur_taken;
  wire [CFI_W-1:0] rep_cfi = be_take ? be_rd_cfi : er_cur_cfi;
  assign rec_valid = be_take || er_take || clearing;
  assign rec_src = (clearing || (be_take && be_restart)) ? `HF_GHIST_REC_CLEAR :
      (be_take && be_flush) ? `HF_GHIST_REC_COMMIT : `HF_GHIST_REC_CKPT;
  assign rec_ptr = be_take ? be_ptr : er_cur_ptr;
  assign rec_cnt = !rec_shift ? 2'd0 : be_take ? be_hcnt : er_hcnt;
  assign rec_bits = !rec_shift ? 2'd0 : be_take ? be_hbits : er_hbits;
  assign rec_taken = rec_shift && rep_taken;
  // a straddle's last parcel lies in the window after the named block; only its path bit is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VA_W-1:0] bl_next_base = bl_base + {{(VA_W - WIN_W - 1) {1'b0}}, 1'b1, {WIN_W{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire be_path_addr = be_straddle ? bl_next_base[5] : bl_start_pc[5];
  assign rec_pathbit = be_take ? be_end[0] ^ be_path_addr : er_cur_end[0] ^ lk_start_pc[5];

  // return stack repair of the named block
  wire [VA_W-1:0] be_ret_addr = bl_base + {{(VA_W - OFF_W - 1) {1'b0}}, be_rd_offset, 1'b0} +
      {{(VA_W - 3) {1'b0}}, be_rd_rvc ? 3'd2 : 3'd4};
  wire [VA_W-1:0] er_ret_addr = lk_base +
      {{(VA_W - OFF_W - 2) {1'b0}}, {1'b0, er_cur_end} + {{OFF_W{1'b0}}, 1'b1}, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      rep_valid_reg <= 1'b0;
    end else begin
      rep_valid_reg <= (be_take || er_take) && !clearing;
    end
  end

  always @(posedge clk) begin
    if (be_take || er_take) begin
      rep_clear_reg <= be_take && be_restart;
      rep_ptr_reg <= rec_ptr;
      rep_cnt_reg <= rec_cnt;
      rep_bits_reg <= rec_bits;
      rep_push_reg <= rec_shift && rep_taken && is_call(rep_cfi);
      rep_pop_reg <= rec_shift && rep_taken && rep_cfi == `HF_CFI_RET;
      rep_push_addr_reg <= be_take ? be_ret_addr : er_ret_addr;
    end
  end

  // A predictor flush clears in its own cycle, and a repair taken in that cycle is
  // dropped because the state it would restore is gone.
  assign rep_valid = rep_valid_reg || clearing;
  assign rep_clear = clearing || (rep_valid_reg && rep_clear_reg);
  assign rep_ptr = rep_ptr_reg;
  assign rep_cnt = clearing ? 2'd0 : rep_cnt_reg;
  assign rep_bits = clearing ? 2'd0 : rep_bits_reg;
  assign rep_push = !clearing && rep_push_reg;
  assign rep_pop = !clearing && rep_pop_reg;
  assign rep_push_addr = rep_push_addr_reg;

endmodule
