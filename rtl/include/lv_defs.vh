// ============================================================================
// lv_defs.vh : shared widths, fields, offsets and codes
// ============================================================================
`ifndef LV_DEFS_VH
`define LV_DEFS_VH

// ----------------------------------------------------------------------------
// Identification
// ----------------------------------------------------------------------------
`define LV_ID_VALUE             32'h4C56_4443
`define LV_VERSION_VALUE        32'h0001_0000

// ----------------------------------------------------------------------------
// Build limits (full build values, wrappers override parameters)
// ----------------------------------------------------------------------------
`define LV_MAX_ED               4
`define LV_MAX_RE               2
`define LV_MAX_CTX              32
`define LV_MAX_WIDTH_MBS        480
`define LV_MAX_HEIGHT_MBS       270
`define LV_MAX_DPB              16
`define LV_MAX_REFIDX           32
`define LV_NUM_SLOTS            32

// ----------------------------------------------------------------------------
// Widths
// ----------------------------------------------------------------------------
`define LV_ADDR_W               40
`define LV_AXI_ID_W             6
`define LV_MEM_DW               256
`define LV_MEM_SW               32
`define LV_MEM_LEN_W            3
`define LV_MEM_LID_W            2
`define LV_MEM_REQ_W            4
`define LV_RESP_W               2
`define LV_AXIL_AW              16
`define LV_AXIL_DW              32

`define LV_CTX_W                5
`define LV_TAG_W                4
`define LV_SLOT_W               5
`define LV_DPB_W                4
`define LV_DPB_CNT_W            5
`define LV_REFIDX_W             5
`define LV_ED_W                 2
`define LV_ED_DESC_BEAT_W       4
`define LV_ED_DESC_BEATS        15
`define LV_RE_W                 1
`define LV_MBX_W                9
`define LV_MBY_W                9
`define LV_MBADDR_W             17
`define LV_TROW_W               11
`define LV_POS_W                32
`define LV_POC_W                32
`define LV_QP_W                 6
`define LV_MV_W                 16
`define LV_COEF_W               16
`define LV_RES_W                16
`define LV_WD_W                 32
`define LV_FLAGS_W              16
`define LV_ERRMAP_W             320
`define LV_CYC_W                32

// ----------------------------------------------------------------------------
// Memory port rules
// ----------------------------------------------------------------------------
// Every internal burst stays inside one 256-byte aligned block, so it is at
// most 8 beats of 256 bits and never crosses 4 KB.
`define LV_MEM_BLOCK_BYTES      256
`define LV_MEM_MAX_BEATS        8
`define LV_RESP_OKAY            2'b00
`define LV_RESP_SLVERR          2'b10
`define LV_RESP_DECERR          2'b11

// Read requester indices, the upper four bits of the AXI read ID
`define LV_RID_SCHED            4'd0
`define LV_RID_BSR0             4'd1
`define LV_RID_REC_RD0          4'd5
`define LV_RID_COL0             4'd7
`define LV_RID_REF0             4'd9
`define LV_RID_L2               4'd11

// Write requester indices, the upper four bits of the AXI write ID
`define LV_WID_SCHED            4'd0
`define LV_WID_REC_WR0          4'd1
`define LV_WID_WB0              4'd5
`define LV_WID_RC0              4'd7

// ----------------------------------------------------------------------------
// Picture buffer geometry
// ----------------------------------------------------------------------------
`define LV_TILE_BYTES           64
`define LV_TILE_ROW_ALIGN       256
`define LV_HDR_ROW_ALIGN        128
`define LV_SECTION_ALIGN        4096
`define LV_SEG_TILES            4
`define LV_SEG_BYTES            256
`define LV_MOTION_MB_BYTES      128
// Motion record, one 32-byte part per 8x8 quadrant: four vectors of the
// quadrant's 4x4 blocks in bits 127:0, then the fields below
`define LV_MOT_QUAD_BYTES       32
`define LV_MOT_POC              159:128
`define LV_MOT_REF              164:160
`define LV_MOT_LONG             165
`define LV_MOT_LIST             166
`define LV_MOT_INTER            167
`define LV_BUF_BASE_ALIGN       4096

// Compressed reference format
`define LV_CMP_K_W              3
`define LV_CMP_ESC_ONES         16
`define LV_CMP_ESC_BITS         9
`define LV_CMP_ROW_MIN_BITS     26
`define LV_CMP_ROW_MAX_BITS     128
`define LV_CMP_TILE_RAW_BITS    512
`define LV_CMP_HDR_BYTES        4
`define LV_CMP_GRAY             8'd128
// Recompression units: row code length up to 11 + 15 * 25 bits, tile header
`define LV_RC_ROW_LEN_W         9
`define LV_RC_HDR_W             32
`define LV_RC_VALUE_W           12

