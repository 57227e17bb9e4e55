`include "hf_defs.vh"

module hf_uopc_decode_operand (
    input wire [31:0] word,
    input wire [3:0] fmt,
    input wire shamt5,
    output reg [`HF_UOP_IMM_W-1:0] imm,
    output reg rd_used,
    output reg rs1_used,
    output reg rs2_used,
    output reg rs3_used,
    output reg rs1_field
);

  localparam IMM_W = `HF_UOP_IMM_W;

  `include "hf_uopc_fmt.vh"

  // immediates
  wire [IMM_W-1:0] imm_i = {{20{word[31]}}, word[31:20]};
  wire [IMM_W-1:0] imm_s = {{20{word[31]}}, word[31:25], word[11:7]};
  wire [IMM_W-1:0] imm_b = {{20{word[31]}}, word[7], word[30:25], word[11:8], 1'b0};
  wire [IMM_W-1:0] imm_u = {word[31:12], 12'd0};
  wire [IMM_W-1:0] imm_j = {{12{word[31]}}, word[19:12], word[20], word[30:21], 1'b0};
  wire [IMM_W-1:0] imm_shift = {26'd0, word[25:20]};
  wire [IMM_W-1:0] imm_csr = {20'd0, word[31:20]};
  wire [IMM_W-1:0] imm_aqrl = {30'd0, word[26:25]};

  // operand fields by format
  always @* begin
    imm = {IMM_W{1'b0}};
    rd_used = 1'b0;
    rs1_used = 1'b0;
    rs2_used = 1'b0;
    rs3_used = 1'b0;
    rs1_field = 1'b0;
    case (fmt)
      FMT_U: begin
        imm = imm_u;
        rd_used = 1'b1;
      end
      FMT_J: begin
        imm = imm_j;
        rd_used = 1'b1;
      end
      FMT_I: begin
        imm = imm_i;
        rd_used = 1'b1;
        rs1_used = 1'b1;
      end
      FMT_SHIFT: begin
        imm = shamt5 ? {27'd0, word[24:20]} : imm_shift;
        rd_used = 1'b1;
        rs1_used = 1'b1;
      end
      FMT_S: begin
        imm = imm_s;
        rs1_used = 1'b1;
        rs2_used = 1'b1;
      end
      FMT_B: begin
        imm = imm_b;
        rs1_used = 1'b1;
        rs2_used = 1'b1;
      end
      FMT_R: begin
        rd_used  = 1'b1;
        rs1_used = 1'b1;
        rs2_used = 1'b1;
      end
      FMT_R1: begin
        rd_used  = 1'b1;
        rs1_used = 1'b1;
      end
      FMT_R4: begin
        rd_used  = 1'b1;
        rs1_used = 1'b1;
        rs2_used = 1'b1;
        rs3_used = 1'b1;
      end
      FMT_FENCE: imm = {20'd0, word[31:20]};
      FMT_CSR: begin
        imm = imm_csr;
        rd_used = 1'b1;
        rs1_used = 1'b1;
      end
      FMT_CSRI: begin
        imm = imm_csr;
        rd_used = 1'b1;
        rs1_field = 1'b1;
      end
      FMT_AMO: begin
        imm = imm_aqrl;
        rd_used = 1'b1;
        rs1_used = 1'b1;
        rs2_used = 1'b1;
      end
      FMT_LR: begin
        imm = imm_aqrl;
        rd_used = 1'b1;
        rs1_used = 1'b1;
      end
      FMT_RS: begin
        rs1_used = 1'b1;
        rs2_used = 1'b1;
      end
      FMT_NONE:  ;
    endcase
  end

  wire unused_ok = &{1'b0, word[6:0]};

endmodule
