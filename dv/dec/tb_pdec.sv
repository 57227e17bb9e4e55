`include "hf_defs.vh"

`ifdef TB_PDEC_RECORD
bind hf_pdec hf_pdec_checker u_pdec_checker (.*);
`endif

// predecode and decode together, fed by a fetch model and an ftq model
module tb_pdec;

  localparam int PTR_W = `HF_FTQ_PTR_W;
  localparam int VA_W = `HF_VA_W;
  localparam int LANES = `HF_DEC_W;
  localparam int UOP_W = `HF_UOP_W;
  localparam int WATCHDOG = 20000;
  localparam int PARCELS = `HF_PARCELS;
  localparam int OFF_W = `HF_OFF_W;
  localparam int WIN = `HF_WIN_BYTES;
  localparam int WIN_LSB = `HF_WIN_OFF_W;
  localparam logic [OFF_W-1:0] LAST = OFF_W'(PARCELS - 1);

  typedef struct {
    logic [PTR_W-1:0] ptr;
    logic [VA_W-1:0] pc;
    logic [OFF_W-1:0] last;
    bit taken;
    logic [VA_W-1:0] target;
    logic [2:0] cfi;
    bit fault;
    logic [3:0] cause;
    int final_delay;
    bit wrong_path;
    bit expect_early;
    logic [OFF_W-1:0] early_end;
    bit early_taken;
    logic [VA_W-1:0] early_target;
    logic [2:0] early_cfi;
  } block_t;

  typedef struct {
    logic [VA_W-1:0] pc;
    logic [PTR_W-1:0] ptr;
    bit rvc;
    bit pred_taken;
    bit xcpt;
    logic [3:0] cause;
    bit tval_next;
  } uop_t;

  // first two control transfers of a block that predecode writes back to the ftq
  typedef struct {
    bit optional;
    logic [1:0] slot_valid;
    logic [OFF_W-1:0] off[2];
    logic [2:0] cfi[2];
    bit rvc[2];
    logic [VA_W-1:0] target[2];
  } writeback_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // fetch side
  logic fp_valid;
  logic fp_ready;
  logic [PTR_W-1:0] fp_ptr;
  logic [VA_W-1:0] fp_pc;
  logic [WIN*8-1:0] fp_data;
  logic fp_fault;
  logic [3:0] fp_cause;
  logic [OFF_W-1:0] fp_end;
  logic fp_taken;
  logic [VA_W-1:0] fp_target;

  // redirect broadcast
  logic rd_valid;
  logic rd_all;
  logic rd_keep;
  logic rd_flush_self;
  logic [PTR_W-1:0] rd_ptr;
  logic restart;

  // ftq reads
  logic [PTR_W-1:0] pe_ptr;
  logic er_valid;
  logic [PTR_W-1:0] er_ptr;
  logic [OFF_W-1:0] er_end;
  logic er_taken;
  logic [VA_W-1:0] er_target;
  logic [2:0] er_cfi;
  logic pw_valid;
  logic [PTR_W-1:0] pw_ptr;
  logic [1:0] pw_slot_valid;
  logic [2*OFF_W-1:0] pw_slot_off;
  logic [5:0] pw_slot_cfi;
  logic [1:0] pw_slot_rvc;
  logic [2*VA_W-1:0] pw_slot_target;

  // predecode to decode
  logic pd_valid;
  logic pd_ready;
  logic [PTR_W-1:0] pd_ptr;
  logic [VA_W-1:0] pd_pc;
  logic [PARCELS-1:0] pd_start;
  logic [PARCELS*32-1:0] pd_insn;
  logic [PARCELS-1:0] pd_fault;
  logic [PARCELS*4-1:0] pd_cause;
  logic [PARCELS-1:0] pd_tval_next;

  logic [LANES-1:0] m_uop_valid;
  logic m_uop_ready;
  logic [LANES*UOP_W-1:0] m_uop_data;
  logic [7:0] events;

  // ftq model
  bit ftq_final[64];
  logic [OFF_W-1:0] ftq_end[64];
  bit ftq_taken[64];
  logic [VA_W-1:0] ftq_target[64];
  logic [2:0] ftq_cfi[64];
  int ftq_delay[64];

  assign rd_valid = restart || er_valid;
  assign rd_all = restart;
  assign rd_keep = 1'b1;
  assign rd_flush_self = 1'b0;
  assign rd_ptr = er_ptr;

  logic pd_straddle_taken;
  logic [`HF_PARCELS*`HF_OFF_W-1:0] pd_rank;
  logic [OFF_W-1:0] pd_end;
  logic pd_taken;

  hf_pdec u_pdec (
      .clk(clk),
      .rst_n(rst_n),
      .fp_valid(fp_valid),
      .fp_ready(fp_ready),
      .fp_ptr(fp_ptr),
      .fp_pc(fp_pc),
      .fp_data(fp_data),
      .fp_fault(fp_fault),
      .fp_cause(fp_cause),
      .fp_end(fp_end),
      .fp_taken(fp_taken),
      .fp_target(fp_target),
      .fp_skip(1'b0),
      .uc_straddle_valid(1'b0),
      .uc_straddle_ptr('0),
      .uc_straddle_cfi('0),
      .uc_straddle_target('0),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .fence_hold(1'b0),
      .pe_ptr(pe_ptr),
      .pe_final(ftq_final[pe_ptr[5:0]]),
      .pe_end(ftq_end[pe_ptr[5:0]]),
      .pe_taken(ftq_taken[pe_ptr[5:0]]),
      .pe_target(ftq_target[pe_ptr[5:0]]),
      .pe_cfi(ftq_cfi[pe_ptr[5:0]]),
      .pe_va_bad(1'b0),
      .er_valid(er_valid),
      .er_ptr(er_ptr),
      .er_end(er_end),
      .er_taken(er_taken),
      .er_target(er_target),
      .er_cfi(er_cfi),
      .pw_valid(pw_valid),
      .pw_ptr(pw_ptr),
      .pw_slot_valid(pw_slot_valid),
      .pw_slot_off(pw_slot_off),
      .pw_slot_cfi(pw_slot_cfi),
      .pw_slot_rvc(pw_slot_rvc),
      .pw_slot_target(pw_slot_target),
      .pd_valid(pd_valid),
      .pd_ready(pd_ready),
      .pd_ptr(pd_ptr),
      .pd_pc(pd_pc),
      .pd_start(pd_start),
      .pd_insn(pd_insn),
      .pd_fault(pd_fault),
      .pd_cause(pd_cause),
      .pd_tval_next(pd_tval_next),
      .pd_straddle_taken(pd_straddle_taken),
      .pd_rank(pd_rank),
      .pd_end(pd_end),
      .pd_taken(pd_taken),
      .busy(pdec_busy),
      .straddle_wait(pdec_wait)
  );

  logic pdec_busy;
  logic pdec_wait;

`ifdef TB_PDEC_RECORD
  // Records are checked at the predecode port, one instruction for each start up to the end,
  // so the decoders are not in the loop and no micro-op reaches rename.
  assign m_uop_valid = '0;
  assign m_uop_data = '0;
  assign events = '0;
  wire unused_busy = pdec_busy ^ pdec_wait;

  always @(posedge clk) pd_ready <= !rst_n || $urandom_range(0, 9) < 7;
