`ifndef HF_DEFS_VH
`define HF_DEFS_VH

// addresses
`define HF_VA_W 48
`define HF_PA_W 44
`define HF_PAGE_OFF_W 12
`define HF_VPN_W 36
`define HF_PPN_W 32
`define HF_ASID_W 16

// fetch window and block
`ifdef HF_BUILD_E
`define HF_WIN_BYTES 16
`define HF_WIN_OFF_W 4
`define HF_PARCELS 8
`define HF_OFF_W 3
`else
`define HF_WIN_BYTES 32
`define HF_WIN_OFF_W 5
`define HF_PARCELS 16
`define HF_OFF_W 4
`endif
`define HF_INSN_W 32

// fetch target queue
`define HF_FTQ_DEPTH 48
`define HF_FTQ_IDX_W 6
`define HF_FTQ_PTR_W 7

// control-transfer kinds
`define HF_CFI_W 3
`define HF_CFI_NONE 3'd0
`define HF_CFI_BR 3'd1
`define HF_CFI_JAL 3'd2
`define HF_CFI_CALL 3'd3
`define HF_CFI_JALR 3'd4
`define HF_CFI_ICALL 3'd5
`define HF_CFI_RET 3'd6

// redirect kinds at the backend port
`define HF_RDK_W 2
`define HF_RDK_MISPRED 2'd0
`define HF_RDK_REPLAY 2'd1
`define HF_RDK_FLUSH 2'd2
`define HF_RDK_RESTART 2'd3

// privilege and translation
`define HF_PRIV_U 2'd0
`define HF_PRIV_S 2'd1
`define HF_PRIV_M 2'd3
`define HF_SATP_BARE 4'd0
`define HF_SATP_SV39 4'd8
`define HF_SATP_SV48 4'd9

