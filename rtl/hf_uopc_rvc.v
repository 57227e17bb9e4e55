`include "hf_defs.vh"

module hf_uopc_rvc (
    input wire [15:0] insn,
    output reg [`HF_INSN_W-1:0] expanded,
    output reg illegal
);

  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  // register fields
  wire [4:0] rd_full = insn[11:7];
  wire [4:0] rs2_full = insn[6:2];
  wire [4:0] rd_short = {2'b01, insn[4:2]};
  wire [4:0] rs1_short = {2'b01, insn[9:7]};
  wire [4:0] rs2_short = {2'b01, insn[4:2]};
  wire [4:0] sp = 5'd2;
  wire [4:0] ra = 5'd1;
  wire [4:0] zero = 5'd0;

  // immediates of the compressed formats
  wire [11:0] imm_addi4spn = {2'b0, insn[10:7], insn[12:11], insn[5], insn[6], 2'b0};
  wire [11:0] imm_lw = {5'b0, insn[5], insn[12:10], insn[6], 2'b0};
  wire [11:0] imm_ld = {4'b0, insn[6:5], insn[12:10], 3'b0};
  wire [11:0] imm_ci = {{7{insn[12]}}, insn[6:2]};
  wire [11:0] imm_addi16sp = {{3{insn[12]}}, insn[4:3], insn[5], insn[2], insn[6], 4'b0};
  wire [19:0] imm_lui = {{15{insn[12]}}, insn[6:2]};
  wire [11:0] imm_lwsp = {4'b0, insn[3:2], insn[12], insn[6:4], 2'b0};
  wire [11:0] imm_ldsp = {3'b0, insn[4:2], insn[12], insn[6:5], 3'b0};
  wire [11:0] imm_swsp = {4'b0, insn[8:7], insn[12:9], 2'b0};
  wire [11:0] imm_sdsp = {3'b0, insn[9:7], insn[12:10], 3'b0};
  wire [20:1] imm_cj = {
    {10{insn[12]}}, insn[8], insn[10:9], insn[6], insn[7], insn[2], insn[11], insn[5:3]
  };
  wire [12:1] imm_cb = {{5{insn[12]}}, insn[6:5], insn[2], insn[11:10], insn[4:3]};
  wire [5:0] shamt = {insn[12], insn[6:2]};

  // base-format assembly
  function [31:0] enc_i;
    input [11:0] value;
    input [4:0] src1;
    input [2:0] minor;
    input [4:0] dest;
    input [6:0] opc;
    enc_i = {value, src1, minor, dest, opc};
  endfunction

  function [31:0] enc_s;
    input [11:0] value;
    input [4:0] src2;
    input [4:0] src1;
    input [2:0] minor;
    input [6:0] opc;
    enc_s = {value[11:5], src2, src1, minor, value[4:0], opc};
  endfunction

  function [31:0] enc_r;
    input [6:0] major;
    input [4:0] src2;
    input [4:0] src1;
    input [2:0] minor;
    input [4:0] dest;
    input [6:0] opc;
    enc_r = {major, src2, src1, minor, dest, opc};
  endfunction

  function [31:0] enc_b;
    input [12:1] value;
    input [4:0] src2;
    input [4:0] src1;
    input [2:0] minor;
    enc_b = {value[12], value[10:5], src2, src1, minor, value[4:1], value[11], OPC_BRANCH};
  endfunction

  always @* begin
    expanded = 32'd0;
    illegal  = 1'b0;
    case ({
      insn[1:0], insn[15:13]
    })
      // quadrant 0
      5'b00_000: begin
        expanded = enc_i(imm_addi4spn, sp, 3'b000, rd_short, OPC_OP_IMM);
        illegal  = imm_addi4spn == 12'd0;
      end
      5'b00_001: expanded = enc_i(imm_ld, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
      5'b00_010: expanded = enc_i(imm_lw, rs1_short, 3'b010, rd_short, OPC_LOAD);
      5'b00_011: expanded = enc_i(imm_ld, rs1_short, 3'b011, rd_short, OPC_LOAD);
      5'b00_101: expanded = enc_s(imm_ld, rs2_short, rs1_short, 3'b011, OPC_STORE_FP);
      5'b00_110: expanded = enc_s(imm_lw, rs2_short, rs1_short, 3'b010, OPC_STORE);
      5'b00_111: expanded = enc_s(imm_ld, rs2_short, rs1_short, 3'b011, OPC_STORE);

      // quadrant 1
      5'b01_000: expanded = enc_i(imm_ci, rd_full, 3'b000, rd_full, OPC_OP_IMM);
      5'b01_001: begin
        expanded = enc_i(imm_ci, rd_full, 3'b000, rd_full, OPC_OP_IMM_32);
        illegal  = rd_full == 5'd0;
      end
      5'b01_010: expanded = enc_i(imm_ci, zero, 3'b000, rd_full, OPC_OP_IMM);
      5'b01_011: begin
        if (rd_full == sp) begin
          expanded = enc_i(imm_addi16sp, sp, 3'b000, sp, OPC_OP_IMM);
          illegal  = imm_addi16sp == 12'd0;
        end else begin
          expanded = {imm_lui, rd_full, OPC_LUI};
          illegal  = imm_lui == 20'd0;
        end
      end
      5'b01_100: begin
        case (insn[11:10])
          2'b00: expanded = enc_i({6'b000000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
          2'b01: expanded = enc_i({6'b010000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
          2'b10: expanded = enc_i(imm_ci, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
          default: begin
            case ({
              insn[12], insn[6:5]
            })
              3'b0_00:
              expanded = enc_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OPC_OP);
              3'b0_01:
              expanded = enc_r(7'b0000000, rs2_short, rs1_short, 3'b100, rs1_short, OPC_OP);
              3'b0_10:
              expanded = enc_r(7'b0000000, rs2_short, rs1_short, 3'b110, rs1_short, OPC_OP);
              3'b0_11:
              expanded = enc_r(7'b0000000, rs2_short, rs1_short, 3'b111, rs1_short, OPC_OP);
              3'b1_00:
              expanded = enc_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
              3'b1_01:
              expanded = enc_r(7'b0000000, rs2_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
              default: illegal = 1'b1;
            endcase
          end
        endcase
      end
      5'b01_101: expanded = {imm_cj[20], imm_cj[10:1], imm_cj[11], imm_cj[19:12], zero, OPC_JAL};
      5'b01_110: expanded = enc_b(imm_cb, zero, rs1_short, 3'b000);
      5'b01_111: expanded = enc_b(imm_cb, zero, rs1_short, 3'b001);

      // quadrant 2
      5'b10_000: expanded = enc_i({6'b000000, shamt}, rd_full, 3'b001, rd_full, OPC_OP_IMM);
      5'b10_001: expanded = enc_i(imm_ldsp, sp, 3'b011, rd_full, OPC_LOAD_FP);
      5'b10_010: begin
        expanded = enc_i(imm_lwsp, sp, 3'b010, rd_full, OPC_LOAD);
        illegal  = rd_full == 5'd0;
      end
      5'b10_011: begin
        expanded = enc_i(imm_ldsp, sp, 3'b011, rd_full, OPC_LOAD);
        illegal  = rd_full == 5'd0;
      end
      5'b10_100: begin
        if (!insn[12]) begin
          if (rs2_full == 5'd0) begin
            expanded = enc_i(12'd0, rd_full, 3'b000, zero, OPC_JALR);
            illegal  = rd_full == 5'd0;
          end else begin
            expanded = enc_r(7'b0000000, rs2_full, zero, 3'b000, rd_full, OPC_OP);
          end
        end else begin
          if (rs2_full == 5'd0 && rd_full == 5'd0) begin
            expanded = {12'd1, 5'd0, 3'b000, 5'd0, OPC_SYSTEM};
          end else if (rs2_full == 5'd0) begin
            expanded = enc_i(12'd0, rd_full, 3'b000, ra, OPC_JALR);
          end else begin
            expanded = enc_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OPC_OP);
          end
        end
      end
      5'b10_101: expanded = enc_s(imm_sdsp, rs2_full, sp, 3'b011, OPC_STORE_FP);
      5'b10_110: expanded = enc_s(imm_swsp, rs2_full, sp, 3'b010, OPC_STORE);
      5'b10_111: expanded = enc_s(imm_sdsp, rs2_full, sp, 3'b011, OPC_STORE);

      default: illegal = 1'b1;
    endcase
  end

endmodule