`else
  // the micro-op cache is disabled here and has a testbench of its own
  hf_uopc u_uopc (
      .clk(clk),
      .rst_n(rst_n),
      .pd_valid(pd_valid),
      .pd_ready(pd_ready),
      .pd_ptr(pd_ptr),
      .pd_pc(pd_pc),
      .pd_start(pd_start),
      .pd_insn(pd_insn),
      .pd_fault(pd_fault),
      .pd_cause(pd_cause),
      .pd_tval_next(pd_tval_next),
      .pd_straddle_taken(pd_straddle_taken),
      .pd_rank(pd_rank),
      .pd_end(pd_end),
      .pd_taken(pd_taken),
      .ftq_va_ovf('0),
      .rd_valid(rd_valid),
      .rd_all(rd_all),
      .rd_keep(rd_keep),
      .rd_flush_self(rd_flush_self),
      .rd_ptr(rd_ptr),
      .lb_rd_ahead(1'b0),
      .bp_rd_valid(rd_valid),
      .bp_rd_all(rd_all),
      .bp_rd_keep(rd_keep),
      .bp_rd_flush_self(rd_flush_self),
      .bp_rd_ptr(rd_ptr),
      .bp_rd_mispred(1'b0),
      .fence_hold(1'b0),
      .uc_inv_all(1'b0),
      .priv(2'd3),
      .satp(64'd0),
      .cfg_ctrl(32'd0),
      .uc_lk_va('0),
      .uc_lk_end('0),
      .uc_lk_hit(),
      .uc_lk_way(),
      .uc_lk_pair(),
      .uc_lk_pair_way(),
      .uc_rd_valid(1'b0),
      .uc_rd_set('0),
      .uc_rd_way('0),
      .uc_rd_pair(1'b0),
      .uc_rd_pair_way('0),
      .uc_if2_va('0),
      .uc_cmp_ok(),
      .uc_take(1'b0),
      .uc_take_ptr('0),
      .uc_take_end('0),
      .uc_head_skip(1'b0),
      .outq_busy(1'b0),
      .pdec_busy(pdec_busy),
      .pdec_wait(pdec_wait),
      .uc_busy(),
      .uc_wait(),
      .uc_pop(),
      .uc_fail(),
      .uc_dangle(),
      .ue_ptr(),
      .ue_final(1'b0),
      .ue_end('0),
      .ue_taken(1'b0),
      .ue_target('0),
      .ue_cfi('0),
      .un_final(1'b0),
      .un_end('0),
      .un_taken(1'b0),
      .un_target('0),
      .un_cfi('0),
      .f2_valid(1'b0),
      .f2_ptr('0),
      .f2_end('0),
      .f2_taken(1'b0),
      .f2_target('0),
      .f2_cfi('0),
      .uw_valid(),
      .uw_ptr(),
      .uw_slot_valid(),
      .uw_slot_off(),
      .uw_slot_cfi(),
      .uw_slot_rvc(),
      .uw_slot_target(),
      .uc_delivered(),
      .dec_delivered(),
      .m_uop_valid(m_uop_valid),
      .m_uop_ready(m_uop_ready),
      .m_uop_data(m_uop_data),
      .events(events)
  );
`endif

  // program memory, one 16-bit parcel per even address
  logic [15:0] memory[longint];
  block_t fetch_queue[$];
  block_t path[$];
  uop_t expected[$];
  int errors = 0;
  int delivered = 0;
  int early_seen = 0;
  int early_wanted = 0;
  writeback_t writeback_expected[logic [PTR_W-1:0]];
  int writebacks = 0;
  logic [PTR_W-1:0] next_ptr = '0;

  function automatic logic [VA_W-1:0] window_base(logic [VA_W-1:0] addr);
    return addr & ~VA_W'(WIN - 1);
  endfunction

  function automatic logic [OFF_W-1:0] parcel_of(logic [VA_W-1:0] addr);
    return addr[WIN_LSB-1:1];
  endfunction

  function automatic logic [15:0] parcel_at(logic [VA_W-1:0] addr);
    return memory.exists(addr >> 1) ? memory[addr>>1] : 16'h0001;
  endfunction

  function automatic void put16(logic [VA_W-1:0] addr, logic [15:0] bits);
    memory[addr>>1] = bits;
  endfunction

  function automatic void put32(logic [VA_W-1:0] addr, logic [31:0] bits);
    memory[addr>>1] = bits[15:0];
    memory[(addr>>1)+1] = bits[31:16];
  endfunction

  function automatic logic [31:0] random_addi();
    logic [31:0] w;
    w = $urandom;
    return {w[31:7], 7'b0010011} & 32'hffff_8fff;
  endfunction

  function automatic logic [15:0] random_cli();
    logic [15:0] h;
    h = $urandom;
    h[15:13] = 3'b010;
    h[1:0] = 2'b01;
    if (h[11:7] == 0) h[11:7] = 5'd10;
    return h;
  endfunction

  // straight-line code from start up to the end address, 16-bit at the tail
  function automatic void fill(logic [VA_W-1:0] start, logic [VA_W-1:0] stop);
    logic [VA_W-1:0] addr;
    addr = start;
    while (addr < stop) begin
      if (addr + 4 <= stop - 4 && $urandom_range(0, 1) == 1) begin
        put32(addr, random_addi());
        addr += 4;
      end else begin
        put16(addr, random_cli());
        addr += 2;
      end
    end
  endfunction

  function automatic logic [31:0] jal(int offset, int rd);
    logic [20:0] imm;
    imm = offset[20:0];
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd[4:0], 7'b1101111};
  endfunction

  function automatic logic [31:0] branch(int offset, logic [2:0] funct3);
    logic [12:0] imm;
    logic [31:0] w;
    imm = offset[12:0];
    w   = $urandom;
    return {imm[12], imm[10:5], w[24:15], funct3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic logic [2:0] random_funct3();
    logic [2:0] f;
    f = $urandom_range(0, 5);
    return f < 2 ? f : f + 3'd2;
  endfunction

  function automatic logic [15:0] c_jump(int offset);
    logic [11:0] i;
    i = offset[11:0];
    return {3'b101, i[11], i[4], i[9:8], i[10], i[6], i[7], i[3:1], i[5], 2'b01};
  endfunction

  function automatic logic [15:0] c_branch(int offset);
    logic [ 8:0] i;
    logic [15:0] h;
    i = offset[8:0];
    h = $urandom;
    return {2'b11, h[0], i[8], i[4:3], h[3:1], i[7:6], i[2:1], i[5], 2'b01};
  endfunction

  // jalr, c.jr or c.jalr with random link and non-link registers
  function automatic logic [4:0] random_register();
    return $urandom_range(0, 1) == 1 ? ($urandom_range(0, 1) == 1 ? 5'd1 : 5'd5) :
        5'($urandom_range(6, 31));
  endfunction

  function automatic logic [31:0] jalr(logic [4:0] rd, logic [4:0] rs1);
    logic [31:0] w;
    w = $urandom;
    return {w[31:20], rs1, 3'b000, rd, 7'b1100111};
  endfunction

  function automatic logic [15:0] c_jr(bit link, logic [4:0] rs1);
    return {3'b100, link, rs1, 5'd0, 2'b10};
  endfunction

  function automatic bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic logic [VA_W-1:0] sext(logic [VA_W-1:0] pc, logic [31:0] offset, int width);
    logic [31:0] value;
    value = offset << (32 - width);
    return pc + VA_W'(signed'(value) >>> (32 - width));
  endfunction

  // kind and direct target of the instruction at addr, as the RV64GC encodings define them
  function automatic void classify(logic [VA_W-1:0] addr, output logic [2:0] cfi,
                                   output logic [VA_W-1:0] target);
    logic [15:0] h;
    logic [31:0] w;
    h = parcel_at(addr);
    w = {parcel_at(addr + 2), h};
    cfi = `HF_CFI_NONE;
    target = '0;
    if (h[1:0] == 2'b11) begin
      if (w[6:0] == 7'b1101111) begin
        cfi = is_link(w[11:7]) ? `HF_CFI_CALL : `HF_CFI_JAL;
        target = sext(addr, {w[31], w[19:12], w[20], w[30:21], 1'b0}, 21);
      end else if (w[6:0] == 7'b1100111 && w[14:12] == 3'b000) begin
        cfi = is_link(w[11:7]) ? `HF_CFI_ICALL : is_link(w[19:15]) ? `HF_CFI_RET : `HF_CFI_JALR;
      end else if (w[6:0] == 7'b1100011 && w[14:13] != 2'b01) begin
        cfi = `HF_CFI_BR;
        target = sext(addr, {w[31], w[7], w[30:25], w[11:8], 1'b0}, 13);
      end
    end else if (h[1:0] == 2'b01 && h[15:13] == 3'b101) begin
      cfi = `HF_CFI_JAL;
      target = sext(addr, {h[12], h[8], h[10:9], h[6], h[7], h[2], h[11], h[5:3], 1'b0}, 12);
    end else if (h[1:0] == 2'b01 && h[15:14] == 2'b11) begin
      cfi = `HF_CFI_BR;
      target = sext(addr, {h[12], h[6:5], h[2], h[11:10], h[4:3], 1'b0}, 9);
    end else if (h[1:0] == 2'b10 && h[15:13] == 3'b100 && h[6:2] == 0 && h[11:7] != 0) begin
      if (h[12]) cfi = `HF_CFI_ICALL;
      else cfi = is_link(h[11:7]) ? `HF_CFI_RET : `HF_CFI_JALR;
    end
  endfunction

  // random code with branches and indirect jumps, jal and c.j only when allowed
  // A 32-bit instruction crosses the end only when straddle is set.
  function automatic logic [VA_W-1:0] fill_mixed(logic [VA_W-1:0] start, logic [VA_W-1:0] stop,
                                                 bit jumps, bit straddle);
    logic [VA_W-1:0] addr;
    int pick;
    addr = start;
    while (addr < stop) begin
      pick = $urandom_range(0, 15);
      if (addr + 2 == stop && !(straddle && pick < 4)) begin
        if (pick == 15) put16(addr, c_branch(2 * ($urandom_range(0, 120) - 60)));
        else put16(addr, random_cli());
        addr += 2;
      end else if (pick < 6) begin
        put32(addr, random_addi());
        addr += 4;
      end else if (pick < 9) begin
        put16(addr, random_cli());
        addr += 2;
      end else if (pick == 9) begin
        put32(addr, branch(2 * ($urandom_range(0, 1800) - 900), random_funct3()));
        addr += 4;
      end else if (pick == 10) begin
        put16(addr, c_branch(2 * ($urandom_range(0, 120) - 60)));
        addr += 2;
      end else if (pick == 11) begin
        put32(addr, jalr(random_register(), random_register()));
        addr += 4;
      end else if (pick == 12) begin
        put16(addr, c_jr($urandom_range(0, 1), random_register()));
        addr += 2;
      end else if (jumps && pick == 13) begin
        put32(addr, jal(2 * ($urandom_range(0, 10000) - 5000), random_register()));
        addr += 4;
      end else if (jumps && pick == 14) begin
        put16(addr, c_jump(2 * ($urandom_range(0, 1000) - 500)));
        addr += 2;
      end else begin
        put16(addr, random_cli());
        addr += 2;
      end
    end
    return addr;
  endfunction

  function automatic logic [PTR_W-1:0] allocate();
    logic [PTR_W-1:0] p;
    p = next_ptr;
    next_ptr = next_ptr[5:0] == 6'd47 ? {~next_ptr[6], 6'd0} : next_ptr + 1'b1;
    return p;
  endfunction

  function automatic block_t make_block(logic [VA_W-1:0] pc, logic [OFF_W-1:0] last, bit taken,
                                        logic [VA_W-1:0] target, int final_delay,
                                        logic [2:0] cfi = `HF_CFI_NONE);
    block_t b;
    b = '{default: '0};
    b.ptr = allocate();
    b.pc = pc;
    b.last = last;
    b.taken = taken;
    b.target = taken ? target : window_base(pc) + 2 * (last + 1);
    b.cfi = taken ? cfi : `HF_CFI_NONE;
    b.final_delay = final_delay;
    return b;
  endfunction

  // transfers that start at or after the first instruction and end inside the window
  function automatic void expect_writeback(block_t b, logic [VA_W-1:0] first);
    writeback_t w;
    logic [VA_W-1:0] addr;
    logic [VA_W-1:0] limit;
    logic [2:0] cfi;
    logic [VA_W-1:0] target;
    bit rvc;
    int count;
    w = '{default: '0};
    w.optional = b.fault;
    count = 0;
    addr = first;
    limit = window_base(b.pc) + WIN - 2;
    while (!b.fault && addr <= limit && count < 2) begin
      rvc = parcel_at(addr) [1:0] != 2'b11;
      if (!rvc && addr == limit) break;
      classify(addr, cfi, target);
      if (cfi != `HF_CFI_NONE) begin
        w.slot_valid[count] = 1;
        w.off[count] = parcel_of(addr);
        w.cfi[count] = cfi;
        w.rvc[count] = rvc;
        w.target[count] = target;
        count++;
      end
      addr += rvc ? 2 : 4;
    end
    writeback_expected[b.ptr] = w;
  endfunction

  // the reference: instructions belong to the block holding their first parcel
  logic [VA_W-1:0] walk_pc;
  bit walk_started = 0;

  function automatic void expect_block(block_t b);
    logic [VA_W-1:0] base;
    logic [VA_W-1:0] limit;
    uop_t u;
    bit last32;
    base  = window_base(b.pc);
    limit = base + 2 * b.last;
    if (!walk_started || walk_pc < b.pc) walk_pc = b.pc;
    walk_started = 1;
    expect_writeback(b, walk_pc);
    if (b.fault) begin
      u = '{
          pc: walk_pc,
          ptr: b.ptr,
          rvc: 0,
          pred_taken: 0,
          xcpt: 1,
          cause: b.cause,
          tval_next: 0
      };
      expected.push_back(u);
      walk_pc = limit + 2;
      return;
    end
    while (walk_pc <= limit) begin
      last32 = parcel_at(walk_pc) [1:0] == 2'b11;
      u = '{
          pc: walk_pc,
          ptr: b.ptr,
          rvc: !last32,
          pred_taken: 0,
          xcpt: 0,
          cause: 0,
          tval_next: 0
      };
      u.pred_taken = b.taken && (walk_pc + (last32 ? 2 : 0) == limit);
      expected.push_back(u);
      walk_pc += last32 ? 4 : 2;
    end
    if (b.taken) walk_pc = b.target;
  endfunction

  function automatic void expect_straddle_fault(logic [VA_W-1:0] pc, logic [PTR_W-1:0] ptr,
                                                logic [3:0] cause);
    uop_t u;
    u = '{pc: pc, ptr: ptr, rvc: 0, pred_taken: 0, xcpt: 1, cause: cause, tval_next: 1};
    expected.push_back(u);
  endfunction

  // F2 writes the entry a set time after allocation, whether or not fetch has taken it
  function automatic void enter(block_t b);
    ftq_final[b.ptr[5:0]] = b.final_delay == 0;
    ftq_end[b.ptr[5:0]] = b.last;
    ftq_taken[b.ptr[5:0]] = b.taken;
    ftq_target[b.ptr[5:0]] = b.target;
    ftq_cfi[b.ptr[5:0]] = b.cfi;
    ftq_delay[b.ptr[5:0]] = b.final_delay;
  endfunction

  function automatic void send(block_t b, bit correct = 1);
    b.wrong_path = !correct;
    enter(b);
    fetch_queue.push_back(b);
    if (correct) begin
      path.push_back(b);
      expect_block(b);
    end
  endfunction

  // ftq entry contents as F2 writes them, possibly late
  always @(posedge clk) begin
    for (int i = 0; i < 48; i++) begin
      if (ftq_delay[i] > 0) begin
        ftq_delay[i]--;
        if (ftq_delay[i] == 0) ftq_final[i] = 1;
      end
    end
    if (er_valid && !restart) begin
      ftq_end[er_ptr[5:0]] = er_end;
      ftq_taken[er_ptr[5:0]] = er_taken;
      ftq_target[er_ptr[5:0]] = er_target;
      ftq_cfi[er_ptr[5:0]] = er_cfi;
    end
  end

  // fetch model, presented from the falling edge
  always @(negedge clk) begin
    fp_valid = fetch_queue.size() != 0 && rst_n;
    fp_ptr = '0;
    fp_pc = '0;
    fp_data = '0;
    fp_fault = 0;
    fp_cause = 0;
    fp_end = LAST;
    fp_taken = 0;
    fp_target = '0;
    if (fetch_queue.size() != 0) begin
      fp_ptr = fetch_queue[0].ptr;
      fp_pc = fetch_queue[0].pc;
      fp_fault = fetch_queue[0].fault;
      fp_cause = fetch_queue[0].cause;
      fp_end = fetch_queue[0].last;
      fp_taken = fetch_queue[0].taken;
      fp_target = fetch_queue[0].target;
      for (int i = 0; i < PARCELS; i++) begin
        fp_data[16*i+:16] = fetch_queue[0].fault ? 16'hxxxx :
            parcel_at(window_base(fetch_queue[0].pc) + 2 * i);
      end
    end
  end

  always @(posedge clk) begin
    if (fp_valid && fp_ready) begin
      if (fetch_queue[0].wrong_path) begin
        errors++;
        $display("FAIL wrong-path block %0d accepted", fetch_queue[0].ptr);
      end
      void'(fetch_queue.pop_front());
    end
    if (er_valid) begin
      while (fetch_queue.size() != 0 && fetch_queue[0].wrong_path) void'(fetch_queue.pop_front());
    end
  end

  // early redirects against the blocks that expect one
  always @(posedge clk) begin
    if (rst_n && er_valid) begin
      bit found;
      found = 0;
      early_seen++;
      foreach (path[i]) begin
        if (path[i].ptr == er_ptr && path[i].expect_early) begin
          found = 1;
          if (er_end !== path[i].early_end || er_taken !== path[i].early_taken ||
              er_target !== path[i].early_target || er_cfi !== path[i].early_cfi) begin
            errors++;
            $display("FAIL early redirect of %0d: end %0d taken %0d target %h cfi %0d", er_ptr,
                     er_end, er_taken, er_target, er_cfi);
          end
        end
      end
      if (!found) begin
        errors++;
        $display("FAIL unexpected early redirect of block %0d", er_ptr);
      end
    end
  end

  // branch write-back against the reference predecode
  // A block that faults may write back no transfer.
  always @(posedge clk) begin
    if (rst_n && pw_valid) begin
      writeback_t w;
      bit bad;
      writebacks++;
      if (!writeback_expected.exists(pw_ptr)) begin
        errors++;
        $display("FAIL write-back for block %0d, which predecode should not have", pw_ptr);
      end else begin
        w = writeback_expected[pw_ptr];
        writeback_expected.delete(pw_ptr);
        bad = w.optional ? pw_slot_valid != 0 : pw_slot_valid !== w.slot_valid;
        for (int k = 0; k < 2; k++) begin
          if (!w.optional && w.slot_valid[k] &&
              (pw_slot_off[OFF_W*k+:OFF_W] !== w.off[k] || pw_slot_cfi[3*k+:3] !== w.cfi[k] ||
               pw_slot_rvc[k] !== w.rvc[k] ||
               ((w.cfi[k] == `HF_CFI_BR || w.cfi[k] == `HF_CFI_JAL || w.cfi[k] == `HF_CFI_CALL) &&
                pw_slot_target[VA_W*k+:VA_W] !== w.target[k])))
            bad = 1;
        end
        if (bad) begin
          errors++;
          $display("FAIL write-back of block %0d: valid %b off %h cfi %h rvc %b target %h %h",
                   pw_ptr, pw_slot_valid, pw_slot_off, pw_slot_cfi, pw_slot_rvc,
                   pw_slot_target[VA_W+:VA_W], pw_slot_target[0+:VA_W]);
          $display("     expected valid %b off %h %h cfi %0d %0d rvc %b %b target %h %h",
                   w.slot_valid, w.off[1], w.off[0], w.cfi[1], w.cfi[0], w.rvc[1], w.rvc[0],
                   w.target[1], w.target[0]);
        end
      end
    end
  end

  // The redirect budget places IF3 in cycle 4 and rename in cycle 8, so a block that predecode
  // loads into its record register reaches an empty decode pipeline with rename ready four
  // cycles later. The record is shown one cycle after its load.
  localparam int DECODE_CYCLES = 4;
  bit latency_check = 0;
  int cycle = 0;
  int pass_cycle[logic [PTR_W-1:0]];

  always @(posedge clk) begin
    cycle <= cycle + 1;
