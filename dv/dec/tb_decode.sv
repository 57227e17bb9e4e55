`include "hf_defs.vh"

module tb_decode;

  localparam [47:0] PC = 48'h0000_8000_1234;
  localparam [6:0] FTQ = 7'h45;

  // register numbers with the file select in bit 5
  localparam int F = 32;

  // operand enables, as a mask
  localparam int RD = 1;
  localparam int S1 = 2;
  localparam int S2 = 4;
  localparam int S3 = 8;

  logic [31:0] insn;
  logic pred_taken;
  logic fetch_fault;
  logic [3:0] fetch_cause;
  logic fetch_tval_next;
  logic fetch_ovf;
  logic [47:0] pc;
  logic [`HF_UOP_W-1:0] uop;

  int checks;
  int errors;

  hf_uopc_decode dut (
      .insn(insn),
      .pc(pc),
      .ftq_ptr(FTQ),
      .pred_taken(pred_taken),
      .fetch_fault(fetch_fault),
      .fetch_cause(fetch_cause),
      .fetch_tval_next(fetch_tval_next),
      .fetch_ovf(fetch_ovf),
      .uop(uop)
  );

  // base-format encoders, from the unprivileged specification
  function automatic logic [31:0] r_type(int funct7, int rs2, int rs1, int funct3, int rd,
                                         int opcode);
    return {funct7[6:0], rs2[4:0], rs1[4:0], funct3[2:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] r4_type(int rs3, int fmt, int rs2, int rs1, int rm, int rd,
                                          int opcode);
    return {rs3[4:0], fmt[1:0], rs2[4:0], rs1[4:0], rm[2:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] i_type(int imm, int rs1, int funct3, int rd, int opcode);
    return {imm[11:0], rs1[4:0], funct3[2:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] s_type(int imm, int rs2, int rs1, int funct3, int opcode);
    return {imm[11:5], rs2[4:0], rs1[4:0], funct3[2:0], imm[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] b_type(int imm, int rs2, int rs1, int funct3);
    return {imm[12], imm[10:5], rs2[4:0], rs1[4:0], funct3[2:0], imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] u_type(int imm20, int rd, int opcode);
    return {imm20[19:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] j_type(int imm, int rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd[4:0], 7'b1101111};
  endfunction

  function automatic logic [31:0] amo(int funct5, bit aq, bit rl, int rs2, int rs1, int funct3,
                                      int rd);
    return {funct5[4:0], aq, rl, rs2[4:0], rs1[4:0], funct3[2:0], rd[4:0], 7'b0101111};
  endfunction

  function automatic logic [`HF_UOP_W-1:0] expect_uop(int op, int rd, int rs1, int rs2, int rs3,
                                                      int enables, logic [31:0] imm, int rm,
                                                      bit rvc, int cfi);
    logic [`HF_UOP_W-1:0] u;
    u = '0;
    u[`HF_UOP_PC_LSB+:`HF_UOP_PC_W] = pc;
    u[`HF_UOP_FTQ_LSB+:7] = FTQ;
    u[`HF_UOP_OP_LSB+:8] = op[7:0];
    u[`HF_UOP_RD_LSB+:6] = rd[5:0];
    u[`HF_UOP_RS1_LSB+:6] = rs1[5:0];
    u[`HF_UOP_RS2_LSB+:6] = rs2[5:0];
    u[`HF_UOP_RS3_LSB+:6] = rs3[5:0];
    u[`HF_UOP_RD_EN] = (enables & RD) != 0;
    u[`HF_UOP_RS1_EN] = (enables & S1) != 0;
    u[`HF_UOP_RS2_EN] = (enables & S2) != 0;
    u[`HF_UOP_RS3_EN] = (enables & S3) != 0;
    u[`HF_UOP_IMM_LSB+:32] = imm;
    u[`HF_UOP_RM_LSB+:3] = rm[2:0];
    u[`HF_UOP_RVC] = rvc;
    u[`HF_UOP_CFI_LSB+:3] = cfi[2:0];
    return u;
  endfunction

  task automatic compare(string name, logic [`HF_UOP_W-1:0] expected);
    #1;
    checks++;
    if (uop !== expected) begin
      errors++;
      $display("FAIL %s insn=%08h", name, insn);
      $display(
          "  got  op=%0d rd=%0d rs1=%0d rs2=%0d rs3=%0d en=%b imm=%08h rm=%0d rvc=%0d cfi=%0d pt=%0d x=%0d c=%0d tn=%0d",
          uop[62:55], uop[68:63], uop[74:69], uop[80:75], uop[86:81], uop[90:87], uop[122:91],
          uop[125:123], uop[126], uop[129:127], uop[130], uop[131], uop[135:132], uop[136]);
      $display(
          "  want op=%0d rd=%0d rs1=%0d rs2=%0d rs3=%0d en=%b imm=%08h rm=%0d rvc=%0d cfi=%0d pt=%0d x=%0d c=%0d tn=%0d",
          expected[62:55], expected[68:63], expected[74:69], expected[80:75], expected[86:81],
          expected[90:87], expected[122:91], expected[125:123], expected[126], expected[129:127],
          expected[130], expected[131], expected[135:132], expected[136]);
      if (uop[47:0] !== expected[47:0] || uop[54:48] !== expected[54:48]) begin
        $display("  pc or ftq differs");
      end
    end
  endtask

  // a legal 32-bit encoding
  task automatic legal(string name, logic [31:0] bits, int op, int rd, int rs1, int rs2, int rs3,
                       int enables, logic [31:0] imm, int rm = 0, int cfi = 0);
    insn = bits;
    compare(name, expect_uop(op, rd, rs1, rs2, rs3, enables, imm, rm, 1'b0, cfi));
  endtask

  // a legal compressed encoding, with its expansion's fields
  task automatic legal_c(string name, logic [15:0] bits, int op, int rd, int rs1, int rs2,
                         int enables, logic [31:0] imm, int cfi = 0);
    insn = {16'h0000, bits};
    compare(name, expect_uop(op, rd, rs1, rs2, 0, enables, imm, 0, 1'b1, cfi));
    // the upper half of a compressed lane is ignored
    insn = {16'hdead, bits};
    compare({name, " (upper half set)"}, expect_uop(op, rd, rs1, rs2, 0, enables, imm, 0, 1'b1, cfi
            ));
  endtask

  task automatic illegal(string name, logic [31:0] bits);
    logic [`HF_UOP_W-1:0] u;
    insn = bits;
    u = expect_uop(`HF_OP_FAULT, 0, 0, 0, 0, 0, bits, 0, 1'b0, 0);
    u[`HF_UOP_XCPT] = 1'b1;
    u[`HF_UOP_XC_LSB+:4] = `HF_XC_ILL;
    compare(name, u);
  endtask

  task automatic illegal_c(string name, logic [15:0] bits);
    logic [`HF_UOP_W-1:0] u;
    insn = {16'hbeef, bits};
    u = expect_uop(`HF_OP_FAULT, 0, 0, 0, 0, 0, {16'h0, bits}, 0, 1'b1, 0);
    u[`HF_UOP_XCPT] = 1'b1;
    u[`HF_UOP_XC_LSB+:4] = `HF_XC_ILL;
    compare(name, u);
  endtask

  localparam int LOAD = 7'b0000011, LOAD_FP = 7'b0000111, MISC_MEM = 7'b0001111;
  localparam int OP_IMM = 7'b0010011, AUIPC = 7'b0010111, OP_IMM_32 = 7'b0011011;
  localparam int STORE = 7'b0100011, STORE_FP = 7'b0100111, OP = 7'b0110011;
  localparam int LUI = 7'b0110111, OP_32 = 7'b0111011, MADD = 7'b1000011, MSUB = 7'b1000111;
  localparam int NMSUB = 7'b1001011, NMADD = 7'b1001111, OP_FP = 7'b1010011;
  localparam int JALR = 7'b1100111, SYSTEM = 7'b1110011;

  localparam int BR = `HF_CFI_BR, JAL = `HF_CFI_JAL, CALL = `HF_CFI_CALL;
  localparam int IJMP = `HF_CFI_JALR, ICALL = `HF_CFI_ICALL, RET = `HF_CFI_RET;

  task automatic base_integer();
    legal("lui", u_type(20'h12345, 5, LUI), `HF_OP_LUI, 5, 0, 0, 0, RD, 32'h1234_5000);
    legal("lui x0", u_type(20'h80000, 0, LUI), `HF_OP_LUI, 0, 0, 0, 0, 0, 32'h8000_0000);
    legal("auipc", u_type(20'hfffff, 10, AUIPC), `HF_OP_AUIPC, 10, 0, 0, 0, RD, 32'hffff_f000);
    legal("jal ra", j_type(-2048, 1), `HF_OP_JAL, 1, 0, 0, 0, RD, -2048, 0, CALL);
    legal("jal t0", j_type(4, 5), `HF_OP_JAL, 5, 0, 0, 0, RD, 4, 0, CALL);
    legal("jal x0", j_type(20'h7fffe, 0), `HF_OP_JAL, 0, 0, 0, 0, 0, 32'h0007_fffe, 0, JAL);
    legal("jal max back", j_type(-1048576, 3), `HF_OP_JAL, 3, 0, 0, 0, RD, -1048576, 0, JAL);
    legal("ret", 32'h0000_8067, `HF_OP_JALR, 0, 1, 0, 0, S1, 0, 0, RET);
    legal("jalr x0 t0", i_type(0, 5, 0, 0, JALR), `HF_OP_JALR, 0, 5, 0, 0, S1, 0, 0, RET);
    legal("jalr ra", i_type(8, 5, 0, 1, JALR), `HF_OP_JALR, 1, 5, 0, 0, RD | S1, 8, 0, ICALL);
    legal("jalr t0 ra", i_type(-4, 1, 0, 5, JALR), `HF_OP_JALR, 5, 1, 0, 0, RD | S1, -4, 0, ICALL);
    legal("jalr x3", i_type(-4, 7, 0, 3, JALR), `HF_OP_JALR, 3, 7, 0, 0, RD | S1, -4, 0, IJMP);
    legal("jalr x0 a5", i_type(2047, 15, 0, 0, JALR), `HF_OP_JALR, 0, 15, 0, 0, S1, 2047, 0, IJMP);
    illegal("jalr funct3", i_type(0, 1, 1, 0, JALR));

    legal("beq", b_type(-4096, 2, 1, 0), `HF_OP_BEQ, 0, 1, 2, 0, S1 | S2, -4096, 0, BR);
    legal("bne", b_type(4094, 0, 10, 1), `HF_OP_BNE, 0, 10, 0, 0, S1 | S2, 4094, 0, BR);
    legal("blt", b_type(8, 4, 3, 4), `HF_OP_BLT, 0, 3, 4, 0, S1 | S2, 8, 0, BR);
    legal("bge", b_type(-2, 31, 30, 5), `HF_OP_BGE, 0, 30, 31, 0, S1 | S2, -2, 0, BR);
    legal("bltu", b_type(2048, 6, 7, 6), `HF_OP_BLTU, 0, 7, 6, 0, S1 | S2, 2048, 0, BR);
    legal("bgeu", b_type(16, 9, 8, 7), `HF_OP_BGEU, 0, 8, 9, 0, S1 | S2, 16, 0, BR);
    illegal("branch funct3 2", b_type(16, 9, 8, 2));
    illegal("branch funct3 3", b_type(16, 9, 8, 3));

    legal("lb", i_type(-1, 4, 0, 3, LOAD), `HF_OP_LB, 3, 4, 0, 0, RD | S1, -1);
    legal("lh", i_type(2, 4, 1, 3, LOAD), `HF_OP_LH, 3, 4, 0, 0, RD | S1, 2);
    legal("lw", i_type(-2048, 4, 2, 3, LOAD), `HF_OP_LW, 3, 4, 0, 0, RD | S1, -2048);
    legal("ld", i_type(2047, 2, 3, 31, LOAD), `HF_OP_LD, 31, 2, 0, 0, RD | S1, 2047);
    legal("lbu", i_type(0, 0, 4, 1, LOAD), `HF_OP_LBU, 1, 0, 0, 0, RD | S1, 0);
    legal("lhu", i_type(6, 8, 5, 9, LOAD), `HF_OP_LHU, 9, 8, 0, 0, RD | S1, 6);
    legal("lwu x0", i_type(4, 8, 6, 0, LOAD), `HF_OP_LWU, 0, 8, 0, 0, S1, 4);
    illegal("load funct3 7", i_type(4, 8, 7, 1, LOAD));

    legal("sb", s_type(2047, 5, 6, 0, STORE), `HF_OP_SB, 0, 6, 5, 0, S1 | S2, 2047);
    legal("sh", s_type(-2048, 5, 6, 1, STORE), `HF_OP_SH, 0, 6, 5, 0, S1 | S2, -2048);
    legal("sw", s_type(-1, 0, 2, 2, STORE), `HF_OP_SW, 0, 2, 0, 0, S1 | S2, -1);
    legal("sd", s_type(40, 17, 2, 3, STORE), `HF_OP_SD, 0, 2, 17, 0, S1 | S2, 40);
    illegal("store funct3 4", s_type(40, 17, 2, 4, STORE));

    legal("nop", 32'h0000_0013, `HF_OP_ADDI, 0, 0, 0, 0, S1, 0);
    legal("addi", i_type(-5, 11, 0, 10, OP_IMM), `HF_OP_ADDI, 10, 11, 0, 0, RD | S1, -5);
    legal("slti", i_type(100, 1, 2, 2, OP_IMM), `HF_OP_SLTI, 2, 1, 0, 0, RD | S1, 100);
    legal("sltiu", i_type(-1, 1, 3, 2, OP_IMM), `HF_OP_SLTIU, 2, 1, 0, 0, RD | S1, -1);
    legal("xori", i_type(-1, 3, 4, 3, OP_IMM), `HF_OP_XORI, 3, 3, 0, 0, RD | S1, -1);
    legal("ori", i_type(1365, 4, 6, 5, OP_IMM), `HF_OP_ORI, 5, 4, 0, 0, RD | S1, 1365);
    legal("andi", i_type(255, 6, 7, 7, OP_IMM), `HF_OP_ANDI, 7, 6, 0, 0, RD | S1, 255);
    legal("slli 63", i_type(63, 2, 1, 1, OP_IMM), `HF_OP_SLLI, 1, 2, 0, 0, RD | S1, 63);
    legal("srli 33", i_type(33, 2, 5, 1, OP_IMM), `HF_OP_SRLI, 1, 2, 0, 0, RD | S1, 33);
    legal("srai 5", i_type(12'h405, 2, 5, 1, OP_IMM), `HF_OP_SRAI, 1, 2, 0, 0, RD | S1, 5);
    legal("srai 63", i_type(12'h43f, 9, 5, 9, OP_IMM), `HF_OP_SRAI, 9, 9, 0, 0, RD | S1, 63);
    illegal("slli funct6", i_type(12'h040, 2, 1, 1, OP_IMM));
    illegal("slli bit 30", i_type(12'h401, 2, 1, 1, OP_IMM));
    illegal("srai bit 31", i_type(12'hc05, 2, 5, 1, OP_IMM));
    illegal("srli bit 29", i_type(12'h205, 2, 5, 1, OP_IMM));

    legal("add", r_type(0, 3, 2, 0, 1, OP), `HF_OP_ADD, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("sub", r_type(32, 3, 2, 0, 1, OP), `HF_OP_SUB, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("sll", r_type(0, 3, 2, 1, 1, OP), `HF_OP_SLL, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("slt", r_type(0, 3, 2, 2, 1, OP), `HF_OP_SLT, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("sltu", r_type(0, 3, 2, 3, 1, OP), `HF_OP_SLTU, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("xor", r_type(0, 3, 2, 4, 1, OP), `HF_OP_XOR, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("srl", r_type(0, 3, 2, 5, 1, OP), `HF_OP_SRL, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("sra", r_type(32, 3, 2, 5, 1, OP), `HF_OP_SRA, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("or", r_type(0, 3, 2, 6, 1, OP), `HF_OP_OR, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("and x0", r_type(0, 3, 2, 7, 0, OP), `HF_OP_AND, 0, 2, 3, 0, S1 | S2, 0);
    illegal("sub funct3 1", r_type(32, 3, 2, 1, 1, OP));
    illegal("op funct7 2", r_type(2, 3, 2, 0, 1, OP));
    illegal("op funct7 64", r_type(64, 3, 2, 0, 1, OP));

    legal("addiw", i_type(-1, 2, 0, 1, OP_IMM_32), `HF_OP_ADDIW, 1, 2, 0, 0, RD | S1, -1);
    legal("slliw", i_type(31, 2, 1, 1, OP_IMM_32), `HF_OP_SLLIW, 1, 2, 0, 0, RD | S1, 31);
    legal("srliw", i_type(7, 2, 5, 1, OP_IMM_32), `HF_OP_SRLIW, 1, 2, 0, 0, RD | S1, 7);
    legal("sraiw", i_type(12'h41f, 2, 5, 1, OP_IMM_32), `HF_OP_SRAIW, 1, 2, 0, 0, RD | S1, 31);
    illegal("slliw shamt 5", i_type(32, 2, 1, 1, OP_IMM_32));
    illegal("sraiw shamt 5", i_type(12'h420, 2, 5, 1, OP_IMM_32));
    illegal("op-imm-32 funct3 2", i_type(1, 2, 2, 1, OP_IMM_32));
    legal("addw", r_type(0, 3, 2, 0, 1, OP_32), `HF_OP_ADDW, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("subw", r_type(32, 3, 2, 0, 1, OP_32), `HF_OP_SUBW, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("sllw", r_type(0, 3, 2, 1, 1, OP_32), `HF_OP_SLLW, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("srlw", r_type(0, 3, 2, 5, 1, OP_32), `HF_OP_SRLW, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("sraw", r_type(32, 3, 2, 5, 1, OP_32), `HF_OP_SRAW, 1, 2, 3, 0, RD | S1 | S2, 0);
    illegal("op-32 funct3 2", r_type(0, 3, 2, 2, 1, OP_32));
    illegal("op-32 sub funct3 1", r_type(32, 3, 2, 1, 1, OP_32));

    legal("fence iorw", 32'h0ff0_000f, `HF_OP_FENCE, 0, 0, 0, 0, 0, 32'h0ff);
    legal("fence.tso", 32'h8330_000f, `HF_OP_FENCE, 0, 0, 0, 0, 0, 32'h833);
    legal("fence rd rs1 set", i_type(12'h0ff, 5, 0, 6, MISC_MEM), `HF_OP_FENCE, 0, 0, 0, 0, 0,
          32'h0ff);
    legal("fence.i", 32'h0000_100f, `HF_OP_FENCE_I, 0, 0, 0, 0, 0, 0);
    legal("fence.i fields set", i_type(12'h123, 5, 1, 6, MISC_MEM), `HF_OP_FENCE_I, 0, 0, 0, 0, 0,
          0);
    illegal("misc-mem funct3 2", i_type(0, 0, 2, 0, MISC_MEM));
  endtask

  task automatic system_and_m();
    legal("ecall", 32'h0000_0073, `HF_OP_ECALL, 0, 0, 0, 0, 0, 0);
    legal("ebreak", 32'h0010_0073, `HF_OP_EBREAK, 0, 0, 0, 0, 0, 0);
    legal("sret", 32'h1020_0073, `HF_OP_SRET, 0, 0, 0, 0, 0, 0);
    legal("mret", 32'h3020_0073, `HF_OP_MRET, 0, 0, 0, 0, 0, 0);
    legal("wfi", 32'h1050_0073, `HF_OP_WFI, 0, 0, 0, 0, 0, 0);
    legal("sfence.vma", r_type(9, 2, 1, 0, 0, SYSTEM), `HF_OP_SFENCE_VMA, 0, 1, 2, 0, S1 | S2, 0);
    legal("sfence.vma x0 x0", 32'h1200_0073, `HF_OP_SFENCE_VMA, 0, 0, 0, 0, S1 | S2, 0);
    illegal("sfence.vma rd", r_type(9, 2, 1, 0, 3, SYSTEM));
    illegal("ecall rd", 32'h0000_00f3);
    illegal("ecall rs1", 32'h0000_8073);
    illegal("uret", 32'h0020_0073);
    illegal("mret rs1", 32'h3020_8073);
    illegal("system funct3 4", i_type(0, 1, 4, 2, SYSTEM));
    legal("csrrw", i_type(12'h300, 2, 1, 1, SYSTEM), `HF_OP_CSRRW, 1, 2, 0, 0, RD | S1, 32'h300);
    legal("csrrs rdcycle", i_type(12'hc00, 0, 2, 10, SYSTEM), `HF_OP_CSRRS, 10, 0, 0, 0, RD | S1,
          32'hc00);
    legal("csrrc x0", i_type(12'hfff, 3, 3, 0, SYSTEM), `HF_OP_CSRRC, 0, 3, 0, 0, S1, 32'hfff);
    legal("csrrwi", i_type(12'h7ff, 31, 5, 3, SYSTEM), `HF_OP_CSRRWI, 3, 31, 0, 0, RD, 32'h7ff);
    legal("csrrsi", i_type(12'h800, 1, 6, 4, SYSTEM), `HF_OP_CSRRSI, 4, 1, 0, 0, RD, 32'h800);
    legal("csrrci", i_type(12'h001, 0, 7, 0, SYSTEM), `HF_OP_CSRRCI, 0, 0, 0, 0, 0, 32'h001);

    legal("mul", r_type(1, 3, 2, 0, 1, OP), `HF_OP_MUL, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("mulh", r_type(1, 3, 2, 1, 1, OP), `HF_OP_MULH, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("mulhsu", r_type(1, 3, 2, 2, 1, OP), `HF_OP_MULHSU, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("mulhu", r_type(1, 3, 2, 3, 1, OP), `HF_OP_MULHU, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("div", r_type(1, 3, 2, 4, 1, OP), `HF_OP_DIV, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("divu", r_type(1, 3, 2, 5, 1, OP), `HF_OP_DIVU, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("rem", r_type(1, 3, 2, 6, 1, OP), `HF_OP_REM, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("remu", r_type(1, 3, 2, 7, 1, OP), `HF_OP_REMU, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("mulw", r_type(1, 3, 2, 0, 1, OP_32), `HF_OP_MULW, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("divw", r_type(1, 3, 2, 4, 1, OP_32), `HF_OP_DIVW, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("divuw", r_type(1, 3, 2, 5, 1, OP_32), `HF_OP_DIVUW, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("remw", r_type(1, 3, 2, 6, 1, OP_32), `HF_OP_REMW, 1, 2, 3, 0, RD | S1 | S2, 0);
    legal("remuw", r_type(1, 3, 2, 7, 1, OP_32), `HF_OP_REMUW, 1, 2, 3, 0, RD | S1 | S2, 0);
    illegal("mulhw", r_type(1, 3, 2, 1, 1, OP_32));
    illegal("mulhuw", r_type(1, 3, 2, 3, 1, OP_32));
  endtask

  task automatic atomics();
    legal("lr.w aq", amo(2, 1, 0, 0, 2, 2, 1), `HF_OP_LR_W, 1, 2, 0, 0, RD | S1, 2);
    legal("lr.d", amo(2, 0, 0, 0, 5, 3, 6), `HF_OP_LR_D, 6, 5, 0, 0, RD | S1, 0);
    illegal("lr.w rs2", amo(2, 0, 0, 1, 2, 2, 1));
    legal("sc.w rl", amo(3, 0, 1, 4, 5, 2, 3), `HF_OP_SC_W, 3, 5, 4, 0, RD | S1 | S2, 1);
    legal("sc.d aqrl", amo(3, 1, 1, 4, 5, 3, 3), `HF_OP_SC_D, 3, 5, 4, 0, RD | S1 | S2, 3);
    legal("amoswap.w", amo(1, 1, 1, 7, 8, 2, 9), `HF_OP_AMOSWAP_W, 9, 8, 7, 0, RD | S1 | S2, 3);
    legal("amoadd.w x0", amo(0, 0, 0, 7, 8, 2, 0), `HF_OP_AMOADD_W, 0, 8, 7, 0, S1 | S2, 0);
    legal("amoxor.w", amo(4, 0, 0, 7, 8, 2, 9), `HF_OP_AMOXOR_W, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amoand.w", amo(12, 0, 0, 7, 8, 2, 9), `HF_OP_AMOAND_W, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amoor.w", amo(8, 0, 0, 7, 8, 2, 9), `HF_OP_AMOOR_W, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amomin.w", amo(16, 0, 0, 7, 8, 2, 9), `HF_OP_AMOMIN_W, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amomax.w", amo(20, 0, 0, 7, 8, 2, 9), `HF_OP_AMOMAX_W, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amominu.w", amo(24, 0, 0, 7, 8, 2, 9), `HF_OP_AMOMINU_W, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amomaxu.w", amo(28, 0, 0, 7, 8, 2, 9), `HF_OP_AMOMAXU_W, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amoswap.d", amo(1, 0, 1, 7, 8, 3, 9), `HF_OP_AMOSWAP_D, 9, 8, 7, 0, RD | S1 | S2, 1);
    legal("amoadd.d", amo(0, 1, 0, 7, 8, 3, 9), `HF_OP_AMOADD_D, 9, 8, 7, 0, RD | S1 | S2, 2);
    legal("amoxor.d", amo(4, 0, 0, 7, 8, 3, 9), `HF_OP_AMOXOR_D, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amoand.d", amo(12, 0, 0, 7, 8, 3, 9), `HF_OP_AMOAND_D, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amoor.d", amo(8, 0, 0, 7, 8, 3, 9), `HF_OP_AMOOR_D, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amomin.d", amo(16, 0, 0, 7, 8, 3, 9), `HF_OP_AMOMIN_D, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amomax.d", amo(20, 0, 0, 7, 8, 3, 9), `HF_OP_AMOMAX_D, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amominu.d", amo(24, 0, 0, 7, 8, 3, 9), `HF_OP_AMOMINU_D, 9, 8, 7, 0, RD | S1 | S2, 0);
    legal("amomaxu.d", amo(28, 0, 0, 7, 8, 3, 9), `HF_OP_AMOMAXU_D, 9, 8, 7, 0, RD | S1 | S2, 0);
    illegal("amo funct3 0", amo(1, 0, 0, 7, 8, 0, 9));
    illegal("amo funct3 4", amo(1, 0, 0, 7, 8, 4, 9));
    illegal("amo funct5 5", amo(5, 0, 0, 7, 8, 2, 9));
    illegal("amo funct5 31", amo(31, 0, 0, 7, 8, 3, 9));
  endtask

  task automatic floating_point();
    legal("flw", i_type(8, 2, 2, 1, LOAD_FP), `HF_OP_FLW, F + 1, 2, 0, 0, RD | S1, 8);
    legal("fld f0", i_type(-8, 0, 3, 0, LOAD_FP), `HF_OP_FLD, F + 0, 0, 0, 0, RD | S1, -8);
    illegal("flh", i_type(8, 2, 1, 1, LOAD_FP));
    illegal("load-fp funct3 0", i_type(8, 2, 0, 1, LOAD_FP));
    legal("fsw", s_type(-8, 3, 4, 2, STORE_FP), `HF_OP_FSW, 0, 4, F + 3, 0, S1 | S2, -8);
    legal("fsd", s_type(2040, 31, 2, 3, STORE_FP), `HF_OP_FSD, 0, 2, F + 31, 0, S1 | S2, 2040);
    illegal("fsq", s_type(8, 3, 4, 4, STORE_FP));

    legal("fmadd.s", r4_type(4, 0, 3, 2, 0, 1, MADD), `HF_OP_FMADD_S, F + 1, F + 2, F + 3, F + 4,
          RD | S1 | S2 | S3, 0, 0);
    legal("fmsub.d dyn", r4_type(31, 1, 30, 29, 7, 28, MSUB), `HF_OP_FMSUB_D, F + 28, F + 29,
          F + 30, F + 31, RD | S1 | S2 | S3, 0, 7);
    legal("fnmsub.s", r4_type(4, 0, 3, 2, 2, 1, NMSUB), `HF_OP_FNMSUB_S, F + 1, F + 2, F + 3, F + 4,
          RD | S1 | S2 | S3, 0, 2);
    legal("fnmadd.d", r4_type(4, 1, 3, 2, 4, 0, NMADD), `HF_OP_FNMADD_D, F + 0, F + 2, F + 3, F + 4,
          RD | S1 | S2 | S3, 0, 4);
    legal("fmadd.d", r4_type(4, 1, 3, 2, 1, 1, MADD), `HF_OP_FMADD_D, F + 1, F + 2, F + 3, F + 4,
          RD | S1 | S2 | S3, 0, 1);
    legal("fmsub.s", r4_type(4, 0, 3, 2, 3, 1, MSUB), `HF_OP_FMSUB_S, F + 1, F + 2, F + 3, F + 4,
          RD | S1 | S2 | S3, 0, 3);
    legal("fnmsub.d", r4_type(4, 1, 3, 2, 0, 1, NMSUB), `HF_OP_FNMSUB_D, F + 1, F + 2, F + 3, F + 4,
          RD | S1 | S2 | S3, 0, 0);
    legal("fnmadd.s", r4_type(4, 0, 3, 2, 0, 1, NMADD), `HF_OP_FNMADD_S, F + 1, F + 2, F + 3, F + 4,
          RD | S1 | S2 | S3, 0, 0);
    illegal("fmadd.h", r4_type(4, 2, 3, 2, 0, 1, MADD));
    illegal("fmadd.q", r4_type(4, 3, 3, 2, 0, 1, MADD));
    illegal("fmadd.s rm 5", r4_type(4, 0, 3, 2, 5, 1, MADD));
    illegal("fnmadd.d rm 6", r4_type(4, 1, 3, 2, 6, 1, NMADD));

    legal("fadd.s", r_type(7'h00, 3, 2, 1, 1, OP_FP), `HF_OP_FADD_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0, 1);
    legal("fadd.d", r_type(7'h01, 3, 2, 7, 1, OP_FP), `HF_OP_FADD_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0, 7);
    legal("fsub.s", r_type(7'h04, 3, 2, 0, 1, OP_FP), `HF_OP_FSUB_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0, 0);
    legal("fsub.d", r_type(7'h05, 3, 2, 2, 1, OP_FP), `HF_OP_FSUB_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0, 2);
    legal("fmul.s", r_type(7'h08, 3, 2, 3, 1, OP_FP), `HF_OP_FMUL_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0, 3);
    legal("fmul.d", r_type(7'h09, 3, 2, 4, 1, OP_FP), `HF_OP_FMUL_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0, 4);
    legal("fdiv.s", r_type(7'h0c, 3, 2, 0, 1, OP_FP), `HF_OP_FDIV_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0, 0);
    legal("fdiv.d", r_type(7'h0d, 3, 2, 7, 1, OP_FP), `HF_OP_FDIV_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0, 7);
    legal("fsqrt.s", r_type(7'h2c, 0, 2, 0, 1, OP_FP), `HF_OP_FSQRT_S, F + 1, F + 2, 0, 0, RD | S1,
          0, 0);
    legal("fsqrt.d", r_type(7'h2d, 0, 2, 1, 1, OP_FP), `HF_OP_FSQRT_D, F + 1, F + 2, 0, 0, RD | S1,
          0, 1);
    illegal("fsqrt.d rs2", r_type(7'h2d, 1, 2, 1, 1, OP_FP));
    illegal("fadd.s rm 5", r_type(7'h00, 3, 2, 5, 1, OP_FP));
    illegal("fdiv.d rm 6", r_type(7'h0d, 3, 2, 6, 1, OP_FP));
    illegal("fadd.q", r_type(7'h03, 3, 2, 0, 1, OP_FP));
    illegal("fadd.h", r_type(7'h02, 3, 2, 0, 1, OP_FP));
    legal("fsgnj.s", r_type(7'h10, 3, 2, 0, 1, OP_FP), `HF_OP_FSGNJ_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    legal("fsgnjn.s", r_type(7'h10, 3, 2, 1, 1, OP_FP), `HF_OP_FSGNJN_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    legal("fsgnjx.s", r_type(7'h10, 3, 2, 2, 1, OP_FP), `HF_OP_FSGNJX_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    legal("fsgnj.d", r_type(7'h11, 3, 2, 0, 1, OP_FP), `HF_OP_FSGNJ_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    legal("fsgnjn.d", r_type(7'h11, 3, 2, 1, 1, OP_FP), `HF_OP_FSGNJN_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    legal("fsgnjx.d", r_type(7'h11, 3, 2, 2, 1, OP_FP), `HF_OP_FSGNJX_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    illegal("fsgnj funct3 3", r_type(7'h10, 3, 2, 3, 1, OP_FP));
    legal("fmin.s", r_type(7'h14, 3, 2, 0, 1, OP_FP), `HF_OP_FMIN_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    legal("fmax.s", r_type(7'h14, 3, 2, 1, 1, OP_FP), `HF_OP_FMAX_S, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    legal("fmin.d", r_type(7'h15, 3, 2, 0, 1, OP_FP), `HF_OP_FMIN_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    legal("fmax.d", r_type(7'h15, 3, 2, 1, 1, OP_FP), `HF_OP_FMAX_D, F + 1, F + 2, F + 3, 0,
          RD | S1 | S2, 0);
    illegal("fmin funct3 2", r_type(7'h14, 3, 2, 2, 1, OP_FP));
    legal("fcvt.s.d", r_type(7'h20, 1, 2, 0, 1, OP_FP), `HF_OP_FCVT_S_D, F + 1, F + 2, 0, 0,
          RD | S1, 0, 0);
    legal("fcvt.d.s", r_type(7'h21, 0, 2, 7, 1, OP_FP), `HF_OP_FCVT_D_S, F + 1, F + 2, 0, 0,
          RD | S1, 0, 7);
    illegal("fcvt.s.h", r_type(7'h20, 2, 2, 0, 1, OP_FP));
    illegal("fcvt.d.q", r_type(7'h21, 3, 2, 0, 1, OP_FP));
    legal("fcvt.w.s", r_type(7'h60, 0, 2, 1, 1, OP_FP), `HF_OP_FCVT_W_S, 1, F + 2, 0, 0, RD | S1, 0,
          1);
    legal("fcvt.wu.s", r_type(7'h60, 1, 2, 1, 1, OP_FP), `HF_OP_FCVT_WU_S, 1, F + 2, 0, 0, RD | S1,
          0, 1);
    legal("fcvt.l.s", r_type(7'h60, 2, 2, 1, 1, OP_FP), `HF_OP_FCVT_L_S, 1, F + 2, 0, 0, RD | S1, 0,
          1);
    legal("fcvt.lu.s", r_type(7'h60, 3, 2, 1, 1, OP_FP), `HF_OP_FCVT_LU_S, 1, F + 2, 0, 0, RD | S1,
          0, 1);
    legal("fcvt.w.d", r_type(7'h61, 0, 2, 1, 1, OP_FP), `HF_OP_FCVT_W_D, 1, F + 2, 0, 0, RD | S1, 0,
          1);
    legal("fcvt.wu.d", r_type(7'h61, 1, 2, 1, 1, OP_FP), `HF_OP_FCVT_WU_D, 1, F + 2, 0, 0, RD | S1,
          0, 1);
    legal("fcvt.l.d", r_type(7'h61, 2, 2, 1, 1, OP_FP), `HF_OP_FCVT_L_D, 1, F + 2, 0, 0, RD | S1, 0,
          1);
    legal("fcvt.lu.d x0", r_type(7'h61, 3, 2, 1, 0, OP_FP), `HF_OP_FCVT_LU_D, 0, F + 2, 0, 0, S1, 0,
          1);
    illegal("fcvt.w.s rs2 4", r_type(7'h60, 4, 2, 1, 1, OP_FP));
    legal("fcvt.s.w", r_type(7'h68, 0, 2, 1, 1, OP_FP), `HF_OP_FCVT_S_W, F + 1, 2, 0, 0, RD | S1, 0,
          1);
    legal("fcvt.s.wu", r_type(7'h68, 1, 2, 1, 1, OP_FP), `HF_OP_FCVT_S_WU, F + 1, 2, 0, 0, RD | S1,
          0, 1);
    legal("fcvt.s.l", r_type(7'h68, 2, 2, 1, 1, OP_FP), `HF_OP_FCVT_S_L, F + 1, 2, 0, 0, RD | S1, 0,
          1);
    legal("fcvt.s.lu", r_type(7'h68, 3, 2, 1, 1, OP_FP), `HF_OP_FCVT_S_LU, F + 1, 2, 0, 0, RD | S1,
          0, 1);
    legal("fcvt.d.w", r_type(7'h69, 0, 2, 0, 1, OP_FP), `HF_OP_FCVT_D_W, F + 1, 2, 0, 0, RD | S1, 0,
          0);
    legal("fcvt.d.wu", r_type(7'h69, 1, 2, 0, 1, OP_FP), `HF_OP_FCVT_D_WU, F + 1, 2, 0, 0, RD | S1,
          0, 0);
    legal("fcvt.d.l", r_type(7'h69, 2, 2, 0, 1, OP_FP), `HF_OP_FCVT_D_L, F + 1, 2, 0, 0, RD | S1, 0,
          0);
    legal("fcvt.d.lu", r_type(7'h69, 3, 2, 0, 1, OP_FP), `HF_OP_FCVT_D_LU, F + 1, 2, 0, 0, RD | S1,
          0, 0);
    illegal("fcvt.d.w rm 5", r_type(7'h69, 0, 2, 5, 1, OP_FP));
    legal("fmv.x.w", r_type(7'h70, 0, 2, 0, 1, OP_FP), `HF_OP_FMV_X_W, 1, F + 2, 0, 0, RD | S1, 0);
    legal("fclass.s", r_type(7'h70, 0, 2, 1, 1, OP_FP), `HF_OP_FCLASS_S, 1, F + 2, 0, 0, RD | S1,
          0);
    legal("fmv.x.d", r_type(7'h71, 0, 2, 0, 1, OP_FP), `HF_OP_FMV_X_D, 1, F + 2, 0, 0, RD | S1, 0);
    legal("fclass.d", r_type(7'h71, 0, 2, 1, 1, OP_FP), `HF_OP_FCLASS_D, 1, F + 2, 0, 0, RD | S1,
          0);
    illegal("fmv.x.w funct3 2", r_type(7'h70, 0, 2, 2, 1, OP_FP));
    illegal("fmv.x.w rs2", r_type(7'h70, 1, 2, 0, 1, OP_FP));
    legal("fmv.w.x", r_type(7'h78, 0, 2, 0, 1, OP_FP), `HF_OP_FMV_W_X, F + 1, 2, 0, 0, RD | S1, 0);
    legal("fmv.d.x", r_type(7'h79, 0, 2, 0, 1, OP_FP), `HF_OP_FMV_D_X, F + 1, 2, 0, 0, RD | S1, 0);
    illegal("fmv.w.x funct3 1", r_type(7'h78, 0, 2, 1, 1, OP_FP));
    legal("fle.s", r_type(7'h50, 3, 2, 0, 1, OP_FP), `HF_OP_FLE_S, 1, F + 2, F + 3, 0, RD | S1 | S2,
          0);
    legal("flt.s", r_type(7'h50, 3, 2, 1, 1, OP_FP), `HF_OP_FLT_S, 1, F + 2, F + 3, 0, RD | S1 | S2,
          0);
    legal("feq.s", r_type(7'h50, 3, 2, 2, 1, OP_FP), `HF_OP_FEQ_S, 1, F + 2, F + 3, 0, RD | S1 | S2,
          0);
    legal("fle.d", r_type(7'h51, 3, 2, 0, 1, OP_FP), `HF_OP_FLE_D, 1, F + 2, F + 3, 0, RD | S1 | S2,
          0);
    legal("flt.d", r_type(7'h51, 3, 2, 1, 1, OP_FP), `HF_OP_FLT_D, 1, F + 2, F + 3, 0, RD | S1 | S2,
          0);
    legal("feq.d x0", r_type(7'h51, 3, 2, 2, 0, OP_FP), `HF_OP_FEQ_D, 0, F + 2, F + 3, 0, S1 | S2,
          0);
    illegal("feq funct3 3", r_type(7'h50, 3, 2, 3, 1, OP_FP));
  endtask

  task automatic other_illegal();
    illegal("all ones", 32'hffff_ffff);
    illegal("opcode 7f", 32'h0000_007f);
    illegal("custom-0", 32'h0000_000b);
    illegal("custom-1", 32'h0000_002b);
    illegal("vector", 32'h0000_0057);
    illegal("op-imm-64 rv128", 32'h0000_005b);
    illegal("48-bit prefix", 32'h0000_001f);
  endtask

  // compressed encodings; hex values checked against the GNU assembler
  task automatic compressed();
    legal_c("c.addi4spn", 16'h1fe0, `HF_OP_ADDI, 8, 2, 0, RD | S1, 1020);
    legal_c("c.fld", 16'h3ffc, `HF_OP_FLD, F + 15, 15, 0, RD | S1, 248);
    legal_c("c.lw", 16'h5de8, `HF_OP_LW, 10, 11, 0, RD | S1, 124);
    legal_c("c.ld", 16'h7e64, `HF_OP_LD, 9, 12, 0, RD | S1, 248);
    legal_c("c.fsd", 16'ha500, `HF_OP_FSD, 0, 10, F + 8, S1 | S2, 8);
    legal_c("c.sw", 16'hc0bc, `HF_OP_SW, 0, 9, 15, S1 | S2, 64);
    legal_c("c.sd", 16'he754, `HF_OP_SD, 0, 14, 13, S1 | S2, 136);
    legal_c("c.nop", 16'h0001, `HF_OP_ADDI, 0, 0, 0, S1, 0);
    legal_c("c.addi", 16'h1501, `HF_OP_ADDI, 10, 10, 0, RD | S1, -32);
    legal_c("c.addi hint", 16'h0005, `HF_OP_ADDI, 0, 0, 0, S1, 1);
    legal_c("c.addiw", 16'h237d, `HF_OP_ADDIW, 6, 6, 0, RD | S1, 31);
    legal_c("c.li", 16'h57fd, `HF_OP_ADDI, 15, 0, 0, RD | S1, -1);
    legal_c("c.addi16sp neg", 16'h7101, `HF_OP_ADDI, 2, 2, 0, RD | S1, -512);
    legal_c("c.addi16sp pos", 16'h617d, `HF_OP_ADDI, 2, 2, 0, RD | S1, 496);
    legal_c("c.lui neg", 16'h7381, `HF_OP_LUI, 7, 0, 0, RD, 32'hfffe_0000);
    legal_c("c.lui", 16'h6d85, `HF_OP_LUI, 27, 0, 0, RD, 32'h0000_1000);
    legal_c("c.srli", 16'h907d, `HF_OP_SRLI, 8, 8, 0, RD | S1, 63);
    legal_c("c.srai", 16'h8585, `HF_OP_SRAI, 11, 11, 0, RD | S1, 1);
    legal_c("c.andi", 16'h9a7d, `HF_OP_ANDI, 12, 12, 0, RD | S1, -1);
    legal_c("c.sub", 16'h8c05, `HF_OP_SUB, 8, 8, 9, RD | S1 | S2, 0);
    legal_c("c.xor", 16'h8d2d, `HF_OP_XOR, 10, 10, 11, RD | S1 | S2, 0);
    legal_c("c.or", 16'h8e55, `HF_OP_OR, 12, 12, 13, RD | S1 | S2, 0);
    legal_c("c.and", 16'h8f7d, `HF_OP_AND, 14, 14, 15, RD | S1 | S2, 0);
    legal_c("c.subw", 16'h9c1d, `HF_OP_SUBW, 8, 8, 15, RD | S1 | S2, 0);
    legal_c("c.addw", 16'h9db1, `HF_OP_ADDW, 11, 11, 12, RD | S1 | S2, 0);
    legal_c("c.j back", 16'hb001, `HF_OP_JAL, 0, 0, 0, 0, -2048, JAL);
    legal_c("c.j fwd", 16'haff5, `HF_OP_JAL, 0, 0, 0, 0, 2044, JAL);
    legal_c("c.j 2", 16'ha009, `HF_OP_JAL, 0, 0, 0, 0, 2, JAL);
    legal_c("c.beqz", 16'hd101, `HF_OP_BEQ, 0, 10, 0, S1 | S2, -256, BR);
    legal_c("c.bnez", 16'hecf5, `HF_OP_BNE, 0, 9, 0, S1 | S2, 252, BR);
    legal_c("c.slli", 16'h1082, `HF_OP_SLLI, 1, 1, 0, RD | S1, 32);
    legal_c("c.slli shamt 0 hint", 16'h0502, `HF_OP_SLLI, 10, 10, 0, RD | S1, 0);
    legal_c("c.fldsp", 16'h30fe, `HF_OP_FLD, F + 1, 2, 0, RD | S1, 504);
    legal_c("c.lwsp", 16'h52fe, `HF_OP_LW, 5, 2, 0, RD | S1, 252);
    legal_c("c.ldsp", 16'h797e, `HF_OP_LD, 18, 2, 0, RD | S1, 504);
    legal_c("c.jr ra", 16'h8082, `HF_OP_JALR, 0, 1, 0, S1, 0, RET);
    legal_c("c.jr a3", 16'h8682, `HF_OP_JALR, 0, 13, 0, S1, 0, IJMP);
    legal_c("c.jr t0", 16'h8282, `HF_OP_JALR, 0, 5, 0, S1, 0, RET);
    legal_c("c.mv", 16'h852e, `HF_OP_ADD, 10, 0, 11, RD | S1 | S2, 0);
    legal_c("c.ebreak", 16'h9002, `HF_OP_EBREAK, 0, 0, 0, 0, 0);
    legal_c("c.jalr t1", 16'h9302, `HF_OP_JALR, 1, 6, 0, RD | S1, 0, ICALL);
    legal_c("c.jalr ra", 16'h9082, `HF_OP_JALR, 1, 1, 0, RD | S1, 0, ICALL);
    legal_c("c.add", 16'h99d2, `HF_OP_ADD, 19, 19, 20, RD | S1 | S2, 0);
    legal_c("c.fsdsp", 16'hbfa6, `HF_OP_FSD, 0, 2, F + 9, S1 | S2, 504);
    legal_c("c.swsp", 16'hdfc6, `HF_OP_SW, 0, 2, 17, S1 | S2, 252);
    legal_c("c.sdsp", 16'hffd6, `HF_OP_SD, 0, 2, 21, S1 | S2, 504);

    illegal_c("all zero", 16'h0000);
    illegal_c("c.addi4spn zero imm", 16'h0004);
    illegal_c("quadrant 0 funct3 4", 16'h8000);
    illegal_c("c.addiw x0", 16'h2005);
    illegal_c("c.addi16sp zero imm", 16'h6101);
    illegal_c("c.lui zero imm", 16'h6381);
    illegal_c("c.lui x0 zero imm", 16'h6001);
    illegal_c("c.lwsp x0", 16'h4002);
    illegal_c("c.ldsp x0", 16'h6002);
    illegal_c("c.jr x0", 16'h8002);
    illegal_c("ca funct 1 10", 16'h9c41);
    illegal_c("ca funct 1 11", 16'h9c61);
  endtask

  task automatic fetch_faults();
    logic [`HF_UOP_W-1:0] u;
    insn = 32'h0000_0013;
    fetch_fault = 1'b1;
    fetch_cause = `HF_XC_IPF;
    fetch_tval_next = 1'b1;
    u = expect_uop(`HF_OP_FAULT, 0, 0, 0, 0, 0, 0, 0, 1'b0, 0);
    u[`HF_UOP_XCPT] = 1'b1;
    u[`HF_UOP_XC_LSB+:4] = `HF_XC_IPF;
    u[`HF_UOP_TVAL_NEXT] = 1'b1;
    compare("page fault on second half", u);
    insn = 32'h0000_4501;
    fetch_cause = `HF_XC_IAF;
    fetch_tval_next = 1'b0;
    u[`HF_UOP_XC_LSB+:4] = `HF_XC_IAF;
    u[`HF_UOP_TVAL_NEXT] = 1'b0;
    compare("access fault", u);
    fetch_fault = 1'b0;
    fetch_cause = 4'd0;
    pred_taken = 1'b1;
    insn = j_type(64, 0);
    u = expect_uop(`HF_OP_JAL, 0, 0, 0, 0, 0, 64, 0, 1'b0, JAL);
    u[`HF_UOP_PRED_TAKEN] = 1'b1;
    compare("pred_taken passes through", u);
    pred_taken = 1'b0;
  endtask

  // imm[15:0] of a fetch fault holds address bits 63:48
  task automatic fault_address(string name, logic [47:0] at, bit ovf, logic [15:0] high);
    logic [`HF_UOP_W-1:0] u;
    pc = at;
    insn = 32'h0000_0000;
    fetch_fault = 1'b1;
    fetch_cause = `HF_XC_IPF;
    fetch_tval_next = 1'b0;
    fetch_ovf = ovf;
    u = expect_uop(`HF_OP_FAULT, 0, 0, 0, 0, 0, {16'd0, high}, 0, 1'b0, 0);
    u[`HF_UOP_XCPT] = 1'b1;
    u[`HF_UOP_XC_LSB+:4] = `HF_XC_IPF;
    compare(name, u);
    fetch_fault = 1'b0;
    fetch_cause = 4'd0;
    fetch_ovf = 1'b0;
    pc = PC;
  endtask

  task automatic fault_addresses();
    logic [`HF_UOP_W-1:0] u;
    fault_address("fault in the lower half", 48'h0000_7fff_f000, 1'b0, 16'h0000);
    fault_address("fault in the upper half", 48'hffff_8000_0000, 1'b0, 16'hffff);
    fault_address("run-off start at 2^47", 48'h8000_0000_0000, 1'b1, 16'h0000);
    fault_address("jump below the upper half", 48'h7fff_ffff_ff00, 1'b1, 16'hffff);
    // the overflow flag of the block does not touch an illegal instruction's raw bits
    fetch_ovf = 1'b1;
    insn = 32'h0000_0000;
    u = expect_uop(`HF_OP_FAULT, 0, 0, 0, 0, 0, 32'h0000_0000, 0, 1'b1, 0);
    u[`HF_UOP_XCPT] = 1'b1;
    u[`HF_UOP_XC_LSB+:4] = `HF_XC_ILL;
    compare("illegal with overflow flag", u);
    insn = 32'hffff_ffff;
    u = expect_uop(`HF_OP_FAULT, 0, 0, 0, 0, 0, 32'hffff_ffff, 0, 1'b0, 0);
    u[`HF_UOP_XCPT] = 1'b1;
    u[`HF_UOP_XC_LSB+:4] = `HF_XC_ILL;
    compare("illegal 32-bit with overflow flag", u);
    fetch_ovf = 1'b0;
  endtask

  initial begin
    #1000000;
    $display("FAIL tb_decode: watchdog expired");
    $fatal(1);
  end

  initial begin
    checks = 0;
    errors = 0;
    pred_taken = 1'b0;
    fetch_fault = 1'b0;
    fetch_cause = 4'd0;
    fetch_tval_next = 1'b0;
    fetch_ovf = 1'b0;
    pc = PC;
    base_integer();
    system_and_m();
    atomics();
    floating_point();
    other_illegal();
    compressed();
    fetch_faults();
    fault_addresses();
    if (errors != 0 || checks < 300) begin
      $display("FAIL tb_decode: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
    $display("PASS tb_decode: %0d checks", checks);
    $finish;
  end

endmodule
