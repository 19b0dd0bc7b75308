// ============================================================================
// lv_cabac_mb_defs.vh : MB parser states and neighbor entry fields
// ============================================================================
`ifndef LV_CABAC_MB_DEFS_VH
`define LV_CABAC_MB_DEFS_VH

// MB parser states
`define LV_MBS_W                5
`define LV_MBS_IDLE                 5'd0
`define LV_MBS_CTX_INIT             5'd1
`define LV_MBS_ENG_INIT             5'd2
`define LV_MBS_MB_NBR               5'd3
`define LV_MBS_SKIP                 5'd4
`define LV_MBS_MBTYPE               5'd5
`define LV_MBS_ISUF                 5'd6
`define LV_MBS_I_TERM               5'd7
`define LV_MBS_I16                  5'd8
`define LV_MBS_T8_PRE               5'd9
`define LV_MBS_PRED_FLAG            5'd10
`define LV_MBS_REM                  5'd11
`define LV_MBS_CHROMA               5'd12
`define LV_MBS_SUB                  5'd13
`define LV_MBS_REF                  5'd14
`define LV_MBS_MVD                  5'd15
`define LV_MBS_MVD_SUF              5'd16
`define LV_MBS_MVD_SIGN             5'd17
`define LV_MBS_CBP                  5'd18
`define LV_MBS_T8_POST              5'd19
`define LV_MBS_QPD                  5'd20
`define LV_MBS_EMIT                 5'd21
`define LV_MBS_RESID                5'd22
`define LV_MBS_EOS                  5'd23
`define LV_MBS_PCM_ALIGN            5'd24
`define LV_MBS_PCM_DATA             5'd25
`define LV_MBS_PCM_INIT             5'd26
`define LV_MBS_ERR                  5'd27
`define LV_MBS_DONE                 5'd28
`define LV_MBS_PART                 5'd29

// Neighbor entry fields, one entry per MB
`define LV_NB_SKIP                  0
`define LV_NB_INXN                  1
`define LV_NB_BDIR                  2
`define LV_NB_T8                    3
`define LV_NB_CNZ                   4
`define LV_NB_CBPL                  5
`define LV_NB_CBPC                  9
`define LV_NB_LDC                   11
`define LV_NB_CDC                   12
`define LV_NB_LUMA                  14
`define LV_NB_CAC                   18
`define LV_NB_MVD                   22
`define LV_NB_REF                   118
`define LV_NB_W                     122

`endif