`ifndef TB_PDEC_RECORD
    if (rst_n && latency_check && pd_valid && !pass_cycle.exists(
            pd_ptr
        ) && (expected.size() == 0 || expected[0].ptr == pd_ptr))
      pass_cycle[pd_ptr] = cycle - 1;
`endif
  end

  function automatic void check_uop(logic [UOP_W-1:0] u);
    uop_t want;
    delivered++;
    if (pass_cycle.exists(u[54:48])) begin
      if (cycle - pass_cycle[u[54:48]] > DECODE_CYCLES) begin
        errors++;
        $display("FAIL block %0d reached rename %0d cycles after predecode", u[54:48],
                 cycle - pass_cycle[u[54:48]]);
      end
      pass_cycle.delete(u[54:48]);
    end
    if (expected.size() == 0) begin
      errors++;
      $display("FAIL extra micro-op pc %h", u[47:0]);
    end else begin
      want = expected.pop_front();
      if (u[47:0] !== want.pc || u[54:48] !== want.ptr || u[`HF_UOP_RVC] !== (want.xcpt ? 1'b0 : want.rvc) ||
          u[`HF_UOP_PRED_TAKEN] !== want.pred_taken || u[`HF_UOP_XCPT] !== want.xcpt ||
          (want.xcpt && (u[135:132] !== want.cause || u[136] !== want.tval_next)) ||
          (!want.xcpt && u[62:55] == `HF_OP_FAULT)) begin
        errors++;
        $display("FAIL micro-op pc %h ptr %0d rvc %0d pt %0d x %0d c %0d tn %0d op %0d",
                 u[47:0], u[54:48], u[126], u[130], u[131], u[135:132], u[136], u[62:55]);
        $display("     expected pc %h ptr %0d rvc %0d pt %0d x %0d c %0d tn %0d", want.pc,
                 want.ptr, want.rvc, want.pred_taken, want.xcpt, want.cause, want.tval_next);
      end
    end
  endfunction

  // rename side scoreboard
  always @(posedge clk) begin
    if (rst_n && m_uop_ready && !rd_all) begin
      for (int k = 0; k < LANES; k++) begin
        if (m_uop_valid[k]) check_uop(m_uop_data[UOP_W*k+:UOP_W]);
      end
    end
  end

