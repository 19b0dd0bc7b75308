// ============================================================================
// lv_writeback.v : tile and motion record writes, progress
// ============================================================================
`include "lv_defs.vh"

module lv_writeback (
    input  wire                       clk,
    input  wire                       rst_n,
    // Picture start
    input  wire                       s_start_valid,
    output wire                       s_start_ready,
    input  wire [     `LV_ADDR_W-1:0] s_start_base,
    input  wire [      `LV_MBX_W-1:0] s_start_width_mbs,
    input  wire [      `LV_MBY_W-1:0] s_start_height_mbs,
    input  wire                       abort_request,
    // Tiles
    input  wire                       s_tile_valid,
    output wire                       s_tile_ready,
    input  wire [`LV_TILE_BEAT_W-1:0] s_tile_data,
    input  wire                       s_tile_plane,
    input  wire [      `LV_MBX_W-1:0] s_tile_x,
    input  wire [     `LV_TROW_W-1:0] s_tile_row,
    input  wire                       s_tile_half,
    input  wire                       s_tile_last,
    // Motion records
    input  wire                       s_mrec_valid,
    output wire                       s_mrec_ready,
    input  wire [     `LV_MEM_DW-1:0] s_mrec_data,
    input  wire [   `LV_MBADDR_W-1:0] s_mrec_mb_addr,
    input  wire [                1:0] s_mrec_beat,
    input  wire                       s_mrec_last,
    // Write port
    output wire                       m_wb_awvalid,
    input  wire                       m_wb_awready,
    output wire [     `LV_ADDR_W-1:0] m_wb_awaddr,
    output wire [  `LV_MEM_LEN_W-1:0] m_wb_awlen,
    output wire [  `LV_MEM_LID_W-1:0] m_wb_awid,
    output wire                       m_wb_wvalid,
    input  wire                       m_wb_wready,
    output wire [     `LV_MEM_DW-1:0] m_wb_wdata,
    output wire [     `LV_MEM_SW-1:0] m_wb_wstrb,
    output wire                       m_wb_wlast,
    input  wire                       m_wb_bvalid,
    output wire                       m_wb_bready,
    input  wire [     `LV_RESP_W-1:0] m_wb_bresp,
    input  wire [  `LV_MEM_LID_W-1:0] m_wb_bid,
    // Progress and completion
    output wire [     `LV_TROW_W-1:0] progress,
    output wire                       mb_done,
    output wire                       m_done_valid,
    input  wire                       m_done_ready,
    output wire [    `LV_FLAGS_W-1:0] m_done_flags,
    output wire                       m_done_aborted
);
    // Placeholder body until the datapath lands, inputs deliberately unused
    // verilator lint_off UNUSEDSIGNAL
    // verilator lint_off UNUSEDPARAM
    wire unused_inputs = &{1'b0, s_start_valid, s_start_base, s_start_width_mbs,
        s_start_height_mbs, abort_request, s_tile_valid, s_tile_data, s_tile_plane, s_tile_x, s_tile_row,
        s_tile_half, s_tile_last, s_mrec_valid, s_mrec_data, s_mrec_mb_addr, s_mrec_beat,
        s_mrec_last, m_wb_awready, m_wb_wready, m_wb_bvalid, m_wb_bresp, m_wb_bid, m_done_ready,
        clk, rst_n};
    // verilator lint_on UNUSEDPARAM
    // verilator lint_on UNUSEDSIGNAL
    assign s_start_ready  = 1'b0;
    assign s_tile_ready   = 1'b0;
    assign s_mrec_ready   = 1'b0;
    assign m_wb_awvalid   = 1'b0;
    assign m_wb_awaddr    = {`LV_ADDR_W{1'b0}};
    assign m_wb_awlen     = {`LV_MEM_LEN_W{1'b0}};
    assign m_wb_awid      = {`LV_MEM_LID_W{1'b0}};
    assign m_wb_wvalid    = 1'b0;
    assign m_wb_wdata     = {`LV_MEM_DW{1'b0}};
    assign m_wb_wstrb     = {`LV_MEM_SW{1'b0}};
    assign m_wb_wlast     = 1'b0;
    assign m_wb_bready    = 1'b0;
    assign progress       = {`LV_TROW_W{1'b0}};
    assign mb_done        = 1'b0;
    assign m_done_valid   = 1'b0;
    assign m_done_flags   = {`LV_FLAGS_W{1'b0}};
    assign m_done_aborted = 1'b0;
endmodule
