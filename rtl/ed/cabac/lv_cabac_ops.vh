// ============================================================================
// lv_cabac_ops.vh : CABAC engine operation codes
// ============================================================================
`ifndef LV_CABAC_OPS_VH
`define LV_CABAC_OPS_VH

`define LV_OP_W                 3
`define LV_OP_NONE              3'd0
`define LV_OP_REG               3'd1
`define LV_OP_BYP1              3'd2
`define LV_OP_BYP2              3'd3
`define LV_OP_TERM              3'd4
`define LV_OP_INIT              3'd5
`define LV_OP_RAW32             3'd6
`define LV_OP_ALIGN             3'd7

`define LV_CTX_IDX_W            10
`define LV_CTX_STATE_W          7

`endif