// walker response
`define HF_PTW_OK 2'd0
`define HF_PTW_PF 2'd1
`define HF_PTW_AF 2'd2

// exception causes carried by fault micro-ops
`define HF_XC_W 4
`define HF_XC_IAF 4'd1
`define HF_XC_ILL 4'd2
`define HF_XC_IPF 4'd12

// fence requests
`define HF_FENCE_I 1'b0
`define HF_FENCE_VMA 1'b1

// predictor geometry
`define HF_UBTB_ENTRIES 64
`define HF_BTB_SETS 1024
`define HF_BTB_WAYS 4
`define HF_BTB_TAG_W 12
`define HF_BTB_SLOTS 2
`ifdef HF_BUILD_E
`define HF_TAGE_TABLES 4
`define HF_TAGE_ROWS 256
`define HF_TAGE_ROW_W 8
`define HF_TAGE_TAG_MAX 11
// history length of table i at [11*i +: 11], tag width at [4*i +: 4]
`define HF_TAGE_HIST_LIST {11'd128, 11'd40, 11'd13, 11'd4}
`define HF_TAGE_TAG_LIST {4'd11, 4'd10, 4'd9, 4'd8}
`else
`define HF_TAGE_TABLES 8
`define HF_TAGE_ROWS 512
`define HF_TAGE_ROW_W 9
`define HF_TAGE_TAG_MAX 13
`define HF_TAGE_HIST_LIST {11'd640, 11'd310, 11'd150, 11'd72, 11'd35, 11'd17, 11'd8, 11'd4}
`define HF_TAGE_TAG_LIST {4'd13, 4'd12, 4'd11, 4'd11, 4'd10, 4'd9, 4'd9, 4'd8}
`endif
`define HF_TAGE_CTR_W 3
`define HF_TAGE_U_W 2
`define HF_BIM_ROWS 4096
`define HF_BIM_ROW_W 12
`ifdef HF_BUILD_E
`define HF_GHIST_LEN 256
`else
`define HF_GHIST_LEN 1024
`endif
`define HF_GHIST_REC_CKPT 2'd0
`define HF_GHIST_REC_COMMIT 2'd1
`define HF_GHIST_REC_CLEAR 2'd2
`ifdef HF_BUILD_E
`define HF_GHIST_PTR_W 8
`else
`define HF_GHIST_PTR_W 10
`endif
`define HF_PHIST_W 16
`define HF_RAS_DEPTH 32
`define HF_RAS_PTR_W 5
`define HF_RAS_SPEC 48
`ifdef HF_BUILD_E
`define HF_ITTAGE_TABLES 0
`else
`define HF_ITTAGE_TABLES 5
`endif
`define HF_ITTAGE_ROWS 256
`define HF_ITTAGE_ROW_W 8
`define HF_ITTAGE_TAG_W 9
`define HF_ITTAGE_FOLDS_W 25
// history folds of every ITTAGE table; one unused bit in a build without ITTAGE
`define HF_ITTAGE_FOLDS_BUS_W ((`HF_ITTAGE_TABLES == 0) ? 1 : `HF_ITTAGE_TABLES * `HF_ITTAGE_FOLDS_W)
`define HF_SC_TABLES 4
`define HF_SC_ROWS 128
`define HF_SC_ROW_W 7
`define HF_SC_CTR_W 6
`define HF_SC_THETA_INIT 8'd32
`define HF_LOOP_ENTRIES 32
`define HF_LOOP_TAG_W 16
`define HF_LOOP_CNT_W 10

// prediction metadata carried by the ftq
`define HF_TAGE_META_W 640
`define HF_TAGE_META_SC 442
`define HF_TAGE_META_LOOP 570
`define HF_SC_META_W 128
`define HF_LOOP_META_W 48
`define HF_BTB_META_W 192
`define HF_ITTAGE_META_W 160
`define HF_ITTAGE_META_ALT_SAME 92
`define HF_ITTAGE_META_TARGET 98
`define HF_BPU_OWN_META_W 384
`define HF_BPU_META_W 1024

// block record from F0 to F2 (fields in hf_bpu_rec.vh)
`define HF_BPU_REC_W (`HF_FTQ_PTR_W + 2 * `HF_VA_W + `HF_OFF_W + `HF_CFI_W + 11)

// event vectors into the counters
`define HF_EV_W 16
`define HF_EVB_OVERRIDE 0
`define HF_EVB_EARLY 1
`define HF_EVB_BR_MISS 2
`define HF_EVB_RET_MISS 3
`define HF_EVB_IND_MISS 4
`define HF_EVB_BTB_MISS 5
`define HF_EVQ_COMMIT 0
`define HF_EVQ_COND0 1
`define HF_EVQ_COND1 2
`define HF_EVF_BLOCK 0
`define HF_EVF_IC_ACCESS 1
`define HF_EVF_IC_MISS 2
`define HF_EVF_WAY1 3
`define HF_EVF_WAY4 4
`define HF_EVF_TLB_MISS 5
`define HF_EVF_WAY_REPLAY 6
`define HF_EVF_UC_MISS 7
`define HF_EVD_UC_HIT 0
`define HF_EVD_UC_FILL 1
`define HF_EVD_UC_INVAL 2
`define HF_EVD_LB_END_MISMATCH 3
`define HF_EVD_LB_END_REDIRECT 4
`define HF_EVD_LB_END_FLUSH 5
`define HF_EVD_LB_END_DISCARD 6
`define HF_EVD_UC_HIT_SECOND 7

// control register fields
`define HF_CTRL_UC_EN 0
`define HF_CTRL_WAYPRED_EN 1
`define HF_CTRL_PREFETCH_EN 2
`define HF_CTRL_CTXFLUSH_EN 3
`define HF_CTRL_RESET 32'h0000_0007

// icache and translation
`define HF_IC_WAYS 4
// set index VA[HF_IC_SET_W+5:6], window of the line VA[5:HF_WIN_OFF_W]
`ifdef HF_BUILD_E
`define HF_IC_SETS 128
`define HF_IC_SET_W 7
`define HF_IC_WIN_W 2
`else
`define HF_IC_SETS 256
`define HF_IC_SET_W 8
`define HF_IC_WIN_W 1
`endif
`define HF_IC_LINE_BYTES 64
`define HF_IC_MSHR 8
`define HF_ITLB_ENTRIES 48
`define HF_PF_DIST 16
`define HF_EVF_PF_ISSUE 8
`define HF_EVF_PF_USED 9
`define HF_EVF_PF_EVICT 10
`define HF_EVF_PF_DROP 11
`define HF_EVF_MISS_STALL 12
`define HF_AXI_ID_W 3
`define HF_AXI_DATA_W 128

// micro-op cache
`define HF_UC_SETS 32
`define HF_UC_SET_W 5
`define HF_UC_WAYS 6
`ifdef HF_BUILD_E
`define HF_UC_WAY_W 4
`else
`define HF_UC_WAY_W 3
`endif
`define HF_UC_LINE_UOPS 8
`define HF_UC_PTAG_W 20
// a stored micro-op drops pc, ftq and pred_taken and adds its window parcel
`define HF_UC_STORE_W 81
`ifdef HF_BUILD_E
`define HF_UC_BLOCK_UOPS 8
`define HF_UC_CNT_W 4
`define HF_UC_SLOT_W 84
`else
`define HF_UC_BLOCK_UOPS 16
`define HF_UC_CNT_W 5
`define HF_UC_SLOT_W 85
`endif

// loop buffer; its record index travels on the micro-op cache way ports
`ifdef HF_BUILD_E
`define HF_LB_UOPS 48
`define HF_LB_POS_W 6
`define HF_LB_BANKS 8
`define HF_LB_ROWS 6
`define HF_LB_ROW_W 3
`define HF_LB_RECORDS 16
`define HF_LB_REC_W 4
// block record fields, lsb first; the start is VA[47:1]
`define HF_LB_R_START 0
`define HF_LB_R_SKIP 47
`define HF_LB_R_END 48
`define HF_LB_R_TAKEN 51
`define HF_LB_R_DANGLE 52
`define HF_LB_R_CFI_END 53
`define HF_LB_R_JAL_VALID 61
`define HF_LB_R_JAL_END 62
`define HF_LB_R_FIRST 65
`define HF_LB_R_COUNT 71
`define HF_LB_R_W 75
`else
`define HF_LB_UOPS 0
`endif

// micro-op store in CONFIG and SIZES
`ifdef HF_BUILD_E
`define HF_CONFIG_UOP_CACHE 1'b0
`define HF_SIZES_VALUE 32'h0003_0094
`else
`define HF_CONFIG_UOP_CACHE 1'b1
`define HF_SIZES_VALUE 32'h0060_05A8
`endif

// rename port and micro-op queue, which has a bank for each micro-op of a block
`ifdef HF_BUILD_E
`define HF_DEC_W 4
`else
`define HF_DEC_W 8
`endif
`define HF_UOPQ_DEPTH 32
`define HF_UOPQ_POS_W 5

// micro-op fields, lsb first
`define HF_UOP_PC_LSB 0
`define HF_UOP_PC_W 48
`define HF_UOP_FTQ_LSB 48
`define HF_UOP_OP_LSB 55
`define HF_UOP_OP_W 8
`define HF_UOP_RD_LSB 63
`define HF_UOP_RS1_LSB 69
`define HF_UOP_RS2_LSB 75
`define HF_UOP_RS3_LSB 81
`define HF_UOP_REG_W 6
`define HF_UOP_RD_EN 87
`define HF_UOP_RS1_EN 88
`define HF_UOP_RS2_EN 89
`define HF_UOP_RS3_EN 90
`define HF_UOP_IMM_LSB 91
`define HF_UOP_IMM_W 32
`define HF_UOP_RM_LSB 123
`define HF_UOP_RVC 126
`define HF_UOP_CFI_LSB 127
`define HF_UOP_PRED_TAKEN 130
`define HF_UOP_XCPT 131
`define HF_UOP_XC_LSB 132
`define HF_UOP_TVAL_NEXT 136
`define HF_UOP_W 137

// micro-op operations
`define HF_OP_LUI 8'd1
`define HF_OP_AUIPC 8'd2
`define HF_OP_JAL 8'd3
`define HF_OP_JALR 8'd4
`define HF_OP_BEQ 8'd5
`define HF_OP_BNE 8'd6
`define HF_OP_BLT 8'd7
`define HF_OP_BGE 8'd8
`define HF_OP_BLTU 8'd9
`define HF_OP_BGEU 8'd10
`define HF_OP_LB 8'd11
`define HF_OP_LH 8'd12
`define HF_OP_LW 8'd13
`define HF_OP_LD 8'd14
`define HF_OP_LBU 8'd15
`define HF_OP_LHU 8'd16
`define HF_OP_LWU 8'd17
`define HF_OP_SB 8'd18
`define HF_OP_SH 8'd19
`define HF_OP_SW 8'd20
`define HF_OP_SD 8'd21
`define HF_OP_ADDI 8'd22
`define HF_OP_SLTI 8'd23
`define HF_OP_SLTIU 8'd24
`define HF_OP_XORI 8'd25
`define HF_OP_ORI 8'd26
`define HF_OP_ANDI 8'd27
`define HF_OP_SLLI 8'd28
`define HF_OP_SRLI 8'd29
`define HF_OP_SRAI 8'd30
`define HF_OP_ADD 8'd31
`define HF_OP_SUB 8'd32
`define HF_OP_SLL 8'd33
`define HF_OP_SLT 8'd34
`define HF_OP_SLTU 8'd35
`define HF_OP_XOR 8'd36
`define HF_OP_SRL 8'd37
`define HF_OP_SRA 8'd38
`define HF_OP_OR 8'd39
`define HF_OP_AND 8'd40
`define HF_OP_ADDIW 8'd41
`define HF_OP_SLLIW 8'd42
`define HF_OP_SRLIW 8'd43
`define HF_OP_SRAIW 8'd44
`define HF_OP_ADDW 8'd45
`define HF_OP_SUBW 8'd46
`define HF_OP_SLLW 8'd47
`define HF_OP_SRLW 8'd48
`define HF_OP_SRAW 8'd49
`define HF_OP_FENCE 8'd50
`define HF_OP_FENCE_I 8'd51
`define HF_OP_ECALL 8'd52
`define HF_OP_EBREAK 8'd53
`define HF_OP_MRET 8'd54
`define HF_OP_SRET 8'd55
`define HF_OP_WFI 8'd56
`define HF_OP_SFENCE_VMA 8'd57
`define HF_OP_CSRRW 8'd58
`define HF_OP_CSRRS 8'd59
`define HF_OP_CSRRC 8'd60
`define HF_OP_CSRRWI 8'd61
`define HF_OP_CSRRSI 8'd62
`define HF_OP_CSRRCI 8'd63
`define HF_OP_MUL 8'd64
`define HF_OP_MULH 8'd65
`define HF_OP_MULHSU 8'd66
`define HF_OP_MULHU 8'd67
`define HF_OP_DIV 8'd68
`define HF_OP_DIVU 8'd69
`define HF_OP_REM 8'd70
`define HF_OP_REMU 8'd71
`define HF_OP_MULW 8'd72
`define HF_OP_DIVW 8'd73
`define HF_OP_DIVUW 8'd74
`define HF_OP_REMW 8'd75
`define HF_OP_REMUW 8'd76
`define HF_OP_LR_W 8'd77
`define HF_OP_SC_W 8'd78
`define HF_OP_AMOSWAP_W 8'd79
`define HF_OP_AMOADD_W 8'd80
`define HF_OP_AMOXOR_W 8'd81
`define HF_OP_AMOAND_W 8'd82
`define HF_OP_AMOOR_W 8'd83
`define HF_OP_AMOMIN_W 8'd84
`define HF_OP_AMOMAX_W 8'd85
`define HF_OP_AMOMINU_W 8'd86
`define HF_OP_AMOMAXU_W 8'd87
`define HF_OP_LR_D 8'd88
`define HF_OP_SC_D 8'd89
`define HF_OP_AMOSWAP_D 8'd90
`define HF_OP_AMOADD_D 8'd91
`define HF_OP_AMOXOR_D 8'd92
`define HF_OP_AMOAND_D 8'd93
`define HF_OP_AMOOR_D 8'd94
`define HF_OP_AMOMIN_D 8'd95
`define HF_OP_AMOMAX_D 8'd96
`define HF_OP_AMOMINU_D 8'd97
`define HF_OP_AMOMAXU_D 8'd98
`define HF_OP_FLW 8'd99
`define HF_OP_FSW 8'd100
`define HF_OP_FMADD_S 8'd101
`define HF_OP_FMSUB_S 8'd102
`define HF_OP_FNMSUB_S 8'd103
`define HF_OP_FNMADD_S 8'd104
`define HF_OP_FADD_S 8'd105
`define HF_OP_FSUB_S 8'd106
`define HF_OP_FMUL_S 8'd107
`define HF_OP_FDIV_S 8'd108
`define HF_OP_FSQRT_S 8'd109
`define HF_OP_FSGNJ_S 8'd110
`define HF_OP_FSGNJN_S 8'd111
`define HF_OP_FSGNJX_S 8'd112
`define HF_OP_FMIN_S 8'd113
`define HF_OP_FMAX_S 8'd114
`define HF_OP_FCVT_W_S 8'd115
`define HF_OP_FCVT_WU_S 8'd116
`define HF_OP_FMV_X_W 8'd117
`define HF_OP_FEQ_S 8'd118
`define HF_OP_FLT_S 8'd119
`define HF_OP_FLE_S 8'd120
`define HF_OP_FCLASS_S 8'd121
`define HF_OP_FCVT_S_W 8'd122
`define HF_OP_FCVT_S_WU 8'd123
`define HF_OP_FMV_W_X 8'd124
`define HF_OP_FCVT_L_S 8'd125
`define HF_OP_FCVT_LU_S 8'd126
`define HF_OP_FCVT_S_L 8'd127
`define HF_OP_FCVT_S_LU 8'd128
`define HF_OP_FLD 8'd129
`define HF_OP_FSD 8'd130
`define HF_OP_FMADD_D 8'd131
`define HF_OP_FMSUB_D 8'd132
`define HF_OP_FNMSUB_D 8'd133
`define HF_OP_FNMADD_D 8'd134
`define HF_OP_FADD_D 8'd135
`define HF_OP_FSUB_D 8'd136
`define HF_OP_FMUL_D 8'd137
`define HF_OP_FDIV_D 8'd138
`define HF_OP_FSQRT_D 8'd139
`define HF_OP_FSGNJ_D 8'd140
`define HF_OP_FSGNJN_D 8'd141
`define HF_OP_FSGNJX_D 8'd142
`define HF_OP_FMIN_D 8'd143
`define HF_OP_FMAX_D 8'd144
`define HF_OP_FCVT_S_D 8'd145
`define HF_OP_FCVT_D_S 8'd146
`define HF_OP_FEQ_D 8'd147
`define HF_OP_FLT_D 8'd148
`define HF_OP_FLE_D 8'd149
`define HF_OP_FCLASS_D 8'd150
`define HF_OP_FCVT_W_D 8'd151
`define HF_OP_FCVT_WU_D 8'd152
`define HF_OP_FCVT_D_W 8'd153
`define HF_OP_FCVT_D_WU 8'd154
`define HF_OP_FCVT_L_D 8'd155
`define HF_OP_FCVT_LU_D 8'd156
`define HF_OP_FMV_X_D 8'd157
`define HF_OP_FCVT_D_L 8'd158
`define HF_OP_FCVT_D_LU 8'd159
`define HF_OP_FMV_D_X 8'd160
`define HF_OP_FAULT 8'd254

// reduced sizes of the layouts past the cell limit
`ifdef HF_LAYOUT_REDUCED
`undef HF_FTQ_DEPTH
`define HF_FTQ_DEPTH 16
`undef HF_UBTB_ENTRIES
`define HF_UBTB_ENTRIES 16
`undef HF_RAS_DEPTH
`undef HF_RAS_PTR_W
`define HF_RAS_DEPTH 8
`define HF_RAS_PTR_W 3
`undef HF_LOOP_ENTRIES
`define HF_LOOP_ENTRIES 8
`undef HF_UC_SETS
`undef HF_UC_SET_W
`define HF_UC_SETS 8
`define HF_UC_SET_W 3
`ifdef HF_BUILD_E
`undef HF_LB_UOPS
`undef HF_LB_POS_W
`undef HF_LB_ROWS
`undef HF_LB_ROW_W
`define HF_LB_UOPS 24
`define HF_LB_POS_W 5
`define HF_LB_ROWS 3
`define HF_LB_ROW_W 2
`endif
`endif

`endif