// ----------------------------------------------------------------------------
// Record rings
// ----------------------------------------------------------------------------
`define LV_REC_WORD_W           64
`define LV_REC_MAX_MB_WORDS     256
`define LV_RING_MIN_BYTES       4096
`define LV_RING_MAX_LOG2        28

// Common header fields of every record
`define LV_REC_TYPE             63:60
`define LV_REC_LEN              59:51
`define LV_REC_LEN_W            9

// Record types
`define LV_REC_TYPE_W           4
`define LV_REC_PIC              4'h1
`define LV_REC_SLICE            4'h2
`define LV_REC_MB               4'h3
`define LV_REC_ERR              4'h4
`define LV_REC_EOP              4'h5
// A zero word pads the last beat of a picture and counts as a one-word record
`define LV_REC_PAD              4'h0

// Picture record, header word
`define LV_PIC_TAG              50:47
`define LV_PIC_WIDTH            46:38
`define LV_PIC_HEIGHT           37:29
`define LV_PIC_IDR              28
`define LV_PIC_REFERENCE        27
`define LV_PIC_CABAC            26
`define LV_PIC_T8X8_MODE        25
`define LV_PIC_CIP              24
`define LV_PIC_DIRECT_8X8       23
`define LV_PIC_WP_FLAG          22
`define LV_PIC_WBIPRED          21:20
`define LV_PIC_NUM_DPB          19:15
`define LV_PIC_CQP_OFFSET       14:10
`define LV_PIC_CQP_OFFSET2      9:5
`define LV_PIC_SCALING          4
// Picture record, word 1
`define LV_PIC_W1_POC           31:0
// Picture record, words 2 to 17, one per DPB entry
`define LV_PIC_DPB_POC          31:0
`define LV_PIC_DPB_VALID        32
`define LV_PIC_DPB_LONG         33
`define LV_PIC_DPB_ERROR        34
// Picture record, words 18 to 45: six 4x4 lists then two 8x8 lists, bytes in
// zigzag order, byte 0 of a list in bits 7:0 of its first word
`define LV_PIC_WORDS            46
`define LV_PIC_DPB_WORD0        2
`define LV_PIC_SL_WORD0         18

// Slice record, header word
`define LV_SLC_FIRST_MB         50:34
`define LV_SLC_TYPE             33:32
`define LV_SLC_DBK_IDC          31:30
`define LV_SLC_ALPHA            29:26
`define LV_SLC_BETA             25:22
`define LV_SLC_DIRECT_SPATIAL   21
`define LV_SLC_NREF0            20:16
`define LV_SLC_NREF1            15:11
`define LV_SLC_WMODE            10:9
`define LV_SLC_LUMA_DENOM       8:6
`define LV_SLC_CHROMA_DENOM     5:3
// Slice record, words 1 and 2: list 0, words 3 and 4: list 1, each entry a
// 4-bit DPB index, entry i in bits 4i+3:4i of the 128-bit pair (word 1 low)
`define LV_SLC_LIST_WORDS       5
// Slice record, one weight word per list 0 entry then per list 1 entry, only
// when the weight mode is explicit
`define LV_WT_LUMA_W            8:0
`define LV_WT_LUMA_O            16:9
`define LV_WT_CB_W              25:17
`define LV_WT_CB_O              33:26
`define LV_WT_CR_W              42:34
`define LV_WT_CR_O              50:43

`define LV_SLICE_P              2'd0
`define LV_SLICE_B              2'd1
`define LV_SLICE_I              2'd2

