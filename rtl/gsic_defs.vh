// Grenaa-SIC shared widths, field encodings and register offsets.
// Included inside each module body, so it holds localparams only and has no
// include guard.

// Every module includes the whole header and uses only a few of its names.
/* verilator lint_off UNUSEDPARAM */

// Bus widths
localparam AXI_DATA_W = 1024;
localparam AXI_STRB_W = AXI_DATA_W / 8;
localparam AXI_BEAT_BYTES = AXI_DATA_W / 8;
localparam AXI_BEAT_SHIFT = 7;
localparam AXI_ID_W = 4;
localparam AXI_LEN_W = 8;
localparam AXI_SIZE_BEAT = 3'd7;
localparam AXI_BURST_INCR = 2'b01;
localparam AXI_CACHE_DEFAULT = 4'b0011;
localparam AXI_PROT_DEFAULT = 3'b000;
localparam AXI_BURST_MAX_BEATS = 4;
localparam AXI_PAGE_SHIFT = 12;
localparam RD_MAX_OUTSTANDING = 16;
localparam WR_MAX_OUTSTANDING = 8;
localparam AXIL_ADDR_W = 12;
localparam AXIL_DATA_W = 32;

localparam [1:0] RESP_OKAY = 2'b00;
localparam [1:0] RESP_EXOKAY = 2'b01;
localparam [1:0] RESP_SLVERR = 2'b10;
localparam [1:0] RESP_DECERR = 2'b11;

// Job limits
localparam MAX_PRB = 273;
localparam MAX_NSYM = 14;
localparam RE_PER_PRB = 12;
localparam GROUP_RES = 16;
localparam RING_MAX = 256;
localparam PRB_W = 9;
localparam NSYM_W = 4;
localparam LAYER_W = 5;
localparam LAYER_IDX_W = 4;
localparam SLOT_W = 4;
localparam RE_W = 16;
localparam RING_IDX_W = 8;
localparam RING_SIZE_W = 9;
localparam TAG_W = 32;
localparam CYCLE_W = 32;
localparam SAMPLE_W = 16;
localparam CPX_SAMPLE_W = 2 * SAMPLE_W;

// Descriptor, 64 bytes little-endian, bit offsets in the 512-bit image
localparam DESC_W = 512;
localparam DESC_BYTES = 64;
localparam DESC_OP_LSB = 0;
localparam DESC_OP_W = 4;
localparam DESC_RSV0_LSB = 4;
localparam DESC_RSV0_W = 4;
localparam DESC_ANT_LSB = 8;
localparam DESC_ANT_W = 8;
localparam DESC_LAYERS_LSB = 16;
localparam DESC_LAYERS_W = 8;
localparam DESC_NSYM_LSB = 24;
localparam DESC_NSYM_W = 8;
localparam DESC_PRB_FIRST_LSB = 32;
localparam DESC_RSV1_LSB = 41;
localparam DESC_RSV1_W = 7;
localparam DESC_PRB_COUNT_LSB = 48;
localparam DESC_RSV2_LSB = 57;
localparam DESC_RSV2_W = 7;
localparam DESC_QAM_LSB = 64;
localparam DESC_QAM_W = 32;
localparam DESC_SIGMA2_LSB = 96;
localparam DESC_SIGMA2_W = 32;
localparam DESC_Y_LSB = 128;
localparam DESC_Y_STRIDE_LSB = 192;
localparam DESC_H_LSB = 224;
localparam DESC_H_STRIDE_LSB = 288;
localparam DESC_LLR_LSB = 320;
localparam DESC_TAG_LSB = 384;
localparam DESC_RSV3_LSB = 416;
localparam DESC_RSV3_W = 96;
localparam DESC_PRIOR_LSB = 416;
localparam DESC_PRIOR_EXP_LSB = 480;
localparam DESC_PRIOR_EXP_W = 3;
localparam DESC_RSV4_LSB = 483;
localparam DESC_RSV4_W = 29;
localparam DESC_ADDR_FIELD_W = 64;
localparam DESC_STRIDE_W = 32;
localparam ADDR_ALIGN_SHIFT = 7;

// Operation and modulation codes
localparam [3:0] OP_SIC = 4'd0;
localparam [3:0] OP_MMSE = 4'd1;
localparam [3:0] OP_SOFT = 4'd2;
localparam [1:0] QAM_QPSK = 2'd0;
localparam [1:0] QAM_16 = 2'd1;
localparam [1:0] QAM_64 = 2'd2;
localparam [1:0] QAM_256 = 2'd3;
localparam QAM_W = 2;

// Antenna count code carried on cfg_ant
localparam [1:0] ANT_16 = 2'd0;
localparam [1:0] ANT_32 = 2'd1;
localparam [1:0] ANT_64 = 2'd2;
localparam ANT_CODE_W = 2;