`ifdef TB_PDEC_RECORD
  // An instruction of a record is shaped as the micro-op the decoders would make of it,
  // and its word is compared with memory.
  always @(posedge clk) begin
    if (rst_n && pd_valid && pd_ready && !rd_all) begin
      for (int p = 0; p < PARCELS; p++) begin
        if (pd_start[p] && p <= int'(pd_end)) begin
          logic [UOP_W-1:0] u;
          logic [31:0] insn;
          logic [VA_W-1:0] pc;
          bit len32;
          insn = pd_insn[32*p+:32];
          len32 = insn[1:0] == 2'b11;
          pc = {pd_pc[VA_W-1:WIN_LSB], OFF_W'(p), 1'b0};
          u = '0;
          u[47:0] = pc;
          u[54:48] = pd_ptr;
          u[`HF_UOP_RVC] = !len32 && !pd_fault[p];
          u[`HF_UOP_XCPT] = pd_fault[p];
          u[135:132] = pd_cause[4*p+:4];
          u[136] = pd_tval_next[p];
          u[`HF_UOP_PRED_TAKEN] = !pd_fault[p] && ((pd_taken && p + int'(len32) == int'(pd_end)) ||
              (p == PARCELS - 1 && pd_straddle_taken && len32));
          u[62:55] = pd_fault[p] ? `HF_OP_FAULT : 8'd0;
          if (!pd_fault[p] && insn !== (len32 ? {parcel_at(pc + 2), parcel_at(pc)} :
                                                {16'd0, parcel_at(pc)})) begin
            errors++;
            $display("FAIL record word at pc %h: %h", pc, insn);
          end
          check_uop(u);
        end
      end
    end
  end
`endif

  // valid lanes contiguous, group held while stalled
  logic [LANES-1:0] last_valid;
  logic [LANES*UOP_W-1:0] last_data;
  logic last_stalled = 0;

  function automatic bit same_group(logic [LANES*UOP_W-1:0] data, logic [LANES*UOP_W-1:0] held);
    for (int k = 0; k < LANES; k++) begin
      if (m_uop_valid[k] && data[UOP_W*k+:UOP_W] !== held[UOP_W*k+:UOP_W]) return 0;
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if ((m_uop_valid & (m_uop_valid + 1'b1)) != 0) begin
        errors++;
        $display("FAIL lanes not contiguous: %b", m_uop_valid);
      end
      if (last_stalled && !rd_valid && (m_uop_valid !== last_valid || !same_group(
              m_uop_data, last_data
          ))) begin
        errors++;
        $display("FAIL group changed while stalled");
      end
    end
    last_valid <= m_uop_valid;
    for (int k = 0; k < LANES; k++)
    last_data[UOP_W*k+:UOP_W] <= m_uop_valid[k] ? m_uop_data[UOP_W*k+:UOP_W] : '0;
    last_stalled <= rst_n && m_uop_valid != 0 && !m_uop_ready;
  end

  always @(posedge clk) begin
    if (!rst_n && m_uop_valid != 0) begin
      errors++;
      $display("FAIL micro-op valid in reset");
    end
  end

`ifndef TB_PDEC_RECORD
  always @(posedge clk) m_uop_ready <= latency_check || $urandom_range(0, 9) < 7;
`endif

  task automatic drain(string phase);
    int cycles;
    cycles = 0;
    while ((fetch_queue.size() != 0 || expected.size() != 0) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) begin
      $display("FAIL %s: watchdog, %0d blocks and %0d micro-ops outstanding", phase,
               fetch_queue.size(), expected.size());
      $fatal(1);
    end
    repeat (20) @(posedge clk);
    foreach (writeback_expected[p]) begin
      if (!writeback_expected[p].optional) begin
        errors++;
        $display("FAIL %s: no write-back for block %0d", phase, p);
      end
    end
    writeback_expected.delete();
    $display("%s %s", errors == 0 ? "PASS" : "FAIL", phase);
  endtask

  logic [VA_W-1:0] free_window = 48'h10_0000;

  function automatic logic [VA_W-1:0] take_window();
    logic [VA_W-1:0] w;
    w = free_window;
    free_window += WIN;
    return w;
  endfunction

  // random path of not-taken windows and taken exits, some with late F2 results
  task automatic random_path(int count);
    logic [VA_W-1:0] pc;
    logic [VA_W-1:0] base;
    logic [VA_W-1:0] first;
    logic [VA_W-1:0] exit_pc;
    logic [VA_W-1:0] target;
    logic [VA_W-1:0] after;
    int kind;
    int delay;
    bit wide;
    logic [2:0] exit_cfi;
    logic [VA_W-1:0] exit_target;
    pc = take_window() + 2 * $urandom_range(0, PARCELS - 4);
    first = pc;
    for (int n = 0; n < count; n++) begin
      base  = window_base(pc);
      delay = $urandom_range(0, 3) == 0 ? $urandom_range(1, 12) : 0;
      kind  = $urandom_range(0, 4);
      if (kind == 0 || first > base + WIN - 6) begin
        after = fill_mixed(first, base + WIN, 0, n != count - 1);
        send(make_block(pc, LAST, 0, 0, delay));
        pc = take_window();
        first = after;
      end else begin
        wide = kind <= 2;
        exit_pc = first + 2 * $urandom_range(0, int'((base + WIN - (wide ? 4 : 2) - first) / 2));
        void'(fill_mixed(first, exit_pc, 0, 0));
        target = take_window() + 2 * $urandom_range(0, PARCELS - 4);
        case (kind)
          1: put32(exit_pc, jal(int'(target - exit_pc), random_register()));
          2: put32(exit_pc, branch(int'(target - exit_pc), random_funct3()));
          3: put16(exit_pc, c_jump(int'(target - exit_pc)));
          default: put16(exit_pc, c_branch(int'(target - exit_pc)));
        endcase
        void'(fill_mixed(exit_pc + (wide ? 4 : 2), base + WIN, 1, 0));
        classify(exit_pc, exit_cfi, exit_target);
        send(make_block(pc, parcel_of(exit_pc) + (wide ? 1'b1 : 1'b0), 1, target, delay, exit_cfi));
        pc = target;
        first = target;
      end
    end
    drain("random path");
  endtask

  // A taken exit at the given last parcel, predicted with pred_cfi. The early redirect keeps
  // the end and target and carries the decoded kind when the two differ in their return-stack
  // operation.
  task automatic stack_case(logic [VA_W-1:0] pc, logic [OFF_W-1:0] last,
                            logic [VA_W-1:0] target, logic [2:0] pred_cfi,
                            logic [2:0] decoded_cfi, bit redirect, string phase);
    block_t b;
    fill(target, target + WIN);
    b = make_block(pc, last, 1, target, 0, pred_cfi);
    if (redirect) begin
      b.expect_early = 1;
      b.early_end = last;
      b.early_taken = 1;
      b.early_target = target;
      b.early_cfi = decoded_cfi;
      enter(b);
      fetch_queue.push_back(b);
      path.push_back(b);
      expect_block(b);
      early_wanted++;
      send(make_block(target, LAST, 0, 0, 0), 0);
      next_ptr = b.ptr + 1'b1;
    end else begin
      send(b);
    end
    send(make_block(target, LAST, 0, 0, 0));
    drain(phase);
  endtask

  task automatic restart_all();
    @(negedge clk);
    restart = 1;
    @(negedge clk);
    restart = 0;
    path.delete();
    walk_started = 0;
    repeat (4) @(posedge clk);
  endtask

  // jal after a cut end: branch, last parcel of the cut block and jal, as byte offsets
`ifdef HF_BUILD_E
  localparam int CUT_BRANCH = 2;
  localparam int CUT_JAL = 10;
  localparam logic [OFF_W-1:0] CUT_END = 3'd3;
`else
  localparam int CUT_BRANCH = 4;
  localparam int CUT_JAL = 16;
  localparam logic [OFF_W-1:0] CUT_END = 4'd5;
`endif

  initial begin
    block_t b;
    int cycles;
    logic [VA_W-1:0] base;
    restart = 0;
    m_uop_ready = 0;
    repeat (3) @(posedge clk);
    rst_n = 1;

    // sequential windows with straddles, some finalized late
    base = 48'h1000 + 16 * WIN;
    fill(48'h1000, base);
    for (int w = 0; w < 16; w++) begin
      b = make_block(48'h1000 + WIN * w, LAST, 0, 0,
                     $urandom_range(0, 3) == 0 ? $urandom_range(1, 8) : 0);
      send(b);
    end
    // a straddle held until its block is final
    put32(base + WIN - 2, random_addi());
    fill(base, base + WIN - 2);
    fill(base + WIN + 2, base + 2 * WIN);
    send(make_block(base, LAST, 0, 0, 12));
    send(make_block(base + WIN, LAST, 0, 0, 0));
    drain("sequential blocks and straddles");

    // predicted-taken jump and a target block that starts mid-window
    fill(48'h2000, 48'h2006);
    put32(48'h2006, jal(32'h1000, 0));
    fill(48'h200a, 48'h2000 + WIN);
    fill(48'h3006, 48'h3000 + WIN);
    send(make_block(48'h2000, OFF_W'(4), 1, 48'h3006, 0, `HF_CFI_JAL));
    send(make_block(48'h3006, LAST, 0, 0, 0));
    drain("taken jump");

    // call missed by the prediction: early redirect to its target
    fill(48'h4000, 48'h4004);
    put32(48'h4004, jal(32'h0ffc, 1));
    fill(48'h4008, 48'h4000 + WIN);
    fill(48'h5000, 48'h5000 + WIN);
    b = make_block(48'h4000, LAST, 0, 0, 0);
    b.expect_early = 1;
    b.early_end = OFF_W'(3);
    b.early_taken = 1;
    b.early_target = 48'h5000;
    b.early_cfi = `HF_CFI_CALL;
    enter(b);
    fetch_queue.push_back(b);
    path.push_back(b);
    b.last   = OFF_W'(3);
    b.taken  = 1;
    b.target = 48'h5000;
    expect_block(b);
    early_wanted++;
    send(make_block(48'h4000 + WIN, LAST, 0, 0, 0), 0);
    next_ptr = b.ptr + 1'b1;
    send(make_block(48'h5000, LAST, 0, 0, 0));
    drain("early redirect for a missed call");

    // taken exit predicted where no control transfer ends
    fill(48'h6000, 48'h6000 + WIN);
    fill(48'h6000 + WIN, 48'h6000 + 2 * WIN);
    b = make_block(48'h6000, OFF_W'(6), 1, 48'h7000, 0, `HF_CFI_JAL);
    b.expect_early = 1;
    b.early_end = LAST;
    b.early_taken = 0;
    b.early_target = 48'h6000 + WIN;
    b.early_cfi = `HF_CFI_NONE;
    enter(b);
    fetch_queue.push_back(b);
    path.push_back(b);
    b.last  = LAST;
    b.taken = 0;
    expect_block(b);
    early_wanted++;
    send(make_block(48'h7000, LAST, 0, 0, 0), 0);
    next_ptr = b.ptr + 1'b1;
    send(make_block(48'h6000 + WIN, LAST, 0, 0, 0));
    drain("early redirect for a bogus exit");

    // predicted target of a direct jump differs from the decoded one
    put16(48'h8000, random_cli());
    put32(48'h8002, jal(32'h0ffe, 0));
    fill(48'h8006, 48'h8000 + WIN);
    fill(48'h9000, 48'h9000 + WIN);
    b = make_block(48'h8000, OFF_W'(2), 1, 48'h9100, 0, `HF_CFI_JAL);
    b.expect_early = 1;
    b.early_end = OFF_W'(2);
    b.early_taken = 1;
    b.early_target = 48'h9000;
    b.early_cfi = `HF_CFI_JAL;
    enter(b);
    fetch_queue.push_back(b);
    path.push_back(b);
    b.target = 48'h9000;
    expect_block(b);
    early_wanted++;
    send(make_block(48'h9100, LAST, 0, 0, 0), 0);
    next_ptr = b.ptr + 1'b1;
    send(make_block(48'h9000, LAST, 0, 0, 0));
    drain("early redirect for a wrong target");

    // exits of the right end and target whose return-stack operation differs
    fill(48'h30000, 48'h30004);
    put32(48'h30004, jal(32'h0ffc, 1));
    fill(48'h30008, 48'h30000 + WIN);
    stack_case(48'h30000, OFF_W'(3), 48'h31000, `HF_CFI_JAL, `HF_CFI_CALL, 1,
               "early redirect for a call predicted as a jump");
    fill(48'h32000, 48'h32004);
    put32(48'h32004, jal(32'h0ffc, 0));
    fill(48'h32008, 48'h32000 + WIN);
    stack_case(48'h32000, OFF_W'(3), 48'h33000, `HF_CFI_CALL, `HF_CFI_JAL, 1,
               "early redirect for a jump predicted as a call");
    fill(48'h34000, 48'h34004);
    put16(48'h34004, c_jr(0, 5'd1));
    fill(48'h34006, 48'h34000 + WIN);
    stack_case(48'h34000, OFF_W'(2), 48'h35000, `HF_CFI_JALR, `HF_CFI_RET, 1,
               "early redirect for a return predicted as an indirect jump");
    fill(48'h36000, 48'h36004);
    put32(48'h36004, jalr(5'd0, 5'd6));
    fill(48'h36008, 48'h36000 + WIN);
    stack_case(48'h36000, OFF_W'(3), 48'h37000, `HF_CFI_RET, `HF_CFI_JALR, 1,
               "early redirect for an indirect jump predicted as a return");
    fill(48'h38000, 48'h38004);
    put16(48'h38004, c_jr(1, 5'd6));
    fill(48'h38006, 48'h38000 + WIN);
    stack_case(48'h38000, OFF_W'(2), 48'h39000, `HF_CFI_CALL, `HF_CFI_ICALL, 0,
               "no early redirect for an indirect call predicted as a call");
    fill(48'h3a000, 48'h3a004);
    put32(48'h3a004, jalr(5'd0, 5'd6));
    fill(48'h3a008, 48'h3a000 + WIN);
    stack_case(48'h3a000, OFF_W'(3), 48'h3b000, `HF_CFI_JAL, `HF_CFI_JALR, 0,
               "no early redirect for an indirect jump predicted as a jump");

    // fetch fault on a window
    restart_all();
    b = make_block(48'ha006, LAST, 0, 0, 0);
    b.fault = 1;
    b.cause = `HF_XC_IPF;
    send(b);
    drain("fetch fault");

    // fault on the second half of a straddling instruction
    restart_all();
    base = 48'hb000;
    fill(base, base + WIN - 2);
    put32(base + WIN - 2, random_addi());
    send(make_block(base, LAST, 0, 0, 0));
    void'(expected.pop_back());
    expect_straddle_fault(base + WIN - 2, path[0].ptr, `HF_XC_IAF);
    b = make_block(base + WIN, LAST, 0, 0, 0);
    b.fault = 1;
    b.cause = `HF_XC_IAF;
    enter(b);
    fetch_queue.push_back(b);
    expect_writeback(b, b.pc);
    expected.push_back('{pc: base + WIN + 2, ptr: b.ptr, rvc: 0, pred_taken: 0, xcpt: 1,
                       cause: `HF_XC_IAF, tval_next: 0});
    drain("fault on a straddle");

    // a taken jal that straddles two windows, predicted by the block that starts in the second
    restart_all();
    base = 48'h27000;
    fill(base, base + WIN - 2);
    put32(base + WIN - 2, jal(int'(48'h28000 - (base + WIN - 2)), 0));
    fill(base + WIN + 2, base + 2 * WIN);
    fill(48'h28000, 48'h28000 + WIN);
    send(make_block(base, LAST, 0, 0, 0));
    expected[expected.size()-1].pred_taken = 1;
    b = make_block(base + WIN, OFF_W'(0), 1, 48'h28000, 0, `HF_CFI_JAL);
    send(b);
    writeback_expected[b.ptr].slot_valid = 2'b01;
    writeback_expected[b.ptr].off[0] = '0;
    writeback_expected[b.ptr].cfi[0] = `HF_CFI_JAL;
    writeback_expected[b.ptr].rvc[0] = 1;
    writeback_expected[b.ptr].target[0] = 48'h28000;
    send(make_block(48'h28000, LAST, 0, 0, 0));
    drain("taken jump across two windows");

    // random paths through branches, jumps and straddles, short enough that no pointer is reused
    restart_all();
    for (int round = 0; round < 6; round++) random_path(40);

    // decode latency of a plain block, of one cut by an early redirect and of one whose F2
    // result comes after fetch
    restart_all();
    latency_check = 1;
    fill(48'hd000, 48'hd000 + WIN);
    send(make_block(48'hd000, LAST, 0, 0, 0));
    drain("decode latency of a block");
    fill(48'hd100, 48'hd104);
    put32(48'hd104, jal(32'h0efc, 0));
    fill(48'hd108, 48'hd100 + WIN);
    fill(48'he000, 48'he000 + WIN);
    b = make_block(48'hd100, LAST, 0, 0, 0);
    b.expect_early = 1;
    b.early_end = OFF_W'(3);
    b.early_taken = 1;
    b.early_target = 48'he000;
    b.early_cfi = `HF_CFI_JAL;
    enter(b);
    fetch_queue.push_back(b);
    path.push_back(b);
    b.last   = OFF_W'(3);
    b.taken  = 1;
    b.target = 48'he000;
    expect_block(b);
    early_wanted++;
    send(make_block(48'hd100 + WIN, LAST, 0, 0, 0), 0);
    next_ptr = b.ptr + 1'b1;
    send(make_block(48'he000, LAST, 0, 0, 0));
    drain("decode latency after an early redirect");
    fill(48'hf000, 48'hf000 + WIN);
    send(make_block(48'hf000, LAST, 0, 0, 9));
    drain("decode latency of a late F2 result");

    // a block cut after its second transfer is not taken and ends before the last parcel; the
    // next block starts at its fall-through inside the window
    restart_all();
    base = 48'h20000;
    fill(base, base + 4);
    put16(base + 4, c_branch(40));
    fill(base + 6, base + 10);
    put32(base + 10, branch(80, 3'b000));
    fill(base + 14, base + WIN - 2);
    put32(base + WIN - 2, random_addi());
    fill(base + WIN + 2, base + 2 * WIN);
    send(make_block(base, OFF_W'(6), 0, 0, 0));
    send(make_block(base + 14, LAST, 0, 0, 0));
    send(make_block(base + WIN, LAST, 0, 0, 0));
    drain("cut block and its fall-through");

    // a cut block ending before a 32-bit instruction at the last parcel does not wait for its
    // second half
    base = 48'h21000;
    fill(base, base + 4);
    put16(base + 4, c_branch(40));
    put16(base + 6, c_branch(60));
    fill(base + 8, base + WIN - 2);
    put32(base + WIN - 2, random_addi());
    fill(base + WIN + 2, base + 2 * WIN);
    send(make_block(base, OFF_W'(3), 0, 0, 0));
    cycles = 0;
    while (expected.size() != 0 && cycles < 100) begin
      @(posedge clk);
      cycles++;
    end
    if (expected.size() != 0) begin
      errors++;
      $display("FAIL cut block held back by the instruction at the last parcel");
    end
    send(make_block(base + 8, LAST, 0, 0, 0));
    send(make_block(base + WIN, LAST, 0, 0, 0));
    drain("cut block before a straddle");

    // a not-taken block whose end falls inside an instruction runs to the last parcel
    base = 48'h22000;
    fill(base, base + 12);
    put32(base + 12, random_addi());
    fill(base + 16, base + WIN);
    fill(base + WIN, base + 2 * WIN);
    b = make_block(base, OFF_W'(6), 0, 0, 0);
    b.expect_early = 1;
    b.early_end = LAST;
    b.early_taken = 0;
    b.early_target = base + WIN;
    b.early_cfi = `HF_CFI_NONE;
    enter(b);
    fetch_queue.push_back(b);
    path.push_back(b);
    b.last = LAST;
    expect_block(b);
    early_wanted++;
    send(make_block(base + 14, LAST, 0, 0, 0), 0);
    next_ptr = b.ptr + 1'b1;
    send(make_block(base + WIN, LAST, 0, 0, 0));
    drain("cut end inside an instruction");

    // a jal after the end of a cut block is not an early redirect, one before it is
    base = 48'h23000;
    fill(base, base + CUT_BRANCH);
    put32(base + CUT_BRANCH, branch(100, 3'b001));
    fill(base + CUT_BRANCH + 4, base + CUT_JAL);
    put32(base + CUT_JAL, jal(int'(48'h24000 - (base + CUT_JAL)), 0));
    fill(base + CUT_JAL + 4, base + 48'h40);
    send(make_block(base, CUT_END, 0, 0, 0));
    send(make_block(base + 2 * CUT_END + 2, parcel_of(base + CUT_JAL) + 1'b1, 1, 48'h24000, 0,
                    `HF_CFI_JAL));
    fill(48'h24000, 48'h24000 + WIN);
    send(make_block(48'h24000, LAST, 0, 0, 0));
    drain("jal after a cut end");
    fill(48'h25000, 48'h25002);
    put32(48'h25002, jal(32'h0ffe, 1));
    fill(48'h25006, 48'h2500a);
    put32(48'h2500a, branch(120, 3'b100));
    fill(48'h2500e, 48'h25040);
    fill(48'h26000, 48'h26000 + WIN);
    b = make_block(48'h25000, OFF_W'(6), 0, 0, 0);
    b.expect_early = 1;
    b.early_end = OFF_W'(2);
    b.early_taken = 1;
    b.early_target = 48'h26000;
    b.early_cfi = `HF_CFI_CALL;
    enter(b);
    fetch_queue.push_back(b);
    path.push_back(b);
    b.last   = OFF_W'(2);
    b.taken  = 1;
    b.target = 48'h26000;
    expect_block(b);
    early_wanted++;
    send(make_block(48'h2500e, LAST, 0, 0, 0), 0);
    next_ptr = b.ptr + 1'b1;
    send(make_block(48'h26000, LAST, 0, 0, 0));
    drain("call before a cut end");
    latency_check = 0;
    if (pass_cycle.size() != 0) begin
      errors++;
      $display("FAIL %0d blocks timed at predecode never reached rename", pass_cycle.size());
    end
    if (early_seen != early_wanted) begin
      errors++;
      $display("FAIL %0d early redirects seen, %0d expected", early_seen, early_wanted);
    end
    if (errors != 0) begin
      $display("FAIL tb_pdec: %0d errors, %0d micro-ops delivered", errors, delivered);
      $fatal(1);
    end
    $display("PASS tb_pdec: %0d micro-ops delivered, %0d write-backs checked", delivered,
             writebacks);
    $finish;
  end

endmodule
