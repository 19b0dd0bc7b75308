// ============================================================================
// lv_cavlc_states.vh : CAVLC parser states, record commands and errors
// ============================================================================
localparam [4:0] S_IDLE = 5'd0;
localparam [4:0] S_SETUP = 5'd1;
localparam [4:0] S_SKIP_RUN = 5'd2;
localparam [4:0] S_SKIP_MB = 5'd3;
localparam [4:0] S_MB_TYPE = 5'd4;
localparam [4:0] S_PCM_ALIGN = 5'd5;
localparam [4:0] S_PCM_HDR = 5'd6;
localparam [4:0] S_PCM_DATA = 5'd7;
localparam [4:0] S_T8_INTRA = 5'd8;
localparam [4:0] S_PRED_MODE = 5'd9;
localparam [4:0] S_CHROMA = 5'd10;
localparam [4:0] S_SUB_TYPE = 5'd11;
localparam [4:0] S_REF = 5'd12;
localparam [4:0] S_MVD = 5'd13;
localparam [4:0] S_CBP = 5'd14;
localparam [4:0] S_T8_INTER = 5'd15;
localparam [4:0] S_QPD = 5'd16;
localparam [4:0] S_HDR = 5'd17;
localparam [4:0] S_RESID_GO = 5'd18;
localparam [4:0] S_RESID = 5'd19;
localparam [4:0] S_MB_END = 5'd20;
localparam [4:0] S_NEXT = 5'd21;
localparam [4:0] S_ERR = 5'd22;
localparam [4:0] S_ERR_END = 5'd23;
localparam [4:0] S_DRAIN = 5'd24;
localparam [4:0] S_SKIP_NEXT = 5'd25;

localparam [1:0] CMD_WORD = 2'd0;
localparam [1:0] CMD_END = 2'd2;
localparam [1:0] CMD_ERR = 2'd3;

localparam [1:0] ERR_NONE = 2'd0;
localparam [1:0] ERR_ENTROPY = 2'd1;
localparam [1:0] ERR_OVERRUN = 2'd2;
localparam [1:0] ERR_ORDER = 2'd3;