`define LV_WMODE_DEFAULT        2'd0
`define LV_WMODE_EXPLICIT       2'd1
`define LV_WMODE_IMPLICIT       2'd2

// MB record, header word 0
`define LV_MB_ADDR              50:34
`define LV_MB_KIND              33:30
`define LV_MB_PART              29:28
`define LV_MB_PRED0             27:26
`define LV_MB_PRED1             25:24
`define LV_MB_T8X8              23
`define LV_MB_CBP_CHROMA        22:21
`define LV_MB_CBP_LUMA          20:17
`define LV_MB_QP                16:11
`define LV_MB_I16_MODE          10:9
`define LV_MB_CHROMA_MODE       8:7
`define LV_MB_NMVD              6:1
// MB record, word 1
`define LV_MB_SUB0              51:48
`define LV_MB_SUB1              55:52
`define LV_MB_SUB2              59:56
`define LV_MB_SUB3              63:60
`define LV_MB_REF0_L0           4:0
`define LV_MB_REF1_L0           9:5
`define LV_MB_REF2_L0           14:10
`define LV_MB_REF3_L0           19:15
`define LV_MB_REF0_L1           24:20
`define LV_MB_REF1_L1           29:25
`define LV_MB_REF2_L1           34:30
`define LV_MB_REF3_L1           39:35
// MB record, word 2: 16 intra modes of 4 bits, entry i in bits 4i+3:4i,
// {prev_intra_pred_mode_flag, rem_intra_pred_mode}
// MB record, words 3 on: motion vector differences, two per word, in syntax
// order (all list 0, then all list 1), x in bits 15:0 and y in 31:16 of each
// half, the first of a pair in the low half
`define LV_MB_FIXED_WORDS       3

// MB kinds
`define LV_KIND_W               4
`define LV_KIND_I_NXN           4'd0
`define LV_KIND_I_16X16         4'd1
`define LV_KIND_I_PCM           4'd2
`define LV_KIND_P               4'd3
`define LV_KIND_B               4'd4
`define LV_KIND_P_SKIP          4'd5
`define LV_KIND_B_SKIP          4'd6
`define LV_KIND_B_DIRECT        4'd7

// Partitions
`define LV_PART_16X16           2'd0
`define LV_PART_16X8            2'd1
`define LV_PART_8X16            2'd2
`define LV_PART_8X8             2'd3

// Prediction directions of a partition or sub-MB
`define LV_PRED_DIRECT          2'd0
`define LV_PRED_L0              2'd1
`define LV_PRED_L1              2'd2
`define LV_PRED_BI              2'd3

// Sub-MB type nibble: {shape, pred}
`define LV_SUB_PRED             1:0
`define LV_SUB_SHAPE            3:2
`define LV_SHAPE_8X8            2'd0
`define LV_SHAPE_8X4            2'd1
`define LV_SHAPE_4X8            2'd2
`define LV_SHAPE_4X4            2'd3

// Residual block header word inside an MB record
`define LV_BLK_CAT              63:60
`define LV_BLK_IDX              59:56
`define LV_BLK_NCOEF            55:49
// Coefficient entries, two per word, the first in bits 31:0
`define LV_COEF_POS             5:0
`define LV_COEF_LEVEL           21:6
`define LV_COEF_ENTRY_W         32

// Residual block categories
`define LV_CAT_W                4
`define LV_CAT_LUMA_DC          4'd0
`define LV_CAT_LUMA_AC          4'd1
`define LV_CAT_LUMA_4X4         4'd2
`define LV_CAT_LUMA_8X8         4'd3
`define LV_CAT_CB_DC            4'd4
`define LV_CAT_CR_DC            4'd5
`define LV_CAT_CB_AC            4'd6
`define LV_CAT_CR_AC            4'd7
`define LV_CAT_PCM              4'd8
`define LV_CAT_NONE             4'd15

