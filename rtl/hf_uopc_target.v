`include "hf_defs.vh"

module hf_uopc_target (
    input wire [`HF_VA_W-`HF_WIN_OFF_W-1:0] base,
    input wire [`HF_OFF_W-1:0] parcel,
    input wire [`HF_UOP_IMM_W-1:0] imm,
    output wire [`HF_VA_W-1:0] target
);

  localparam VA_W = `HF_VA_W;
  localparam IMM_W = `HF_UOP_IMM_W;

  wire [VA_W-1:0] pc = {base, parcel, 1'b0};

  assign target = pc + {{(VA_W - IMM_W) {imm[IMM_W-1]}}, imm};

endmodule
