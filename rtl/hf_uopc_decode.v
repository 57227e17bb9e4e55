`include "hf_defs.vh"

module hf_uopc_decode (
    input wire [`HF_INSN_W-1:0] insn,
    input wire [`HF_UOP_PC_W-1:0] pc,
    input wire [`HF_FTQ_PTR_W-1:0] ftq_ptr,
    input wire pred_taken,
    input wire fetch_fault,
    input wire [`HF_XC_W-1:0] fetch_cause,
    input wire fetch_tval_next,
    input wire fetch_ovf,
    output wire [`HF_UOP_W-1:0] uop
);

  localparam REG_W = `HF_UOP_REG_W;
  localparam IMM_W = `HF_UOP_IMM_W;
  localparam OP_W = `HF_UOP_OP_W;
  localparam CFI_W = `HF_CFI_W;

  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_AMO = 7'b0101111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_MADD = 7'b1000011;
  localparam [6:0] OPC_MSUB = 7'b1000111;
  localparam [6:0] OPC_NMSUB = 7'b1001011;
  localparam [6:0] OPC_NMADD = 7'b1001111;
  localparam [6:0] OPC_OP_FP = 7'b1010011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  // operand formats
  `include "hf_uopc_fmt.vh"

  // compressed expansion
  wire rvc = insn[1:0] != 2'b11;
  wire [31:0] expanded;
  wire rvc_illegal;

  hf_uopc_rvc u_rvc (
      .insn(insn[15:0]),
      .expanded(expanded),
      .illegal(rvc_illegal)
  );

  wire [31:0] word = rvc ? expanded : insn;

  wire [6:0] opcode = word[6:0];
  wire [4:0] rd = word[11:7];
  wire [2:0] funct3 = word[14:12];
  wire [4:0] rs1 = word[19:15];
  wire [4:0] rs2 = word[24:20];
  wire [6:0] funct7 = word[31:25];
  wire [4:0] funct5 = word[31:27];
  wire [1:0] fp_fmt = word[26:25];

  wire rm_reserved = funct3 == 3'b101 || funct3 == 3'b110;
  wire link_rd = rd == 5'd1 || rd == 5'd5;
  wire link_rs1 = rs1 == 5'd1 || rs1 == 5'd5;

  // operation and format
  reg [OP_W-1:0] op;
  reg [3:0] fmt;
  reg rd_fp;
  reg rs1_fp;
  reg rs2_fp;
  reg has_rm;
  reg valid;

  always @* begin
    op = 8'd0;
    fmt = FMT_NONE;
    rd_fp = 1'b0;
    rs1_fp = 1'b0;
    rs2_fp = 1'b0;
    has_rm = 1'b0;
    valid = 1'b1;
    case (opcode)
      OPC_LUI: begin
        op  = `HF_OP_LUI;
        fmt = FMT_U;
      end
      OPC_AUIPC: begin
        op  = `HF_OP_AUIPC;
        fmt = FMT_U;
      end
      OPC_JAL: begin
        op  = `HF_OP_JAL;
        fmt = FMT_J;
      end
      OPC_JALR: begin
        op = `HF_OP_JALR;
        fmt = FMT_I;
        valid = funct3 == 3'b000;
      end
      OPC_BRANCH: begin
        fmt = FMT_B;
        case (funct3)
          3'b000:  op = `HF_OP_BEQ;
          3'b001:  op = `HF_OP_BNE;
          3'b100:  op = `HF_OP_BLT;
          3'b101:  op = `HF_OP_BGE;
          3'b110:  op = `HF_OP_BLTU;
          3'b111:  op = `HF_OP_BGEU;
          default: valid = 1'b0;
        endcase
      end
      OPC_LOAD: begin
        fmt = FMT_I;
        case (funct3)
          3'b000:  op = `HF_OP_LB;
          3'b001:  op = `HF_OP_LH;
          3'b010:  op = `HF_OP_LW;
          3'b011:  op = `HF_OP_LD;
          3'b100:  op = `HF_OP_LBU;
          3'b101:  op = `HF_OP_LHU;
          3'b110:  op = `HF_OP_LWU;
          default: valid = 1'b0;
        endcase
      end
      OPC_STORE: begin
        fmt = FMT_S;
        case (funct3)
          3'b000:  op = `HF_OP_SB;
          3'b001:  op = `HF_OP_SH;
          3'b010:  op = `HF_OP_SW;
          3'b011:  op = `HF_OP_SD;
          default: valid = 1'b0;
        endcase
      end
      OPC_OP_IMM: begin
        fmt = FMT_I;
        case (funct3)
          3'b000: op = `HF_OP_ADDI;
          3'b010: op = `HF_OP_SLTI;
          3'b011: op = `HF_OP_SLTIU;
          3'b100: op = `HF_OP_XORI;
          3'b110: op = `HF_OP_ORI;
          3'b111: op = `HF_OP_ANDI;
          3'b001: begin
            op = `HF_OP_SLLI;
            fmt = FMT_SHIFT;
            valid = word[31:26] == 6'b000000;
          end
          default: begin
            fmt = FMT_SHIFT;
            op = word[30] ? `HF_OP_SRAI : `HF_OP_SRLI;
            valid = word[31] == 1'b0 && word[29:26] == 4'b0000;
          end
        endcase
      end
      OPC_OP_IMM_32: begin
        fmt = FMT_SHIFT;
        case (funct3)
          3'b000: begin
            op  = `HF_OP_ADDIW;
            fmt = FMT_I;
          end
          3'b001: begin
            op = `HF_OP_SLLIW;
            valid = funct7 == 7'b0000000;
          end
          3'b101: begin
            op = word[30] ? `HF_OP_SRAIW : `HF_OP_SRLIW;
            valid = funct7 == 7'b0000000 || funct7 == 7'b0100000;
          end
          default: valid = 1'b0;
        endcase
      end
      OPC_OP: begin
        fmt = FMT_R;
        case ({
          funct7, funct3
        })
          {7'b0000000, 3'b000} : op = `HF_OP_ADD;
          {7'b0100000, 3'b000} : op = `HF_OP_SUB;
          {7'b0000000, 3'b001} : op = `HF_OP_SLL;
          {7'b0000000, 3'b010} : op = `HF_OP_SLT;
          {7'b0000000, 3'b011} : op = `HF_OP_SLTU;
          {7'b0000000, 3'b100} : op = `HF_OP_XOR;
          {7'b0000000, 3'b101} : op = `HF_OP_SRL;
          {7'b0100000, 3'b101} : op = `HF_OP_SRA;
          {7'b0000000, 3'b110} : op = `HF_OP_OR;
          {7'b0000000, 3'b111} : op = `HF_OP_AND;
          {7'b0000001, 3'b000} : op = `HF_OP_MUL;
          {7'b0000001, 3'b001} : op = `HF_OP_MULH;
          {7'b0000001, 3'b010} : op = `HF_OP_MULHSU;
          {7'b0000001, 3'b011} : op = `HF_OP_MULHU;
          {7'b0000001, 3'b100} : op = `HF_OP_DIV;
          {7'b0000001, 3'b101} : op = `HF_OP_DIVU;
          {7'b0000001, 3'b110} : op = `HF_OP_REM;
          {7'b0000001, 3'b111} : op = `HF_OP_REMU;
          default: valid = 1'b0;
        endcase
      end
      OPC_OP_32: begin
        fmt = FMT_R;
        case ({
          funct7, funct3
        })
          {7'b0000000, 3'b000} : op = `HF_OP_ADDW;
          {7'b0100000, 3'b000} : op = `HF_OP_SUBW;
          {7'b0000000, 3'b001} : op = `HF_OP_SLLW;
          {7'b0000000, 3'b101} : op = `HF_OP_SRLW;
          {7'b0100000, 3'b101} : op = `HF_OP_SRAW;
          {7'b0000001, 3'b000} : op = `HF_OP_MULW;
          {7'b0000001, 3'b100} : op = `HF_OP_DIVW;
          {7'b0000001, 3'b101} : op = `HF_OP_DIVUW;
          {7'b0000001, 3'b110} : op = `HF_OP_REMW;
          {7'b0000001, 3'b111} : op = `HF_OP_REMUW;
          default: valid = 1'b0;
        endcase
      end
      OPC_MISC_MEM: begin
        // rd, rs1 and the fence.i immediate are ignored for forward compatibility
        case (funct3)
          3'b000: begin
            op  = `HF_OP_FENCE;
            fmt = FMT_FENCE;
          end
          3'b001:  op = `HF_OP_FENCE_I;
          default: valid = 1'b0;
        endcase
      end
      OPC_SYSTEM: begin
        case (funct3)
          3'b000: begin
            if (funct7 == 7'b0001001 && rd == 5'd0) begin
              op  = `HF_OP_SFENCE_VMA;
              fmt = FMT_RS;
            end else begin
              case (word[31:7])
                25'h0000000: op = `HF_OP_ECALL;
                25'h0002000: op = `HF_OP_EBREAK;
                25'h0204000: op = `HF_OP_SRET;
                25'h0604000: op = `HF_OP_MRET;
                25'h020a000: op = `HF_OP_WFI;
                default: valid = 1'b0;
              endcase
            end
          end
          3'b001: begin
            op  = `HF_OP_CSRRW;
            fmt = FMT_CSR;
          end
          3'b010: begin
            op  = `HF_OP_CSRRS;
            fmt = FMT_CSR;
          end
          3'b011: begin
            op  = `HF_OP_CSRRC;
            fmt = FMT_CSR;
          end
          3'b101: begin
            op  = `HF_OP_CSRRWI;
            fmt = FMT_CSRI;
          end
          3'b110: begin
            op  = `HF_OP_CSRRSI;
            fmt = FMT_CSRI;
          end
          3'b111: begin
            op  = `HF_OP_CSRRCI;
            fmt = FMT_CSRI;
          end
          default: valid = 1'b0;
        endcase
      end
      OPC_AMO: begin
        fmt   = FMT_AMO;
        valid = funct3 == 3'b010 || funct3 == 3'b011;
        case (funct5)
          5'b00010: begin
            op = funct3[0] ? `HF_OP_LR_D : `HF_OP_LR_W;
            fmt = FMT_LR;
            valid = valid && rs2 == 5'd0;
          end
          5'b00011: op = funct3[0] ? `HF_OP_SC_D : `HF_OP_SC_W;
          5'b00001: op = funct3[0] ? `HF_OP_AMOSWAP_D : `HF_OP_AMOSWAP_W;
          5'b00000: op = funct3[0] ? `HF_OP_AMOADD_D : `HF_OP_AMOADD_W;
          5'b00100: op = funct3[0] ? `HF_OP_AMOXOR_D : `HF_OP_AMOXOR_W;
          5'b01100: op = funct3[0] ? `HF_OP_AMOAND_D : `HF_OP_AMOAND_W;
          5'b01000: op = funct3[0] ? `HF_OP_AMOOR_D : `HF_OP_AMOOR_W;
          5'b10000: op = funct3[0] ? `HF_OP_AMOMIN_D : `HF_OP_AMOMIN_W;
          5'b10100: op = funct3[0] ? `HF_OP_AMOMAX_D : `HF_OP_AMOMAX_W;
          5'b11000: op = funct3[0] ? `HF_OP_AMOMINU_D : `HF_OP_AMOMINU_W;
          5'b11100: op = funct3[0] ? `HF_OP_AMOMAXU_D : `HF_OP_AMOMAXU_W;
          default:  valid = 1'b0;
        endcase
      end
      OPC_LOAD_FP: begin
        fmt   = FMT_I;
        rd_fp = 1'b1;
        case (funct3)
          3'b010:  op = `HF_OP_FLW;
          3'b011:  op = `HF_OP_FLD;
          default: valid = 1'b0;
        endcase
      end
      OPC_STORE_FP: begin
        fmt = FMT_S;
        rs2_fp = 1'b1;
        case (funct3)
          3'b010:  op = `HF_OP_FSW;
          3'b011:  op = `HF_OP_FSD;
          default: valid = 1'b0;
        endcase
      end
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        fmt = FMT_R4;
        rd_fp = 1'b1;
        rs1_fp = 1'b1;
        rs2_fp = 1'b1;
        has_rm = 1'b1;
        valid = !fp_fmt[1];
        case ({
          opcode[3:2], fp_fmt[0]
        })
          3'b00_0: op = `HF_OP_FMADD_S;
          3'b01_0: op = `HF_OP_FMSUB_S;
          3'b10_0: op = `HF_OP_FNMSUB_S;
          3'b11_0: op = `HF_OP_FNMADD_S;
          3'b00_1: op = `HF_OP_FMADD_D;
          3'b01_1: op = `HF_OP_FMSUB_D;
          3'b10_1: op = `HF_OP_FNMSUB_D;
          default: op = `HF_OP_FNMADD_D;
        endcase
      end
      OPC_OP_FP: begin
        fmt = FMT_R;
        rd_fp = 1'b1;
        rs1_fp = 1'b1;
        rs2_fp = 1'b1;
        case (funct7)
          7'b0000000: begin
            op = `HF_OP_FADD_S;
            has_rm = 1'b1;
          end
          7'b0000001: begin
            op = `HF_OP_FADD_D;
            has_rm = 1'b1;
          end
          7'b0000100: begin
            op = `HF_OP_FSUB_S;
            has_rm = 1'b1;
          end
          7'b0000101: begin
            op = `HF_OP_FSUB_D;
            has_rm = 1'b1;
          end
          7'b0001000: begin
            op = `HF_OP_FMUL_S;
            has_rm = 1'b1;
          end
          7'b0001001: begin
            op = `HF_OP_FMUL_D;
            has_rm = 1'b1;
          end
          7'b0001100: begin
            op = `HF_OP_FDIV_S;
            has_rm = 1'b1;
          end
          7'b0001101: begin
            op = `HF_OP_FDIV_D;
            has_rm = 1'b1;
          end
          7'b0101100, 7'b0101101: begin
            op = funct7[0] ? `HF_OP_FSQRT_D : `HF_OP_FSQRT_S;
            fmt = FMT_R1;
            has_rm = 1'b1;
            valid = rs2 == 5'd0;
          end
          7'b0010000, 7'b0010001: begin
            case (funct3)
              3'b000:  op = funct7[0] ? `HF_OP_FSGNJ_D : `HF_OP_FSGNJ_S;
              3'b001:  op = funct7[0] ? `HF_OP_FSGNJN_D : `HF_OP_FSGNJN_S;
              3'b010:  op = funct7[0] ? `HF_OP_FSGNJX_D : `HF_OP_FSGNJX_S;
              default: valid = 1'b0;
            endcase
          end
          7'b0010100, 7'b0010101: begin
            case (funct3)
              3'b000:  op = funct7[0] ? `HF_OP_FMIN_D : `HF_OP_FMIN_S;
              3'b001:  op = funct7[0] ? `HF_OP_FMAX_D : `HF_OP_FMAX_S;
              default: valid = 1'b0;
            endcase
          end
          7'b0100000: begin
            op = `HF_OP_FCVT_S_D;
            fmt = FMT_R1;
            has_rm = 1'b1;
            valid = rs2 == 5'd1;
          end
          7'b0100001: begin
            op = `HF_OP_FCVT_D_S;
            fmt = FMT_R1;
            has_rm = 1'b1;
            valid = rs2 == 5'd0;
          end
          7'b1100000, 7'b1100001: begin
            fmt = FMT_R1;
            rd_fp = 1'b0;
            has_rm = 1'b1;
            case ({
              funct7[0], rs2
            })
              6'b0_00000: op = `HF_OP_FCVT_W_S;
              6'b0_00001: op = `HF_OP_FCVT_WU_S;
              6'b0_00010: op = `HF_OP_FCVT_L_S;
              6'b0_00011: op = `HF_OP_FCVT_LU_S;
              6'b1_00000: op = `HF_OP_FCVT_W_D;
              6'b1_00001: op = `HF_OP_FCVT_WU_D;
              6'b1_00010: op = `HF_OP_FCVT_L_D;
              6'b1_00011: op = `HF_OP_FCVT_LU_D;
              default: valid = 1'b0;
            endcase
          end
          7'b1101000, 7'b1101001: begin
            fmt = FMT_R1;
            rs1_fp = 1'b0;
            has_rm = 1'b1;
            case ({
              funct7[0], rs2
            })
              6'b0_00000: op = `HF_OP_FCVT_S_W;
              6'b0_00001: op = `HF_OP_FCVT_S_WU;
              6'b0_00010: op = `HF_OP_FCVT_S_L;
              6'b0_00011: op = `HF_OP_FCVT_S_LU;
              6'b1_00000: op = `HF_OP_FCVT_D_W;
              6'b1_00001: op = `HF_OP_FCVT_D_WU;
              6'b1_00010: op = `HF_OP_FCVT_D_L;
              6'b1_00011: op = `HF_OP_FCVT_D_LU;
              default: valid = 1'b0;
            endcase
          end
          7'b1110000, 7'b1110001: begin
            fmt   = FMT_R1;
            rd_fp = 1'b0;
            valid = rs2 == 5'd0;
            case ({
              funct7[0], funct3
            })
              4'b0_000: op = `HF_OP_FMV_X_W;
              4'b0_001: op = `HF_OP_FCLASS_S;
              4'b1_000: op = `HF_OP_FMV_X_D;
              4'b1_001: op = `HF_OP_FCLASS_D;
              default:  valid = 1'b0;
            endcase
          end
          7'b1010000, 7'b1010001: begin
            rd_fp = 1'b0;
            case ({
              funct7[0], funct3
            })
              4'b0_000: op = `HF_OP_FLE_S;
              4'b0_001: op = `HF_OP_FLT_S;
              4'b0_010: op = `HF_OP_FEQ_S;
              4'b1_000: op = `HF_OP_FLE_D;
              4'b1_001: op = `HF_OP_FLT_D;
              4'b1_010: op = `HF_OP_FEQ_D;
              default:  valid = 1'b0;
            endcase
          end
          7'b1111000, 7'b1111001: begin
            fmt = FMT_R1;
            rs1_fp = 1'b0;
            op = funct7[0] ? `HF_OP_FMV_D_X : `HF_OP_FMV_W_X;
            valid = rs2 == 5'd0 && funct3 == 3'b000;
          end
          default: valid = 1'b0;
        endcase
      end
      default: valid = 1'b0;
    endcase

    if (has_rm && rm_reserved) begin
      valid = 1'b0;
    end
    if (rvc && rvc_illegal) begin
      valid = 1'b0;
    end
  end

  // operands by format
  wire [IMM_W-1:0] imm;
  wire rd_used;
  wire rs1_used;
  wire rs2_used;
  wire rs3_used;
  wire rs1_field;

  hf_uopc_decode_operand u_operand (
      .word(word),
      .fmt(fmt),
      .shamt5(opcode == OPC_OP_IMM_32),
      .imm(imm),
      .rd_used(rd_used),
      .rs1_used(rs1_used),
      .rs2_used(rs2_used),
      .rs3_used(rs3_used),
      .rs1_field(rs1_field)
  );

  // control-transfer kind
  reg [CFI_W-1:0] cfi;

  always @* begin
    cfi = `HF_CFI_NONE;
    if (opcode == OPC_BRANCH) begin
      cfi = `HF_CFI_BR;
    end else if (opcode == OPC_JAL) begin
      cfi = link_rd ? `HF_CFI_CALL : `HF_CFI_JAL;
    end else if (opcode == OPC_JALR) begin
      if (link_rd) begin
        cfi = `HF_CFI_ICALL;
      end else if (link_rs1) begin
        cfi = `HF_CFI_RET;
      end else begin
        cfi = `HF_CFI_JALR;
      end
    end
  end

  // micro-op assembly
  wire illegal = !valid;
  wire xcpt = fetch_fault || illegal;
  wire decoded = !xcpt;
  wire rd_en = decoded && rd_used && (rd_fp || rd != 5'd0);
  wire [REG_W-1:0] rd_out = decoded && rd_used ? {rd_fp, rd} : {REG_W{1'b0}};
  wire [REG_W-1:0] rs1_out = decoded && (rs1_used || rs1_field) ? {rs1_fp, rs1} : {REG_W{1'b0}};
  wire [REG_W-1:0] rs2_out = decoded && rs2_used ? {rs2_fp, rs2} : {REG_W{1'b0}};
  wire [REG_W-1:0] rs3_out = decoded && rs3_used ? {1'b1, word[31:27]} : {REG_W{1'b0}};
  wire [IMM_W-1:0] raw_bits = rvc ? {16'd0, insn[15:0]} : insn;
  // a fetch fault carries address bits 63:48, which differ from pc[47] after a 48-bit overflow
  wire [IMM_W-1:0] fault_high = {{(IMM_W - 16) {1'b0}}, {16{pc[`HF_UOP_PC_W-1] ^ fetch_ovf}}};
  wire [IMM_W-1:0] imm_out = fetch_fault ? fault_high : illegal ? raw_bits : imm;
  wire [OP_W-1:0] op_out = xcpt ? `HF_OP_FAULT : op;
  wire [2:0] rm_out = decoded && has_rm ? funct3 : 3'd0;
  wire [CFI_W-1:0] cfi_out = decoded ? cfi : `HF_CFI_NONE;
  wire [`HF_XC_W-1:0] cause_out = fetch_fault ? fetch_cause : illegal ? `HF_XC_ILL : 4'd0;

  assign uop = {
    fetch_fault && fetch_tval_next,
    cause_out,
    xcpt,
    pred_taken,
    cfi_out,
    !fetch_fault && rvc,
    rm_out,
    imm_out,
    decoded && rs3_used,
    decoded && rs2_used,
    decoded && rs1_used,
    rd_en,
    rs3_out,
    rs2_out,
    rs1_out,
    rd_out,
    op_out,
    ftq_ptr,
    pc
  };

endmodule