// Error and end-of-picture records
`define LV_ERR_MB_ADDR          50:34
`define LV_ERR_CODE             15:0
`define LV_EOP_TAG              50:47
`define LV_EOP_MB_COUNT         46:30
`define LV_EOP_FLAGS            15:0

// ----------------------------------------------------------------------------
// Error flags (status entry word 1, EOP and ERR records)
// ----------------------------------------------------------------------------
`define LV_ERRF_SLICE_HDR       0
`define LV_ERRF_ENTROPY         1
`define LV_ERRF_OVERRUN         2
`define LV_ERRF_MB_ORDER        3
`define LV_ERRF_RECORD          4
`define LV_ERRF_AXI             5
`define LV_ERRF_WD_ED           6
`define LV_ERRF_WD_RE           7
`define LV_ERRF_WR_BOUNDS       8
`define LV_ERRF_DECOMP          9
`define LV_ERRF_REF_ERROR       10
`define LV_ERRF_MISSING_MB      11
`define LV_ERRF_RING_LEN        12
`define LV_ERRF_NO_SLICE        13
`define LV_ERRF_PPS_ID          14
`define LV_ERRF_COLOCATED       15

// ----------------------------------------------------------------------------
// Status entry (64 bytes)
// ----------------------------------------------------------------------------
`define LV_STATUS_BYTES         64
`define LV_ST_W0_DESC_INDEX     15:0
`define LV_ST_W0_RESULT         23:16
`define LV_ST_W0_REJECT         31:24
// word 1: error flags; word 2: decoded MBs; word 3: concealed MBs;
// word 4: entropy cycles; word 5: reconstruction cycles;
// words 6 to 15: error map, bit r of the map is MB row r
`define LV_ST_WORD_FLAGS        1
`define LV_ST_WORD_DECODED      2
`define LV_ST_WORD_CONCEALED    3
`define LV_ST_WORD_ED_CYCLES    4
`define LV_ST_WORD_RE_CYCLES    5
`define LV_ST_WORD_MAP0         6

// Result codes
`define LV_RESULT_W             8
`define LV_RESULT_DECODED       8'd0
`define LV_RESULT_CONCEALED     8'd1
`define LV_RESULT_REJECTED      8'd2
`define LV_RESULT_TIMEOUT       8'd3
`define LV_RESULT_FLUSHED       8'd4

// Reject reasons
`define LV_REJ_NONE             8'd0
`define LV_REJ_MAGIC            8'd1
`define LV_REJ_GEOMETRY         8'd2
`define LV_REJ_UNSUPPORTED      8'd3
`define LV_REJ_FIELD_RANGE      8'd4
`define LV_REJ_OUT_SLOT         8'd5
`define LV_REJ_OUT_ALIGN        8'd6
`define LV_REJ_REF_INVALID      8'd7
`define LV_REJ_REF_SELF         8'd8
`define LV_REJ_DPB_COUNT        8'd9
`define LV_REJ_BITSTREAM        8'd10
`define LV_REJ_CONCEAL_REF      8'd11
`define LV_REJ_AXI              8'd12