// Completion entry, 16 bytes
localparam CPL_W = 128;
localparam CPL_BYTES = 16;
localparam CPL_TAG_LSB = 0;
localparam CPL_STATUS_LSB = 32;
localparam CPL_STATUS_W = 4;
localparam CPL_INDEX_LSB = 40;
localparam CPL_PHASE_LSB = 48;
localparam CPL_RE_COUNT_LSB = 64;
localparam CPL_FAIL_PRB_LSB = 80;
localparam CPL_CYCLES_LSB = 96;

// Completion status codes
localparam [3:0] ST_OK = 4'd0;
localparam [3:0] ST_ERR_DESC = 4'd1;
localparam [3:0] ST_ERR_FETCH = 4'd2;
localparam [3:0] ST_ERR_RD = 4'd3;
localparam [3:0] ST_ERR_WR = 4'd4;
localparam STATUS_W = 4;

// Register offsets
localparam [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
localparam [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
localparam [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
localparam [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
localparam [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
localparam [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
localparam [AXIL_ADDR_W-1:0] REG_RD_LEAD = 12'h018;
localparam [AXIL_ADDR_W-1:0] REG_DESC_BASE_LO = 12'h020;
localparam [AXIL_ADDR_W-1:0] REG_DESC_BASE_HI = 12'h024;
localparam [AXIL_ADDR_W-1:0] REG_DESC_SIZE = 12'h028;
localparam [AXIL_ADDR_W-1:0] REG_DESC_TAIL = 12'h02C;
localparam [AXIL_ADDR_W-1:0] REG_DESC_HEAD = 12'h030;
localparam [AXIL_ADDR_W-1:0] REG_CPL_BASE_LO = 12'h040;
localparam [AXIL_ADDR_W-1:0] REG_CPL_BASE_HI = 12'h044;
localparam [AXIL_ADDR_W-1:0] REG_CPL_SIZE = 12'h048;
localparam [AXIL_ADDR_W-1:0] REG_CPL_HEAD = 12'h04C;
localparam [AXIL_ADDR_W-1:0] REG_CPL_TAIL = 12'h050;
localparam [AXIL_ADDR_W-1:0] REG_FAULT_INFO = 12'h060;
localparam [AXIL_ADDR_W-1:0] REG_FAULT_ADDR_LO = 12'h064;
localparam [AXIL_ADDR_W-1:0] REG_FAULT_ADDR_HI = 12'h068;
localparam [AXIL_ADDR_W-1:0] REG_JOB_COUNT = 12'h070;
localparam [AXIL_ADDR_W-1:0] REG_BUSY_CYCLES = 12'h074;

localparam [31:0] GSIC_ID = 32'h4753_4943;
localparam [31:0] GSIC_VERSION = 32'h0001_0200;
localparam [15:0] RD_LEAD_DEFAULT = 16'd160;

// Register fields
localparam CTRL_ENABLE_BIT = 0;
localparam CTRL_QRESET_BIT = 1;
localparam STATUS_BUSY_BIT = 0;
localparam STATUS_IDLE_BIT = 1;
localparam STATUS_HALTED_BIT = 2;
localparam STATUS_FAULT_BIT = 3;
localparam IRQ_CPL_BIT = 0;
localparam IRQ_FAULT_BIT = 1;
localparam IRQ_IDLE_BIT = 2;
localparam IRQ_W = 3;
localparam [3:0] FAULT_CPL_WRITE = 4'd1;

// Numeric formats between units
localparam ACC_W = 40;
localparam RAW_FRAC = 30;
localparam SIGMA2_W = 32;
localparam EXP_W = 6;
localparam GRAM_W = 18;
localparam GRAM_FRAC = 16;
localparam SIGMA2_MIN = 16;
localparam Z_W = 18;
localparam Z_FRAC = 14;
localparam COEF_W = 18;
localparam W_FRAC = 15;
localparam V_FRAC = 14;
localparam P_FRAC = 16;
localparam PEXP_W = 6;
localparam WEXP_W = 4;
localparam W_GRID_FRAC = 19;
localparam P_GUARD = 4;
localparam GCOL_FRAC = 17;
localparam MU_W = 18;
localparam MU_FRAC = 17;
localparam EST_W = 12;
localparam EST_FRAC = 5;
localparam EST_SHIFT_W = 6;
localparam EST_SHIFT_MAX = 63;
localparam SINR_W = 16;
localparam SINR_FRAC = 5;
localparam LLR_SCALE_W = 18;
localparam LLR_SCALE_FRAC = 8;
localparam LLR_W = 8;
localparam LLR_FRAC = 2;
localparam LLR_MAX_BYTES = 8;
localparam [LLR_W-1:0] LLR_SAT = 8'd127;

// Reciprocal seed and mantissa
localparam RECIP_NORM_W = 18;
localparam RECIP_MANT_FRAC = 16;
localparam RECIP_SEED_IDX_W = 5;
localparam RECIP_SEED_W = 10;
localparam RECIP_SEED_FRAC = 9;

// Normalization constants, applied as CSD shift-add multipliers
localparam SQRT_N_FRAC = 12;
localparam [15:0] SQRT_N_QPSK = 16'd5793;
localparam [15:0] SQRT_N_16QAM = 16'd12953;
localparam [15:0] SQRT_N_64QAM = 16'd26545;
localparam [15:0] SQRT_N_256QAM = 16'd53405;
localparam ISQRT_N_FRAC = 16;
localparam [15:0] ISQRT_N_QPSK = 16'd46341;
localparam [15:0] ISQRT_N_16QAM = 16'd20724;
localparam [15:0] ISQRT_N_64QAM = 16'd10112;
localparam [15:0] ISQRT_N_256QAM = 16'd5026;
localparam LLR_K_FRAC = 16;
localparam [17:0] LLR_K_QPSK = 18'd131072;
localparam [17:0] LLR_K_16QAM = 18'd26214;
localparam [17:0] LLR_K_64QAM = 18'd6242;
localparam [17:0] LLR_K_256QAM = 18'd1542;

// Array operation kinds
localparam [1:0] OPK_GRAM_LOAD = 2'd0;
localparam [1:0] OPK_GRAM = 2'd1;
localparam [1:0] OPK_GRAM_DIAG = 2'd2;
localparam [1:0] OPK_Z = 2'd3;

// Inverse engine command port and reciprocal sharing (values set by the
// inverse engine design)
localparam ENG_LANES = 16;
localparam ENG_CMD_W = 118;
localparam ENG_RSP_W = 580;
localparam RECIP_USERS = 3;
localparam RECIP_IN_W = 18;
localparam RECIP_OUT_W = 17;
localparam RECIP_EXP_W = 5;
localparam ENG_PEXP_W = 6;

// Engine command word
localparam ENG_OP_LSB = 0;
localparam ENG_OP_W = 4;
localparam ENG_MEM_COL_BIT = 4;
localparam ENG_MEM_IDX_LSB = 5;
localparam ENG_AUX_IDX_LSB = 9;
localparam ENG_LOAD_SV_BIT = 13;
localparam ENG_YHI_EN_BIT = 14;
localparam ENG_YHI_LSB = 15;
localparam ENG_YONE_EN_BIT = 19;
localparam ENG_YONE_LSB = 20;
localparam ENG_YONE_SH_LSB = 24;
localparam ENG_XSEL_LSB = 28;
localparam ENG_XCONJ_BIT = 30;
localparam ENG_YSEL_LSB = 31;
localparam ENG_YCONJ_BIT = 33;
localparam ENG_SHIFT_LSB = 34;
localparam ENG_SHIFT_W = 7;
localparam ENG_SHLANE_LSB = 41;
localparam ENG_MODE_LSB = 43;
localparam ENG_MODE_W = 3;
localparam ENG_FINAL_LSB = 46;
localparam ENG_FINAL_W = 3;
localparam ENG_DEST_LSB = 49;
localparam ENG_DEST_COL_BIT = 51;
localparam ENG_DEST_IDX_LSB = 52;
localparam ENG_DIAG_REAL_BIT = 56;
localparam ENG_INS_EN_BIT = 57;
localparam ENG_INS_LANE_LSB = 58;
localparam ENG_INS_IMM_BIT = 62;
localparam ENG_RSP_LSB = 63;
localparam ENG_WMASK_LSB = 65;
localparam ENG_IMM_LSB = 81;
localparam ENG_YHI_RANK_BIT = 117;

// Engine opcodes
localparam [3:0] ENG_OP_NOP = 4'd0;
localparam [3:0] ENG_OP_ACQUIRE = 4'd1;
localparam [3:0] ENG_OP_RELEASE = 4'd2;
localparam [3:0] ENG_OP_GRAM = 4'd3;
localparam [3:0] ENG_OP_DIAG = 4'd4;
localparam [3:0] ENG_OP_LOAD = 4'd5;
localparam [3:0] ENG_OP_LANE = 4'd6;

// Lane operation fields
localparam [1:0] ENG_X_IMM = 2'd0;
localparam [1:0] ENG_X_SV_AUX = 2'd1;
localparam [1:0] ENG_X_SV_LANE = 2'd2;
localparam [1:0] ENG_X_HV_LANE = 2'd3;
localparam [1:0] ENG_Y_MEM = 2'd0;
localparam [1:0] ENG_Y_HV = 2'd1;
localparam [1:0] ENG_Y_STAGE = 2'd2;
localparam [1:0] ENG_SH_NONE = 2'd0;
localparam [1:0] ENG_SH_PLUS = 2'd1;
localparam [1:0] ENG_SH_MINUS = 2'd2;
localparam [1:0] ENG_SH_DYN = 2'd3;
localparam [2:0] ENG_MODE_PLAIN = 3'd0;
localparam [2:0] ENG_MODE_SUB_MEM = 3'd1;
localparam [2:0] ENG_MODE_SUB_DG = 3'd2;
localparam [2:0] ENG_MODE_ACC_FIRST = 3'd3;
localparam [2:0] ENG_MODE_ACC_NEXT = 3'd4;
localparam [2:0] ENG_MODE_NEG = 3'd5;
localparam [2:0] ENG_MODE_SNAP_NEG = 3'd6;
localparam [2:0] ENG_FINAL_NONE = 3'd0;
localparam [2:0] ENG_FINAL_SNAP = 3'd1;
localparam [2:0] ENG_FINAL_GUARD = 3'd2;
localparam [2:0] ENG_FINAL_TEXP = 3'd3;
localparam [2:0] ENG_FINAL_PROBE = 3'd4;
localparam [1:0] ENG_DEST_NONE = 2'd0;
localparam [1:0] ENG_DEST_MEM = 2'd1;
localparam [1:0] ENG_DEST_SV = 2'd2;
localparam [1:0] ENG_DEST_DG = 2'd3;
localparam [1:0] ENG_RSP_NONE = 2'd0;
localparam [1:0] ENG_RSP_ROW = 2'd1;
localparam [1:0] ENG_RSP_BITLEN = 2'd2;
localparam [1:0] ENG_RSP_WIDE = 2'd3;

// Engine response word
localparam ENG_RSP_OP_LSB = 0;
localparam ENG_RSP_DATA_LSB = 4;
localparam ENG_RSP_S_LSB = 4 + ENG_LANES * COEF_W;
localparam ENG_BITLEN_W = 6;
localparam ENG_WIDE_W = 56;
localparam ENG_TERM_W = 64;
localparam ENG_ACC_W = 68;
localparam ENG_WEXP_MAX = 15;
localparam ENG_TEXP_BITS_MAX = 63;

// Op SOFT: priors, soft symbols, weights and the group scale
localparam CAPS_SOFT_BIT = 16;
localparam PRIOR_W = 8;
localparam PRIOR_EXP_W = 3;
localparam PBUF_BEATS = 12;
localparam TANH_IDX_W = 7;
localparam TANH_W = 8;
localparam XBAR_W = 6;
localparam CPX_XBAR_W = 2 * XBAR_W;
localparam XBAR_QUEUE_DEPTH = 8;
localparam V_W = 8;
localparam VSUM_W = 12;
localparam WGT_W = 8;
localparam WGT_EXP_W = 4;
localparam WGT_ENTRY_W = WGT_W + WGT_EXP_W;
localparam WSUM_W = 35;
localparam D_W = 18;
localparam [D_W-1:0] D_MIN = 18'd512;
localparam [D_W-1:0] D_MAX = 18'd262143;
localparam K_W = 20;
localparam ISNR_W = 24;
localparam ISNR_FRAC = 11;
localparam EST_WIDE_W = 22;
localparam ZF_W = 2 * Z_W + 2 * XBAR_W;
// Op SOFT filter from the priors: sample runs, vbar sets and loads
localparam EST_BUF_BEATS = 4;
localparam EST_OFFSET_W = 7;
localparam EST_RUNS_MAX = 4;
localparam VBAR_SETS = 2;
localparam VBAR_SUM_W = 11;
localparam [VBAR_SUM_W-1:0] VC_ONE = 11'd1536;
localparam [VBAR_SUM_W-1:0] VC_MIN = 11'd24;
localparam IB_W = 17;
localparam IB_FRAC = 10;
localparam LAM_W = 39;
localparam SIGMA2_MANT_W = 16;
localparam DEV_W = 16;
localparam TN_W = 13;
localparam TN_FRAC = 16;
localparam WGT_OFF = 6;
localparam D_FRAC = 12;
localparam INV_N_FRAC = 16;
localparam [15:0] INV_N_QPSK = 16'd32768;
localparam [15:0] INV_N_16QAM = 16'd6554;
localparam [15:0] INV_N_64QAM = 16'd1560;
localparam [15:0] INV_N_256QAM = 16'd386;

/* verilator lint_on UNUSEDPARAM */
