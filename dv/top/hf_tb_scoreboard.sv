`include "hf_defs.vh"

class hf_tb_scoreboard;

  typedef bit [`HF_UOP_W-1:0] uop_t;

  hf_tb_refdec refdec;
  int unsigned checked;
  int unsigned errors;
  int unsigned max_print;
  // checked micro-op whose expected value is made wrong on purpose (+corrupt_uop), to show that
  // a mismatch fails a run whose other failures are listed
  int unsigned corrupt_at;

  // delivery order since the last redirect
  bit have_last;
  bit [`HF_FTQ_PTR_W-1:0] last_ftq;
  bit last_ends_block;
  bit [47:0] last_next_pc;
  bit await_first;
  bit [63:0] first_pc;
  bit first_ptr_known;
  bit last_straddle;
  bit [`HF_FTQ_PTR_W-1:0] first_ptr;
  // address of the next micro-op as predicted: the fall-through, or the target of a direct
  // transfer predicted taken
  bit successor_known;
  bit [47:0] successor_pc;
  bit [47:0] last_pc;

  function new();
    refdec = new;
    checked = 0;
    errors = 0;
    max_print = 10;
    if (!$value$plusargs("corrupt_uop=%d", corrupt_at)) corrupt_at = 0;
    have_last = 0;
    successor_known = 0;
    last_ftq = 0;
    last_ends_block = 0;
    last_next_pc = 0;
    await_first = 0;
    first_pc = 0;
    first_ptr_known = 0;
    first_ptr = 0;
  endfunction

  // the first few of each kind are printed, so one frequent kind does not hide another
  int unsigned kind_count[string];

  function void error(string msg);
    string kind;
    errors++;
    kind = msg.substr(0, (msg.len() < 16 ? msg.len() : 16) - 1);
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    kind_count[kind]++;
    hf_tb_pkg::failure("scoreboard", msg, kind_count[kind] <= max_print ? 1 : -1);
    if (kind_count[kind] == max_print + 1)
      $display("FAILURE scoreboard %s: [%0t] further failures of this kind not printed",
               hf_tb_pkg::run_name, $time);
  endfunction

  static function bit [`HF_FTQ_PTR_W-1:0] ptr_next(bit [`HF_FTQ_PTR_W-1:0] p);
    if (p[`HF_FTQ_IDX_W-1:0] == `HF_FTQ_DEPTH - 1) return {~p[`HF_FTQ_PTR_W-1], 6'd0};
    return p + 1;
  endfunction

  // window parcel of an address, and whether it is the window's last parcel
  static function bit [`HF_OFF_W-1:0] parcel_of(bit [63:0] pc);
    return pc[`HF_WIN_OFF_W-1:1];
  endfunction

  static function bit last_parcel(bit [63:0] pc);
    return pc[`HF_WIN_OFF_W-1:1] == `HF_OFF_W'(`HF_PARCELS - 1);
  endfunction

  static function bit [47:0] pc_of(uop_t u);
    return u[`HF_UOP_PC_LSB+:`HF_UOP_PC_W];
  endfunction

  // a fetch fault carries address bits 63:48 in imm; every other pc is sign-extended
  static function bit [63:0] address_of(uop_t u);
    bit [47:0] pc;
    pc = pc_of(u);
    if (u[`HF_UOP_XCPT] && u[`HF_UOP_XC_LSB+:`HF_XC_W] != `HF_XC_ILL)
      return {u[`HF_UOP_IMM_LSB+:16], pc};
    return {{16{pc[47]}}, pc};
  endfunction

  static function bit [`HF_FTQ_PTR_W-1:0] ftq_of(uop_t u);
    return u[`HF_UOP_FTQ_LSB+:`HF_FTQ_PTR_W];
  endfunction

  static function bit [2:0] cfi_of(uop_t u);
    return u[`HF_UOP_CFI_LSB+:`HF_CFI_W];
  endfunction

  static function string fmt_uop(uop_t u);
    return $sformatf(
        "pc=%h ftq=%0d.%0d op=%0d rd=%h/%b rs1=%h/%b rs2=%h/%b rs3=%h/%b imm=%h rm=%0d rvc=%b cfi=%0d pt=%b xcpt=%b cause=%0d tn=%b",
        u[47:0],
        u[54],
        u[53:48],
        u[62:55],
        u[68:63],
        u[87],
        u[74:69],
        u[88],
        u[80:75],
        u[89],
        u[86:81],
        u[90],
        u[122:91],
        u[125:123],
        u[126],
        u[129:127],
        u[130],
        u[131],
        u[135:132],
        u[136]
    );
  endfunction

  // a redirect restarts delivery at target, in a known block when ptr_known
  function void redirected(bit [63:0] target, bit ptr_known, bit [`HF_FTQ_PTR_W-1:0] ptr);
    have_last = 0;
    last_ends_block = 0;
    await_first = 1;
    first_pc = target;
    first_ptr_known = ptr_known;
    first_ptr = ptr;
  endfunction

  // order rules for every delivered micro-op, on either path
  function void order(uop_t u);
    bit [`HF_FTQ_PTR_W-1:0] ftq;
    bit [47:0] pc;
    ftq = ftq_of(u);
    pc  = pc_of(u);
    if (await_first) begin
      if (pc != first_pc[47:0])
        error($sformatf("first micro-op after redirect at pc %h, expected %h", pc, first_pc[47:0]));
      if (first_ptr_known && ftq != first_ptr)
        error($sformatf(
              "first micro-op after redirect in block %0d.%0d, expected %0d.%0d",
              ftq[6],
              ftq[5:0],
              first_ptr[6],
              first_ptr[5:0]
              ));
    end
    if (ftq[`HF_FTQ_IDX_W-1:0] >= `HF_FTQ_DEPTH)
      error($sformatf("ftq index %0d out of range at pc %h", ftq[5:0], pc));
    if (have_last) begin
      if (ftq != last_ftq && ftq != ptr_next(last_ftq) &&
          !(last_straddle && ftq == ptr_next(ptr_next(last_ftq))))
        error($sformatf(
              "ftq order: %0d.%0d after %0d.%0d at pc %h",
              ftq[6],
              ftq[5:0],
              last_ftq[6],
              last_ftq[5:0],
              pc
              ));
      if (last_ends_block && ftq == last_ftq)
        error(
            $sformatf(
            "micro-op at pc %h follows the exit or fault of its block %0d.%0d", pc, ftq[6], ftq[5:0]
            ));
      else if (ftq == last_ftq && pc != last_next_pc)
        error($sformatf(
              "micro-op at pc %h inside block %0d.%0d does not follow pc %h",
              pc,
              ftq[6],
              ftq[5:0],
              last_next_pc
              ));
      else if (ftq != last_ftq && successor_known && pc != successor_pc)
        error($sformatf(
              "program order: block %0d.%0d starts at pc %h, the predicted successor of pc %h is %h",
              ftq[6],
              ftq[5:0],
              pc,
              last_pc,
              successor_pc
              ));
    end
    if (u[`HF_UOP_PRED_TAKEN] && cfi_of(u) == `HF_CFI_NONE)
      error($sformatf("pred_taken on a micro-op without control transfer: %s", fmt_uop(u)));
    have_last = 1;
    last_ftq = ftq;
    // a fetch fault ends its block; an illegal instruction does not
    last_ends_block = u[`HF_UOP_PRED_TAKEN] ||
        (u[`HF_UOP_XCPT] && u[`HF_UOP_XC_LSB+:`HF_XC_W] != `HF_XC_ILL);
    last_next_pc = pc + (u[`HF_UOP_RVC] ? 48'd2 : 48'd4);
    last_pc = pc;
    successor_known = 1;
    successor_pc = last_next_pc;
    if (u[`HF_UOP_XCPT] && u[`HF_UOP_XC_LSB+:`HF_XC_W] != `HF_XC_ILL) successor_known = 0;
    else if (u[`HF_UOP_PRED_TAKEN]) begin
      successor_known = cfi_of(u) == `HF_CFI_BR || cfi_of(u) == `HF_CFI_JAL ||
          cfi_of(u) == `HF_CFI_CALL;
      successor_pc = pc + 48'(signed'(u[`HF_UOP_IMM_LSB+:`HF_UOP_IMM_W]));
    end
    last_straddle = u[`HF_UOP_PRED_TAKEN] && !u[`HF_UOP_RVC] && last_parcel(64'(pc));
    await_first = 0;
  endfunction

  // field check of a correct-path micro-op against the reference decode
  function bit compare(uop_t u, bit [63:0] pc, bit [31:0] insn, bit [3:0] fault_cause,
                       bit fault_second);
    uop_t exp;
    uop_t mask;
    checked++;
    if (fault_cause != 0) exp = refdec.fetch_fault(pc, fault_cause, fault_second);
    else exp = refdec.decode(pc, insn);
    if (checked == corrupt_at) exp[`HF_UOP_IMM_LSB] = ~exp[`HF_UOP_IMM_LSB];
    mask = '1;
    mask[`HF_UOP_FTQ_LSB+:`HF_FTQ_PTR_W] = '0;
    mask[`HF_UOP_PRED_TAKEN] = 1'b0;
    // length of a failed fetch is not known unless the second parcel failed
    if (fault_cause != 0 && !fault_second) mask[`HF_UOP_RVC] = 1'b0;
    if (((u ^ exp) & mask) != '0) begin
      error($sformatf(
            "micro-op mismatch for insn %h\n  got %s\n  exp %s", insn, fmt_uop(u), fmt_uop(exp)));
      return 0;
    end
    return 1;
  endfunction

endclass
