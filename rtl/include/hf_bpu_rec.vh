// block record carried from F0 to F2, lsb first; the including module
// declares PTR_W, VA_W, OFF_W and CFI_W
localparam R_PTR = 0;
localparam R_PC = R_PTR + PTR_W;
localparam R_BAD = R_PC + VA_W;
localparam R_TAGE = R_BAD + 1;
localparam R_HIT = R_TAGE + 1;
localparam R_HAS_BR = R_HIT + 1;
localparam R_HAS_IND = R_HAS_BR + 1;
localparam R_HAS_RET = R_HAS_IND + 1;
localparam R_END = R_HAS_RET + 1;
localparam R_TAKEN = R_END + OFF_W;
localparam R_TARGET = R_TAKEN + 1;
localparam R_CFI = R_TARGET + VA_W;
localparam R_HCNT = R_CFI + CFI_W;
localparam R_HBITS = R_HCNT + 2;
localparam REC_W = R_HBITS + 2;