// ----------------------------------------------------------------------------
// Descriptor (1,024 bytes), byte offsets
// ----------------------------------------------------------------------------
`define LV_DESC_BYTES           1024
`define LV_DESC_MAGIC_VALUE     32'h3144_564C
`define LV_D_MAGIC              10'h000
`define LV_D_FLAGS              10'h004
`define LV_D_GEOMETRY           10'h008
`define LV_D_SPS                10'h00C
`define LV_D_PPS                10'h010
`define LV_D_QPOFS              10'h014
`define LV_D_POC                10'h018
`define LV_D_FRAME_NUM          10'h01C
`define LV_D_OUT_SLOT           10'h020
`define LV_D_OUT_BASE_LO        10'h024
`define LV_D_OUT_BASE_HI        10'h028
`define LV_D_CONCEAL            10'h02C
`define LV_D_BS_ADDR_LO         10'h030
`define LV_D_BS_ADDR_HI         10'h034
`define LV_D_BS_LEN             10'h038
`define LV_D_NUM_DPB            10'h03C
`define LV_D_DPB0               10'h040
`define LV_D_DPB_STRIDE         8
`define LV_D_SCALING            10'h100

// Descriptor flags word
`define LV_DF_IDR               0
`define LV_DF_REFERENCE         1
`define LV_DF_CABAC             2
`define LV_DF_T8X8_MODE         3
`define LV_DF_CIP               4
`define LV_DF_DIRECT_8X8        5
`define LV_DF_DBK_CTRL          6
`define LV_DF_REDUNDANT_CNT     7
`define LV_DF_WP_FLAG           8
`define LV_DF_WBIPRED           10:9
`define LV_DF_BOTTOM_POC        11
`define LV_DF_DELTA_POC_ZERO    12
`define LV_DF_FRAME_MBS_ONLY    13
`define LV_DF_SCALING           14

// Descriptor geometry word
`define LV_DG_WIDTH             15:0
`define LV_DG_HEIGHT            31:16

// Descriptor SPS word
`define LV_DS_LOG2_FN           3:0
`define LV_DS_POC_TYPE          5:4
`define LV_DS_LOG2_POC          9:6
`define LV_DS_CHROMA_FMT        11:10
`define LV_DS_BIT_DEPTH_L       14:12
`define LV_DS_BIT_DEPTH_C       17:15
`define LV_DS_NAL_REF_IDC       19:18
`define LV_DS_NAL_TYPE          24:20

// Descriptor PPS word
`define LV_DP_PPS_ID            7:0
`define LV_DP_NREF0             12:8
`define LV_DP_NREF1             17:13
`define LV_DP_INIT_QP           23:18

// Descriptor QP offset word
`define LV_DQ_CQP_OFFSET        4:0
`define LV_DQ_CQP_OFFSET2       12:8

// Descriptor concealment word
`define LV_DC_REF               4:0
`define LV_DC_NONE              5'h1F

// Descriptor DPB entry, word 0 then POC in word 1
`define LV_DE_SLOT              4:0
`define LV_DE_MARK              6:5
`define LV_DE_FRAME_IDX         31:16
`define LV_MARK_UNUSED          2'd0
`define LV_MARK_SHORT           2'd1
`define LV_MARK_LONG            2'd2

// ----------------------------------------------------------------------------
// Register map, byte offsets on s_axil
// ----------------------------------------------------------------------------
`define LV_R_ID                 16'h0000
`define LV_R_VERSION            16'h0004
`define LV_R_BUILD              16'h0008
`define LV_R_MAX_SIZE           16'h000C
`define LV_R_CTRL               16'h0010
`define LV_R_RWS_THRESH         16'h0014
`define LV_R_WD_LIMIT           16'h0018
`define LV_R_IRQ_STATUS         16'h001C
`define LV_R_IRQ_ENABLE         16'h0020
`define LV_R_CTX_PENDING        16'h0024
`define LV_R_CTX_PENDING_EN     16'h0028
`define LV_R_ERROR              16'h002C
`define LV_R_STATUS             16'h0030
`define LV_R_RING0_BASE_LO      16'h0040
`define LV_R_RING0_BASE_HI      16'h0044
`define LV_R_RING0_SIZE         16'h0048
`define LV_R_RING_STRIDE        16'h0010
`define LV_R_PERF_CTRL          16'h0080
`define LV_R_PERF_CYCLES_LO     16'h0084
`define LV_R_PERF_CYCLES_HI     16'h0088
`define LV_R_PERF_MBS           16'h008C
`define LV_R_PERF_PICS          16'h0090
`define LV_R_PERF_BINS_LO       16'h0094
`define LV_R_PERF_BINS_HI       16'h0098
`define LV_R_PERF_REF_BYTES_LO  16'h009C
`define LV_R_PERF_REF_BYTES_HI  16'h00A0
`define LV_R_PERF_STALL_REC     16'h00A4
`define LV_R_PERF_STALL_FENCE   16'h00A8
`define LV_R_PERF_STALL_RWS     16'h00AC
`define LV_R_PERF_STALL_WRITE   16'h00B0
`define LV_R_PERF_STALL_READ    16'h00B4
`define LV_R_PERF_RE_BUSY       16'h00B8
`define LV_R_PERF_L2_HITS       16'h00BC
`define LV_R_PERF_L2_MISSES     16'h00C0
`define LV_R_PERF_L2_FILLS      16'h00C4

// Per-context block
`define LV_R_CTX_BASE           16'h1000
`define LV_R_CTX_STRIDE         16'h0040
`define LV_RC_CTRL              6'h00
`define LV_RC_STATE             6'h04
`define LV_RC_DESC_BASE_LO      6'h08
`define LV_RC_DESC_BASE_HI      6'h0C
`define LV_RC_DESC_SIZE         6'h10
`define LV_RC_DESC_PROD         6'h14
`define LV_RC_DESC_CONS         6'h18
`define LV_RC_STAT_BASE_LO      6'h1C
`define LV_RC_STAT_BASE_HI      6'h20
`define LV_RC_STAT_SIZE         6'h24
`define LV_RC_STAT_WR           6'h28
`define LV_RC_STAT_RD           6'h2C

