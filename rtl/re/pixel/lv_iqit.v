// ============================================================================
// lv_iqit.v : inverse quantization and inverse transform
// ============================================================================
`include "lv_defs.vh"

module lv_iqit (
    input  wire                       clk,
    input  wire                       rst_n,
    // MB information
    input  wire                       s_mbi_valid,
    output wire                       s_mbi_ready,
    input  wire [      `LV_MBI_W-1:0] s_mbi_data,
    // Coefficients
    input  wire                       s_coef_valid,
    output wire                       s_coef_ready,
    input  wire [`LV_COEF_BEAT_W-1:0] s_coef_data,
    input  wire [      `LV_CAT_W-1:0] s_coef_cat,
    input  wire [                3:0] s_coef_idx,
    input  wire [                2:0] s_coef_beat,
    input  wire                       s_coef_blk_last,
    input  wire                       s_coef_mb_last,
    // Scaling lists
    input  wire                       sl_wr_valid,
    input  wire [                4:0] sl_wr_index,
    input  wire [ `LV_REC_WORD_W-1:0] sl_wr_data,
    input  wire                       sl_flat,
    // Residual blocks
    output wire                       m_res_valid,
    input  wire                       m_res_ready,
    output wire [   16*`LV_RES_W-1:0] m_res_data,
    output wire [ `LV_PRED_BLK_W-1:0] m_res_blk,
    output wire                       m_res_zero,
    output wire                       m_res_pcm,
    output wire                       m_res_mb_last
);
    // Placeholder body until the datapath lands, inputs deliberately unused
    // verilator lint_off UNUSEDSIGNAL
    // verilator lint_off UNUSEDPARAM
    wire unused_inputs = &{1'b0, s_mbi_valid, s_mbi_data, s_coef_valid, s_coef_data, s_coef_cat,
        s_coef_idx, s_coef_beat, s_coef_blk_last, s_coef_mb_last, sl_wr_valid, sl_wr_index,
        sl_wr_data, sl_flat, m_res_ready, clk, rst_n};
    // verilator lint_on UNUSEDPARAM
    // verilator lint_on UNUSEDSIGNAL
    assign s_mbi_ready   = 1'b0;
    assign s_coef_ready  = 1'b0;
    assign m_res_valid   = 1'b0;
    assign m_res_data    = {16 * `LV_RES_W{1'b0}};
    assign m_res_blk     = {`LV_PRED_BLK_W{1'b0}};
    assign m_res_zero    = 1'b0;
    assign m_res_pcm     = 1'b0;
    assign m_res_mb_last = 1'b0;
endmodule
