// ============================================================================
// lv_intra.v : intra prediction and reconstruction
// ============================================================================
`include "lv_defs.vh"

module lv_intra #(
    parameter MAX_WIDTH_MBS = `LV_MAX_WIDTH_MBS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      `LV_MBX_W-1:0] pic_width_mbs,
    // MB information
    input  wire                       s_mbi_valid,
    output wire                       s_mbi_ready,
    input  wire [      `LV_MBI_W-1:0] s_mbi_data,
    // Residual blocks
    input  wire                       s_res_valid,
    output wire                       s_res_ready,
    input  wire [   16*`LV_RES_W-1:0] s_res_data,
    input  wire [ `LV_PRED_BLK_W-1:0] s_res_blk,
    input  wire                       s_res_zero,
    input  wire                       s_res_pcm,
    input  wire                       s_res_mb_last,
    // Inter prediction
    input  wire                       s_pred_valid,
    output wire                       s_pred_ready,
    input  wire [`LV_PRED_BEAT_W-1:0] s_pred_data,
    input  wire [ `LV_PRED_BLK_W-1:0] s_pred_blk,
    input  wire                       s_pred_mb_last,
    // Reconstructed blocks
    output wire                       m_rec_valid,
    input  wire                       m_rec_ready,
    output wire [`LV_PRED_BEAT_W-1:0] m_rec_data,
    output wire [ `LV_PRED_BLK_W-1:0] m_rec_blk,
    output wire                       m_rec_mb_last,
    output wire [      `LV_MBI_W-1:0] m_rec_mbi
);
    // Placeholder body until the datapath lands, inputs deliberately unused
    // verilator lint_off UNUSEDSIGNAL
    // verilator lint_off UNUSEDPARAM
    wire unused_inputs = &{1'b0, pic_width_mbs, s_mbi_valid, s_mbi_data, s_res_valid, s_res_data,
        s_res_blk, s_res_zero, s_res_pcm, s_res_mb_last, s_pred_valid, s_pred_data, s_pred_blk,
        s_pred_mb_last, m_rec_ready, clk, rst_n};
    wire [31:0] unused_depth = MAX_WIDTH_MBS;
    // verilator lint_on UNUSEDPARAM
    // verilator lint_on UNUSEDSIGNAL
    assign s_mbi_ready   = 1'b0;
    assign s_res_ready   = 1'b0;
    assign s_pred_ready  = 1'b0;
    assign m_rec_valid   = 1'b0;
    assign m_rec_data    = {`LV_PRED_BEAT_W{1'b0}};
    assign m_rec_blk     = {`LV_PRED_BLK_W{1'b0}};
    assign m_rec_mb_last = 1'b0;
    assign m_rec_mbi     = {`LV_MBI_W{1'b0}};
endmodule