// Global control fields
`define LV_CTRL_ENABLE          0
`define LV_CTRL_L2_EN           1
`define LV_CTRL_RC_EN           2
`define LV_CTRL_RWS_EN          3

// Context control fields
`define LV_CC_ENABLE            0
`define LV_CC_FLUSH             1
`define LV_CC_SYNC              2
`define LV_CC_RWS_EN            3

// Context state fields
`define LV_CS_ACTIVE            0
`define LV_CS_FLUSHING          1
`define LV_CS_CFG_ERROR         2

// Interrupt status and global error fields
`define LV_IRQ_CTX              0
`define LV_IRQ_ERROR            1
`define LV_GERR_STATUS_AXI      0
`define LV_GERR_DESC_AXI        1
`define LV_GERR_RING_CFG        2

// Global status, build parameter and maximum size fields
`define LV_GS_IDLE              0
`define LV_BLD_NUM_ED           3:0
`define LV_BLD_NUM_RE           7:4
`define LV_BLD_NUM_CTX          15:8
`define LV_BLD_AXI_DW           27:16
`define LV_BLD_HAS_L2           28
`define LV_MS_WIDTH             15:0
`define LV_MS_HEIGHT            31:16

// Performance counter control fields
`define LV_PC_ENABLE            0
`define LV_PC_CLEAR             1
`define LV_RWS_THRESH_MBS       16:0

// Reset values
`define LV_RWS_THRESH_RESET     32'd2
`define LV_WD_LIMIT_RESET       32'd8192
`define LV_RING_INDEX_W         16
`define LV_CTX_RING_MAX         32768

// ----------------------------------------------------------------------------
// Engine internal streams
// ----------------------------------------------------------------------------
// MB information, one transfer per MB from the record reader
`define LV_MBI_ADDR             16:0
`define LV_MBI_X                25:17
`define LV_MBI_Y                34:26
`define LV_MBI_KIND             38:35
`define LV_MBI_T8X8             39
`define LV_MBI_CBP_LUMA         43:40
`define LV_MBI_CBP_CHROMA       45:44
`define LV_MBI_QP               51:46
`define LV_MBI_I16_MODE         53:52
`define LV_MBI_CHROMA_MODE      55:54
`define LV_MBI_INTRA_MODES      119:56
`define LV_MBI_CONCEAL          120
`define LV_MBI_CIP              121
`define LV_MBI_DBK_IDC          123:122
`define LV_MBI_ALPHA            127:124
`define LV_MBI_BETA             131:128
`define LV_MBI_SLICE            147:132
`define LV_MBI_CQP_OFFSET       152:148
`define LV_MBI_CQP_OFFSET2      157:153
`define LV_MBI_FIRST            158
`define LV_MBI_LAST             159
`define LV_MBI_NZ_LUMA          175:160
`define LV_MBI_PART             177:176
`define LV_MBI_W                178

// Coefficient stream: eight levels a beat, in scan order
`define LV_COEF_BEAT_W          128
// Stream category of the beat holding both chroma DC blocks, Cb in lanes 0
// to 3 and Cr in lanes 4 to 7
`define LV_CAT_CHROMA_DC        4'd9
// Block list entry of the record buffer, one per residual block
`define LV_BLK_ENTRY_CAT        14:11
`define LV_BLK_ENTRY_IDX        10:7
`define LV_BLK_ENTRY_NCOEF      6:0
`define LV_BLK_ENTRY_W          15
// The entry is header bits 63:49.
`define LV_BLK_CAT_MSB          63
`define LV_BLK_NCOEF_LSB        49
`define LV_BLK_LIST_MAX         32
// Prediction stream: sixteen samples a beat, one 4x4 block
`define LV_PRED_BEAT_W          128
`define LV_PRED_BLK_W           5
// Motion information: one beat per 8x8 quadrant
`define LV_MVI_REF_L0           4:0
`define LV_MVI_REF_L1           9:5
`define LV_MVI_MV0              73:10
`define LV_MVI_W                266
// Motion syntax, record reader to MV unit: word kinds of a group
`define LV_MVS_MB               2'd0
`define LV_MVS_MVD              2'd1
`define LV_MVS_SLICE            2'd2
`define LV_MVS_DPB              2'd3
// MVS_MB word: word 1 of the MB record with MB_PRED0 and MB_PRED1 in 43:40
`define LV_MVS_PRED0            43:42
`define LV_MVS_PRED1            41:40
// Partition jobs, MV unit to reference fetch: prediction lists used
`define LV_JOB_PRED_L0          0
`define LV_JOB_PRED_L1          1
// Partition weights, MV unit to inter prediction: one transfer per job
`define LV_PW_PRED              1:0
`define LV_PW_MODE              3:2
`define LV_PW_LUMA_LOG_WD       6:4
`define LV_PW_CHROMA_LOG_WD     9:7
`define LV_PW_Y_W0              18:10
`define LV_PW_Y_W1              27:19
`define LV_PW_Y_O0              35:28
`define LV_PW_Y_O1              43:36
`define LV_PW_CB_W0             52:44
`define LV_PW_CB_W1             61:53
`define LV_PW_CB_O0             69:62
`define LV_PW_CB_O1             77:70
`define LV_PW_CR_W0             86:78
`define LV_PW_CR_W1             95:87
`define LV_PW_CR_O0             103:96
`define LV_PW_CR_O1             111:104
`define LV_PW_W                 112
`define LV_WT_W                 9
`define LV_WT_O_W               8
// Reference tile named beside each reference read
`define LV_RT_ROW               10:0
`define LV_RT_X                 19:11
`define LV_RT_PLANE             20
`define LV_RT_ENTRY             24:21
`define LV_RT_W                 25
// Reference read IDs from the fetch's pool, unique in flight
`define LV_REF_ID_W             7
// Reference L1: four ways of 64 sets, and the misses outstanding per engine
`define LV_REF_LINE_W           8
`define LV_REF_SET_W            6
`define LV_REF_TAG_W            19
`define LV_REF_MISSES           112
`define LV_REF_MISS_W           8
// Window numbers that order the two lanes' tag checks
`define LV_WSEQ_W               8
// Tile stream: half a tile a beat
`define LV_TILE_BEAT_W          256
// Lead of the motion path over the pixel path in MBs: ceil(550 / 96) + 2
`define LV_LEAD_MBS             8

// ----------------------------------------------------------------------------
// Shared L2
// ----------------------------------------------------------------------------
// Both lines of a 256-byte block sit in one bank, in one row of its tag RAM
`define LV_L2_BANKS             8
`define LV_L2_BANK_W            3
`define LV_L2_WAYS              4
`define LV_L2_WAY_W             2
`define LV_L2_ROWS              32
`define LV_L2_ROW_W             5
`define LV_L2_SECTORS           8
`define LV_L2_SEC_W             3
`define LV_L2_TAG_W             24
`define LV_L2_MSHRS             6
`define LV_L2_MSHR_W            3
// Reads listed on one miss entry, reads waiting for an entry, and ready
// reads of each port, per bank
`define LV_L2_WAITERS           8
`define LV_L2_WAITER_W          3
`define LV_L2_RETRY_DEPTH       4
`define LV_L2_READY_DEPTH       4
// Ready read from a bank to its port: {kind, id, tag, row, first, len, ways}
`define LV_L2_RDY_W             (2 + `LV_L2_ID_W + `LV_L2_TAG_W + `LV_L2_ROW_W + \
                                 `LV_L2_SEC_W + `LV_MEM_LEN_W + 2 * `LV_L2_WAY_W)
`define LV_L2_K_HIT             2'd0
`define LV_L2_K_ERR             2'd1
`define LV_L2_K_UNC             2'd2
// Address fields: sector, bank, row and tag of a byte address
`define LV_L2_A_SEC             7:5
`define LV_L2_A_HALF            7
`define LV_L2_A_BANK            10:8
// Bits folded into the bank, so a column of tiles spreads over the banks
`define LV_L2_A_BANK_XOR        13:11
`define LV_L2_A_ROW             15:11
`define LV_L2_A_TAG             39:16
// L2 port read IDs: a header read names a decompressor header cache entry,
// every other read the engine's read ID
`define LV_L2_ID_W              (`LV_REF_ID_W + 1)
`define LV_L2_ID_HDR            `LV_REF_ID_W
// Local IDs on the fabric port: fills, and one pass-through ID per engine
`define LV_L2_LID_FILL          2'd0
`define LV_L2_LID_PASS0         2'd2

`endif
