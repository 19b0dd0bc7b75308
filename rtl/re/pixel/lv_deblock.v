// ============================================================================
// lv_deblock.v : deblocking filter and tile output
// ============================================================================
`include "lv_defs.vh"

module lv_deblock #(
    parameter MAX_WIDTH_MBS = `LV_MAX_WIDTH_MBS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      `LV_MBX_W-1:0] pic_width_mbs,
    input  wire [      `LV_MBY_W-1:0] pic_height_mbs,
    // Reconstructed blocks
    input  wire                       s_rec_valid,
    output wire                       s_rec_ready,
    input  wire [`LV_PRED_BEAT_W-1:0] s_rec_data,
    input  wire [ `LV_PRED_BLK_W-1:0] s_rec_blk,
    input  wire                       s_rec_mb_last,
    input  wire [      `LV_MBI_W-1:0] s_rec_mbi,
    // Motion information
    input  wire                       s_mvi_valid,
    output wire                       s_mvi_ready,
    input  wire [      `LV_MVI_W-1:0] s_mvi_data,
    input  wire [                1:0] s_mvi_quad,
    input  wire                       s_mvi_mb_last,
    // Tiles
    output wire                       m_tile_valid,
    input  wire                       m_tile_ready,
    output wire [`LV_TILE_BEAT_W-1:0] m_tile_data,
    output wire                       m_tile_plane,
    output wire [      `LV_MBX_W-1:0] m_tile_x,
    output wire [     `LV_TROW_W-1:0] m_tile_row,
    output wire                       m_tile_half,
    output wire                       m_tile_last
);
    // Placeholder body until the datapath lands, inputs deliberately unused
    // verilator lint_off UNUSEDSIGNAL
    // verilator lint_off UNUSEDPARAM
    wire unused_inputs = &{1'b0, pic_width_mbs, pic_height_mbs, s_rec_valid, s_rec_data,
        s_rec_blk, s_rec_mb_last, s_rec_mbi, s_mvi_valid, s_mvi_data, s_mvi_quad, s_mvi_mb_last,
        m_tile_ready, clk, rst_n};
    wire [31:0] unused_depth = MAX_WIDTH_MBS;
    // verilator lint_on UNUSEDPARAM
    // verilator lint_on UNUSEDSIGNAL
    assign s_rec_ready  = 1'b0;
    assign s_mvi_ready  = 1'b0;
    assign m_tile_valid = 1'b0;
    assign m_tile_data  = {`LV_TILE_BEAT_W{1'b0}};
    assign m_tile_plane = 1'b0;
    assign m_tile_x     = {`LV_MBX_W{1'b0}};
    assign m_tile_row   = {`LV_TROW_W{1'b0}};
    assign m_tile_half  = 1'b0;
    assign m_tile_last  = 1'b0;
endmodule
