`include "hf_defs.vh"

class hf_tb_refdec;

  protected bit [7:0] op;
  protected bit [5:0] rd;
  protected bit [5:0] rs1;
  protected bit [5:0] rs2;
  protected bit [5:0] rs3;
  protected bit rd_en;
  protected bit rs1_en;
  protected bit rs2_en;
  protected bit rs3_en;
  protected bit [31:0] imm;
  protected bit [2:0] rm;
  protected bit [2:0] cfi;
  protected bit illegal;

  static function bit is_link(bit [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  static function int unsigned insn_bytes(bit [31:0] insn);
    return insn[1:0] == 2'b11 ? 4 : 2;
  endfunction

  // 32-bit encoders for the compressed expansion
  static function bit [31:0] enc_i(bit [11:0] imm12, bit [4:0] s1, bit [2:0] f3, bit [4:0] d,
                                   bit [6:0] opc);
    return {imm12, s1, f3, d, opc};
  endfunction

  static function bit [31:0] enc_s(bit [11:0] imm12, bit [4:0] s2, bit [4:0] s1, bit [2:0] f3,
                                   bit [6:0] opc);
    return {imm12[11:5], s2, s1, f3, imm12[4:0], opc};
  endfunction

  static function bit [31:0] enc_b(bit [12:0] off, bit [4:0] s2, bit [4:0] s1, bit [2:0] f3);
    return {off[12], off[10:5], s2, s1, f3, off[4:1], off[11], 7'b1100011};
  endfunction

  static function bit [31:0] enc_j(bit [20:0] off, bit [4:0] d);
    return {off[20], off[10:1], off[11], off[19:12], d, 7'b1101111};
  endfunction

  static function bit [31:0] enc_r(bit [6:0] f7, bit [4:0] s2, bit [4:0] s1, bit [2:0] f3,
                                   bit [4:0] d, bit [6:0] opc);
    return {f7, s2, s1, f3, d, opc};
  endfunction

  // compressed to 32-bit expansion
  static function bit [31:0] expand(bit [15:0] c, output bit bad);
    bit [ 4:0] rdf;
    bit [ 4:0] rs2f;
    bit [ 4:0] rdp;
    bit [ 4:0] rs1p;
    bit [ 4:0] rs2p;
    bit [11:0] simm6;
    bit [ 5:0] shamt;
    bit [31:0] w;
    rdf = c[11:7];
    rs2f = c[6:2];
    rdp = {2'b01, c[4:2]};
    rs1p = {2'b01, c[9:7]};
    rs2p = {2'b01, c[4:2]};
    simm6 = {{6{c[12]}}, c[12], c[6:2]};
    shamt = {c[12], c[6:2]};
    bad = 1'b0;
    w = 32'h0;
    case (c[1:0])
      2'b00:
      case (c[15:13])
        3'b000: begin
          bit [9:0] nzuimm;
          nzuimm = {c[10:7], c[12:11], c[5], c[6], 2'b00};
          if (nzuimm == 0) bad = 1'b1;
          w = enc_i({2'b00, nzuimm}, 5'd2, 3'b000, rdp, 7'b0010011);
        end
        3'b001:  w = enc_i({4'b0, c[6:5], c[12:10], 3'b000}, rs1p, 3'b011, rdp, 7'b0000111);
        3'b010:  w = enc_i({5'b0, c[5], c[12:10], c[6], 2'b00}, rs1p, 3'b010, rdp, 7'b0000011);
        3'b011:  w = enc_i({4'b0, c[6:5], c[12:10], 3'b000}, rs1p, 3'b011, rdp, 7'b0000011);
        3'b101:  w = enc_s({4'b0, c[6:5], c[12:10], 3'b000}, rs2p, rs1p, 3'b011, 7'b0100111);
        3'b110:  w = enc_s({5'b0, c[5], c[12:10], c[6], 2'b00}, rs2p, rs1p, 3'b010, 7'b0100011);
        3'b111:  w = enc_s({4'b0, c[6:5], c[12:10], 3'b000}, rs2p, rs1p, 3'b011, 7'b0100011);
        default: bad = 1'b1;
      endcase
      2'b01:
      case (c[15:13])
        3'b000: w = enc_i(simm6, rdf, 3'b000, rdf, 7'b0010011);
        3'b001: begin
          if (rdf == 0) bad = 1'b1;
          w = enc_i(simm6, rdf, 3'b000, rdf, 7'b0011011);
        end
        3'b010: w = enc_i(simm6, 5'd0, 3'b000, rdf, 7'b0010011);
        3'b011:
        if (rdf == 5'd2) begin
          bit [9:0] nzimm;
          nzimm = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
          if (nzimm == 0) bad = 1'b1;
          w = enc_i({{2{nzimm[9]}}, nzimm}, 5'd2, 3'b000, 5'd2, 7'b0010011);
        end else begin
          if (simm6 == 0) bad = 1'b1;
          w = {{14{c[12]}}, c[12], c[6:2], rdf, 7'b0110111};
        end
        3'b100:
        case (c[11:10])
          2'b00: w = enc_r(7'b0000000 | shamt[5], shamt[4:0], rs1p, 3'b101, rs1p, 7'b0010011);
          2'b01: w = enc_r(7'b0100000 | shamt[5], shamt[4:0], rs1p, 3'b101, rs1p, 7'b0010011);
          2'b10: w = enc_i(simm6, rs1p, 3'b111, rs1p, 7'b0010011);
          default:
          case ({
            c[12], c[6:5]
          })
            3'b000:  w = enc_r(7'b0100000, rs2p, rs1p, 3'b000, rs1p, 7'b0110011);
            3'b001:  w = enc_r(7'b0000000, rs2p, rs1p, 3'b100, rs1p, 7'b0110011);
            3'b010:  w = enc_r(7'b0000000, rs2p, rs1p, 3'b110, rs1p, 7'b0110011);
            3'b011:  w = enc_r(7'b0000000, rs2p, rs1p, 3'b111, rs1p, 7'b0110011);
            3'b100:  w = enc_r(7'b0100000, rs2p, rs1p, 3'b000, rs1p, 7'b0111011);
            3'b101:  w = enc_r(7'b0000000, rs2p, rs1p, 3'b000, rs1p, 7'b0111011);
            default: bad = 1'b1;
          endcase
        endcase
        3'b101:
        w = enc_j({{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0}, 5'd0);
        3'b110: w = enc_b({{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0}, 5'd0, rs1p, 3'b000);
        default: w = enc_b({{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0}, 5'd0, rs1p, 3'b001);
      endcase
      default:
      case (c[15:13])
        3'b000:  w = enc_r({6'b000000, shamt[5]}, shamt[4:0], rdf, 3'b001, rdf, 7'b0010011);
        3'b001:  w = enc_i({3'b0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rdf, 7'b0000111);
        3'b010: begin
          if (rdf == 0) bad = 1'b1;
          w = enc_i({4'b0, c[3:2], c[12], c[6:4], 2'b00}, 5'd2, 3'b010, rdf, 7'b0000011);
        end
        3'b011: begin
          if (rdf == 0) bad = 1'b1;
          w = enc_i({3'b0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rdf, 7'b0000011);
        end
        3'b100:
        if (!c[12]) begin
          if (rs2f == 0) begin
            if (rdf == 0) bad = 1'b1;
            w = enc_i(12'h0, rdf, 3'b000, 5'd0, 7'b1100111);
          end else begin
            w = enc_r(7'b0000000, rs2f, 5'd0, 3'b000, rdf, 7'b0110011);
          end
        end else begin
          if (rs2f == 0 && rdf == 0) w = 32'h0010_0073;
          else if (rs2f == 0) w = enc_i(12'h0, rdf, 3'b000, 5'd1, 7'b1100111);
          else w = enc_r(7'b0000000, rs2f, rdf, 3'b000, rdf, 7'b0110011);
        end
        3'b101:  w = enc_s({3'b0, c[9:7], c[12:10], 3'b000}, rs2f, 5'd2, 3'b011, 7'b0100111);
        3'b110:  w = enc_s({4'b0, c[8:7], c[12:9], 2'b00}, rs2f, 5'd2, 3'b010, 7'b0100011);
        default: w = enc_s({3'b0, c[9:7], c[12:10], 3'b000}, rs2f, 5'd2, 3'b011, 7'b0100011);
      endcase
    endcase
    return w;
  endfunction

  // operand helpers
  protected function void set_rd(bit [4:0] r, bit fp);
    if (fp) begin
      rd = {1'b1, r};
      rd_en = 1'b1;
    end else if (r != 0) begin
      rd = {1'b0, r};
      rd_en = 1'b1;
    end
  endfunction

  protected function void set_rs1(bit [4:0] r, bit fp);
    rs1 = {fp, r};
    rs1_en = 1'b1;
  endfunction

  protected function void set_rs2(bit [4:0] r, bit fp);
    rs2 = {fp, r};
    rs2_en = 1'b1;
  endfunction

  protected function void set_rs3(bit [4:0] r);
    rs3 = {1'b1, r};
    rs3_en = 1'b1;
  endfunction

  // rm 101 and 110 are reserved rounding modes
  protected function void set_rm(bit [2:0] f3);
    rm = f3;
    if (f3 == 3'b101 || f3 == 3'b110) illegal = 1'b1;
  endfunction

  protected function void decode32(bit [31:0] w);
    bit [ 6:0] opc;
    bit [ 2:0] f3;
    bit [ 6:0] f7;
    bit [ 4:0] d;
    bit [ 4:0] s1;
    bit [ 4:0] s2;
    bit [31:0] imm_i;
    bit [31:0] imm_s;
    bit [31:0] imm_b;
    bit [31:0] imm_u;
    bit [31:0] imm_j;
    opc = w[6:0];
    f3 = w[14:12];
    f7 = w[31:25];
    d = w[11:7];
    s1 = w[19:15];
    s2 = w[24:20];
    imm_i = {{20{w[31]}}, w[31:20]};
    imm_s = {{20{w[31]}}, w[31:25], w[11:7]};
    imm_b = {{19{w[31]}}, w[31], w[7], w[30:25], w[11:8], 1'b0};
    imm_u = {w[31:12], 12'h0};
    imm_j = {{11{w[31]}}, w[31], w[19:12], w[20], w[30:21], 1'b0};

    case (opc)
      7'b0110111: begin
        op = `HF_OP_LUI;
        set_rd(d, 0);
        imm = imm_u;
      end

      7'b0010111: begin
        op = `HF_OP_AUIPC;
        set_rd(d, 0);
        imm = imm_u;
      end

      7'b1101111: begin
        op = `HF_OP_JAL;
        set_rd(d, 0);
        imm = imm_j;
        cfi = is_link(d) ? `HF_CFI_CALL : `HF_CFI_JAL;
      end

      7'b1100111: begin
        if (f3 != 0) illegal = 1'b1;
        op = `HF_OP_JALR;
        set_rd(d, 0);
        set_rs1(s1, 0);
        imm = imm_i;
        if (is_link(d)) cfi = `HF_CFI_ICALL;
        else if (is_link(s1)) cfi = `HF_CFI_RET;
        else cfi = `HF_CFI_JALR;
      end

      7'b1100011: begin
        case (f3)
          3'b000:  op = `HF_OP_BEQ;
          3'b001:  op = `HF_OP_BNE;
          3'b100:  op = `HF_OP_BLT;
          3'b101:  op = `HF_OP_BGE;
          3'b110:  op = `HF_OP_BLTU;
          3'b111:  op = `HF_OP_BGEU;
          default: illegal = 1'b1;
        endcase
        set_rs1(s1, 0);
        set_rs2(s2, 0);
        imm = imm_b;
        cfi = `HF_CFI_BR;
      end

      7'b0000011: begin
        case (f3)
          3'b000:  op = `HF_OP_LB;
          3'b001:  op = `HF_OP_LH;
          3'b010:  op = `HF_OP_LW;
          3'b011:  op = `HF_OP_LD;
          3'b100:  op = `HF_OP_LBU;
          3'b101:  op = `HF_OP_LHU;
          3'b110:  op = `HF_OP_LWU;
          default: illegal = 1'b1;
        endcase
        set_rd(d, 0);
        set_rs1(s1, 0);
        imm = imm_i;
      end

      7'b0100011: begin
        case (f3)
          3'b000:  op = `HF_OP_SB;
          3'b001:  op = `HF_OP_SH;
          3'b010:  op = `HF_OP_SW;
          3'b011:  op = `HF_OP_SD;
          default: illegal = 1'b1;
        endcase
        set_rs1(s1, 0);
        set_rs2(s2, 0);
        imm = imm_s;
      end

      7'b0010011: begin
        set_rd(d, 0);
        set_rs1(s1, 0);
        imm = imm_i;
        case (f3)
          3'b000: op = `HF_OP_ADDI;
          3'b010: op = `HF_OP_SLTI;
          3'b011: op = `HF_OP_SLTIU;
          3'b100: op = `HF_OP_XORI;
          3'b110: op = `HF_OP_ORI;
          3'b111: op = `HF_OP_ANDI;
          3'b001: begin
            op  = `HF_OP_SLLI;
            imm = {26'h0, w[25:20]};
            if (w[31:26] != 6'b000000) illegal = 1'b1;
          end
          default: begin
            imm = {26'h0, w[25:20]};
            if (w[31:26] == 6'b000000) op = `HF_OP_SRLI;
            else if (w[31:26] == 6'b010000) op = `HF_OP_SRAI;
            else illegal = 1'b1;
          end
        endcase
      end

      7'b0011011: begin
        set_rd(d, 0);
        set_rs1(s1, 0);
        case (f3)
          3'b000: begin
            op  = `HF_OP_ADDIW;
            imm = imm_i;
          end
          3'b001: begin
            op  = `HF_OP_SLLIW;
            imm = {27'h0, w[24:20]};
            if (f7 != 7'b0000000) illegal = 1'b1;
          end
          3'b101: begin
            imm = {27'h0, w[24:20]};
            if (f7 == 7'b0000000) op = `HF_OP_SRLIW;
            else if (f7 == 7'b0100000) op = `HF_OP_SRAIW;
            else illegal = 1'b1;
          end
          default: illegal = 1'b1;
        endcase
      end

      7'b0110011: begin
        set_rd(d, 0);
        set_rs1(s1, 0);
        set_rs2(s2, 0);
        case (f7)
          7'b0000000:
          case (f3)
            3'b000:  op = `HF_OP_ADD;
            3'b001:  op = `HF_OP_SLL;
            3'b010:  op = `HF_OP_SLT;
            3'b011:  op = `HF_OP_SLTU;
            3'b100:  op = `HF_OP_XOR;
            3'b101:  op = `HF_OP_SRL;
            3'b110:  op = `HF_OP_OR;
            default: op = `HF_OP_AND;
          endcase
          7'b0100000:
          case (f3)
            3'b000:  op = `HF_OP_SUB;
            3'b101:  op = `HF_OP_SRA;
            default: illegal = 1'b1;
          endcase
          7'b0000001:
          case (f3)
            3'b000:  op = `HF_OP_MUL;
            3'b001:  op = `HF_OP_MULH;
            3'b010:  op = `HF_OP_MULHSU;
            3'b011:  op = `HF_OP_MULHU;
            3'b100:  op = `HF_OP_DIV;
            3'b101:  op = `HF_OP_DIVU;
            3'b110:  op = `HF_OP_REM;
            default: op = `HF_OP_REMU;
          endcase
          default: illegal = 1'b1;
        endcase
      end

      7'b0111011: begin
        set_rd(d, 0);
        set_rs1(s1, 0);
        set_rs2(s2, 0);
        case ({
          f7, f3
        })
          {7'b0000000, 3'b000} : op = `HF_OP_ADDW;
          {7'b0000000, 3'b001} : op = `HF_OP_SLLW;
          {7'b0000000, 3'b101} : op = `HF_OP_SRLW;
          {7'b0100000, 3'b000} : op = `HF_OP_SUBW;
          {7'b0100000, 3'b101} : op = `HF_OP_SRAW;
          {7'b0000001, 3'b000} : op = `HF_OP_MULW;
          {7'b0000001, 3'b100} : op = `HF_OP_DIVW;
          {7'b0000001, 3'b101} : op = `HF_OP_DIVUW;
          {7'b0000001, 3'b110} : op = `HF_OP_REMW;
          {7'b0000001, 3'b111} : op = `HF_OP_REMUW;
          default: illegal = 1'b1;
        endcase
      end

      // rd, rs1 and the spare bits of both fences are ignored by the standard
      7'b0001111:
      case (f3)
        3'b000: begin
          op  = `HF_OP_FENCE;
          imm = {20'h0, w[31:20]};
        end
        3'b001:  op = `HF_OP_FENCE_I;
        default: illegal = 1'b1;
      endcase

      7'b1110011:
      case (f3)
        3'b000:
        if (w == 32'h0000_0073) op = `HF_OP_ECALL;
        else if (w == 32'h0010_0073) op = `HF_OP_EBREAK;
        else if (w == 32'h3020_0073) op = `HF_OP_MRET;
        else if (w == 32'h1020_0073) op = `HF_OP_SRET;
        else if (w == 32'h1050_0073) op = `HF_OP_WFI;
        else if (f7 == 7'b0001001 && d == 0) begin
          op = `HF_OP_SFENCE_VMA;
          set_rs1(s1, 0);
          set_rs2(s2, 0);
        end else illegal = 1'b1;
        3'b100: illegal = 1'b1;
        default: begin
          set_rd(d, 0);
          imm = {20'h0, w[31:20]};
          if (f3[2]) rs1 = {1'b0, s1};
          else set_rs1(s1, 0);
          case (f3)
            3'b001:  op = `HF_OP_CSRRW;
            3'b010:  op = `HF_OP_CSRRS;
            3'b011:  op = `HF_OP_CSRRC;
            3'b101:  op = `HF_OP_CSRRWI;
            3'b110:  op = `HF_OP_CSRRSI;
            default: op = `HF_OP_CSRRCI;
          endcase
        end
      endcase

      7'b0101111: begin
        bit dw;
        dw = f3 == 3'b011;
        if (f3 != 3'b010 && f3 != 3'b011) illegal = 1'b1;
        set_rd(d, 0);
        set_rs1(s1, 0);
        imm = {30'h0, w[26:25]};
        case (w[31:27])
          5'b00010: begin
            op = dw ? `HF_OP_LR_D : `HF_OP_LR_W;
            if (s2 != 0) illegal = 1'b1;
          end
          5'b00011: op = dw ? `HF_OP_SC_D : `HF_OP_SC_W;
          5'b00001: op = dw ? `HF_OP_AMOSWAP_D : `HF_OP_AMOSWAP_W;
          5'b00000: op = dw ? `HF_OP_AMOADD_D : `HF_OP_AMOADD_W;
          5'b00100: op = dw ? `HF_OP_AMOXOR_D : `HF_OP_AMOXOR_W;
          5'b01100: op = dw ? `HF_OP_AMOAND_D : `HF_OP_AMOAND_W;
          5'b01000: op = dw ? `HF_OP_AMOOR_D : `HF_OP_AMOOR_W;
          5'b10000: op = dw ? `HF_OP_AMOMIN_D : `HF_OP_AMOMIN_W;
          5'b10100: op = dw ? `HF_OP_AMOMAX_D : `HF_OP_AMOMAX_W;
          5'b11000: op = dw ? `HF_OP_AMOMINU_D : `HF_OP_AMOMINU_W;
          5'b11100: op = dw ? `HF_OP_AMOMAXU_D : `HF_OP_AMOMAXU_W;
          default:  illegal = 1'b1;
        endcase
        if (w[31:27] != 5'b00010) set_rs2(s2, 0);
      end

      7'b0000111: begin
        if (f3 == 3'b010) op = `HF_OP_FLW;
        else if (f3 == 3'b011) op = `HF_OP_FLD;
        else illegal = 1'b1;
        set_rd(d, 1);
        set_rs1(s1, 0);
        imm = imm_i;
      end

      7'b0100111: begin
        if (f3 == 3'b010) op = `HF_OP_FSW;
        else if (f3 == 3'b011) op = `HF_OP_FSD;
        else illegal = 1'b1;
        set_rs1(s1, 0);
        set_rs2(s2, 1);
        imm = imm_s;
      end

      7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111: begin
        bit dp;
        dp = w[25];
        if (w[26]) illegal = 1'b1;
        case (opc)
          7'b1000011: op = dp ? `HF_OP_FMADD_D : `HF_OP_FMADD_S;
          7'b1000111: op = dp ? `HF_OP_FMSUB_D : `HF_OP_FMSUB_S;
          7'b1001011: op = dp ? `HF_OP_FNMSUB_D : `HF_OP_FNMSUB_S;
          default: op = dp ? `HF_OP_FNMADD_D : `HF_OP_FNMADD_S;
        endcase
        set_rd(d, 1);
        set_rs1(s1, 1);
        set_rs2(s2, 1);
        set_rs3(w[31:27]);
        set_rm(f3);
      end

      7'b1010011: decode_opfp(w);

      default: illegal = 1'b1;
    endcase
  endfunction

  protected function void decode_opfp(bit [31:0] w);
    bit [2:0] f3;
    bit [4:0] d;
    bit [4:0] s1;
    bit [4:0] s2;
    bit dp;
    f3 = w[14:12];
    d  = w[11:7];
    s1 = w[19:15];
    s2 = w[24:20];
    dp = w[25];
    if (w[26:25] == 2'b10 || w[26:25] == 2'b11) begin
      illegal = 1'b1;
      return;
    end

    case (w[31:27])
      5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
        case (w[31:27])
          5'b00000: op = dp ? `HF_OP_FADD_D : `HF_OP_FADD_S;
          5'b00001: op = dp ? `HF_OP_FSUB_D : `HF_OP_FSUB_S;
          5'b00010: op = dp ? `HF_OP_FMUL_D : `HF_OP_FMUL_S;
          default:  op = dp ? `HF_OP_FDIV_D : `HF_OP_FDIV_S;
        endcase
        set_rd(d, 1);
        set_rs1(s1, 1);
        set_rs2(s2, 1);
        set_rm(f3);
      end

      5'b01011: begin
        op = dp ? `HF_OP_FSQRT_D : `HF_OP_FSQRT_S;
        if (s2 != 0) illegal = 1'b1;
        set_rd(d, 1);
        set_rs1(s1, 1);
        set_rm(f3);
      end

      5'b00100: begin
        case (f3)
          3'b000:  op = dp ? `HF_OP_FSGNJ_D : `HF_OP_FSGNJ_S;
          3'b001:  op = dp ? `HF_OP_FSGNJN_D : `HF_OP_FSGNJN_S;
          3'b010:  op = dp ? `HF_OP_FSGNJX_D : `HF_OP_FSGNJX_S;
          default: illegal = 1'b1;
        endcase
        set_rd(d, 1);
        set_rs1(s1, 1);
        set_rs2(s2, 1);
      end

      5'b00101: begin
        case (f3)
          3'b000:  op = dp ? `HF_OP_FMIN_D : `HF_OP_FMIN_S;
          3'b001:  op = dp ? `HF_OP_FMAX_D : `HF_OP_FMAX_S;
          default: illegal = 1'b1;
        endcase
        set_rd(d, 1);
        set_rs1(s1, 1);
        set_rs2(s2, 1);
      end

      5'b01000: begin
        if (dp && s2 == 5'd0) op = `HF_OP_FCVT_D_S;
        else if (!dp && s2 == 5'd1) op = `HF_OP_FCVT_S_D;
        else illegal = 1'b1;
        set_rd(d, 1);
        set_rs1(s1, 1);
        set_rm(f3);
      end

      5'b10100: begin
        case (f3)
          3'b000:  op = dp ? `HF_OP_FLE_D : `HF_OP_FLE_S;
          3'b001:  op = dp ? `HF_OP_FLT_D : `HF_OP_FLT_S;
          3'b010:  op = dp ? `HF_OP_FEQ_D : `HF_OP_FEQ_S;
          default: illegal = 1'b1;
        endcase
        set_rd(d, 0);
        set_rs1(s1, 1);
        set_rs2(s2, 1);
      end

      5'b11000: begin
        case (s2)
          5'd0: op = dp ? `HF_OP_FCVT_W_D : `HF_OP_FCVT_W_S;
          5'd1: op = dp ? `HF_OP_FCVT_WU_D : `HF_OP_FCVT_WU_S;
          5'd2: op = dp ? `HF_OP_FCVT_L_D : `HF_OP_FCVT_L_S;
          5'd3: op = dp ? `HF_OP_FCVT_LU_D : `HF_OP_FCVT_LU_S;
          default: illegal = 1'b1;
        endcase
        set_rd(d, 0);
        set_rs1(s1, 1);
        set_rm(f3);
      end

      5'b11010: begin
        case (s2)
          5'd0: op = dp ? `HF_OP_FCVT_D_W : `HF_OP_FCVT_S_W;
          5'd1: op = dp ? `HF_OP_FCVT_D_WU : `HF_OP_FCVT_S_WU;
          5'd2: op = dp ? `HF_OP_FCVT_D_L : `HF_OP_FCVT_S_L;
          5'd3: op = dp ? `HF_OP_FCVT_D_LU : `HF_OP_FCVT_S_LU;
          default: illegal = 1'b1;
        endcase
        set_rd(d, 1);
        set_rs1(s1, 0);
        set_rm(f3);
      end

      5'b11100: begin
        if (s2 != 0) illegal = 1'b1;
        case (f3)
          3'b000:  op = dp ? `HF_OP_FMV_X_D : `HF_OP_FMV_X_W;
          3'b001:  op = dp ? `HF_OP_FCLASS_D : `HF_OP_FCLASS_S;
          default: illegal = 1'b1;
        endcase
        set_rd(d, 0);
        set_rs1(s1, 1);
      end

      5'b11110: begin
        if (s2 != 0 || f3 != 0) illegal = 1'b1;
        op = dp ? `HF_OP_FMV_D_X : `HF_OP_FMV_W_X;
        set_rd(d, 1);
        set_rs1(s1, 0);
      end

      default: illegal = 1'b1;
    endcase
  endfunction

  function bit [`HF_UOP_W-1:0] decode(bit [63:0] pc, bit [31:0] insn);
    bit [`HF_UOP_W-1:0] u;
    bit compressed;
    bit bad;
    bit [31:0] w;
    op = 0;
    rd = 0;
    rs1 = 0;
    rs2 = 0;
    rs3 = 0;
    rd_en = 0;
    rs1_en = 0;
    rs2_en = 0;
    rs3_en = 0;
    imm = 0;
    rm = 0;
    cfi = `HF_CFI_NONE;
    illegal = 0;
    compressed = insn[1:0] != 2'b11;
    bad = 0;
    w = insn;
    if (compressed) w = expand(insn[15:0], bad);
    if (bad) illegal = 1'b1;
    else decode32(w);

    u = '0;
    u[`HF_UOP_PC_LSB+:`HF_UOP_PC_W] = pc[`HF_UOP_PC_W-1:0];
    u[`HF_UOP_RVC] = compressed;
    if (illegal) begin
      u[`HF_UOP_OP_LSB+:`HF_UOP_OP_W] = `HF_OP_FAULT;
      u[`HF_UOP_XCPT] = 1'b1;
      u[`HF_UOP_XC_LSB+:`HF_XC_W] = `HF_XC_ILL;
      u[`HF_UOP_IMM_LSB+:`HF_UOP_IMM_W] = compressed ? {16'h0, insn[15:0]} : insn;
      return u;
    end
    u[`HF_UOP_OP_LSB+:`HF_UOP_OP_W] = op;
    u[`HF_UOP_RD_LSB+:`HF_UOP_REG_W] = rd;
    u[`HF_UOP_RS1_LSB+:`HF_UOP_REG_W] = rs1;
    u[`HF_UOP_RS2_LSB+:`HF_UOP_REG_W] = rs2;
    u[`HF_UOP_RS3_LSB+:`HF_UOP_REG_W] = rs3;
    u[`HF_UOP_RD_EN] = rd_en;
    u[`HF_UOP_RS1_EN] = rs1_en;
    u[`HF_UOP_RS2_EN] = rs2_en;
    u[`HF_UOP_RS3_EN] = rs3_en;
    u[`HF_UOP_IMM_LSB+:`HF_UOP_IMM_W] = imm;
    u[`HF_UOP_RM_LSB+:3] = rm;
    u[`HF_UOP_CFI_LSB+:`HF_CFI_W] = cfi;
    return u;
  endfunction

  function bit [`HF_UOP_W-1:0] fetch_fault(bit [63:0] pc, bit [3:0] cause, bit second);
    bit [`HF_UOP_W-1:0] u;
    u = '0;
    u[`HF_UOP_PC_LSB+:`HF_UOP_PC_W] = pc[`HF_UOP_PC_W-1:0];
    u[`HF_UOP_OP_LSB+:`HF_UOP_OP_W] = `HF_OP_FAULT;
    u[`HF_UOP_XCPT] = 1'b1;
    u[`HF_UOP_XC_LSB+:`HF_XC_W] = cause;
    u[`HF_UOP_TVAL_NEXT] = second;
    u[`HF_UOP_IMM_LSB+:16] = pc[63:48];
    return u;
  endfunction

  function bit [2:0] cfi_of(bit [31:0] insn);
    bit [`HF_UOP_W-1:0] u;
    u = decode(64'h0, insn);
    return u[`HF_UOP_CFI_LSB+:`HF_CFI_W];
  endfunction

endclass
