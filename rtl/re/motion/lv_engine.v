// ============================================================================
// lv_engine.v : reconstruction engine top
// ============================================================================
`include "lv_defs.vh"

module lv_engine #(
    parameter MAX_WIDTH_MBS  = `LV_MAX_WIDTH_MBS,
    parameter MAX_HEIGHT_MBS = `LV_MAX_HEIGHT_MBS
) (
    input wire clk,
    input wire rst_n,

    // Reference table
    input wire                  ref_wr_valid,
    input wire [ `LV_DPB_W-1:0] ref_wr_index,
    input wire [`LV_ADDR_W-1:0] ref_wr_base,
    input wire                  ref_wr_present,
    input wire                  ref_wr_compressed,
    input wire                  ref_wr_fenced,
    input wire                  ref_wr_error,

    // Picture start
    input  wire                     s_start_valid,
    output wire                     s_start_ready,
    input  wire [    `LV_TAG_W-1:0] s_start_tag,
    input  wire [     `LV_ED_W-1:0] s_start_ring,
    input  wire [    `LV_POS_W-1:0] s_start_pos,
    input  wire [   `LV_ADDR_W-1:0] s_start_out_base,
    input  wire [    `LV_MBX_W-1:0] s_start_width_mbs,
    input  wire [    `LV_MBY_W-1:0] s_start_height_mbs,
    input  wire [     `LV_WD_W-1:0] s_start_wd_limit,
    input  wire                     s_start_fence_active,
    input  wire [`LV_DPB_CNT_W-1:0] s_start_conceal_ref,

    // Record ring of the picture's entropy decoder
    input  wire [`LV_ADDR_W-1:0] ring_base,
    input  wire [           4:0] ring_size_log2,
    input  wire [ `LV_POS_W-1:0] ring_ack_pos,
    output wire [ `LV_POS_W-1:0] ring_consumed_pos,
    output wire                  ring_eop_seen,

    // Progress and fence
    input  wire [  `LV_TROW_W-1:0] partner_progress,
    input  wire                    fence_clear,
    output wire [  `LV_TROW_W-1:0] progress,
    output wire [`LV_MBADDR_W-1:0] cur_mb_addr,

    // Picture done
    output wire                    m_done_valid,
    input  wire                    m_done_ready,
    output wire [   `LV_TAG_W-1:0] m_done_tag,
    output wire [`LV_RESULT_W-1:0] m_done_result,
    output wire [ `LV_FLAGS_W-1:0] m_done_flags,
    output wire [`LV_MBADDR_W-1:0] m_done_decoded,
    output wire [`LV_MBADDR_W-1:0] m_done_concealed,
    output wire [   `LV_CYC_W-1:0] m_done_cycles,
    output wire [`LV_ERRMAP_W-1:0] m_done_errmap,

    // Stall reasons and MB pulse
    output wire stall_rec,
    output wire stall_fence,
    output wire stall_write,
    output wire stall_read,
    output wire mb_done,

    // Record read port
    output wire                     m_rec_arvalid,
    input  wire                     m_rec_arready,
    output wire [   `LV_ADDR_W-1:0] m_rec_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_rec_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_rec_arid,
    input  wire                     m_rec_rvalid,
    output wire                     m_rec_rready,
    input  wire                     m_rec_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_rec_rdata,
    input  wire [   `LV_RESP_W-1:0] m_rec_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_rec_rid,

    // Co-located motion read port
    output wire                     m_col_arvalid,
    input  wire                     m_col_arready,
    output wire [   `LV_ADDR_W-1:0] m_col_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_col_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_col_arid,
    input  wire                     m_col_rvalid,
    output wire                     m_col_rready,
    input  wire                     m_col_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_col_rdata,
    input  wire [   `LV_RESP_W-1:0] m_col_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_col_rid,

    // Reference tile read port
    output wire                     m_ref_arvalid,
    input  wire                     m_ref_arready,
    output wire [   `LV_ADDR_W-1:0] m_ref_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_ref_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_ref_arid,
    input  wire                     m_ref_rvalid,
    output wire                     m_ref_rready,
    input  wire                     m_ref_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_ref_rdata,
    input  wire [   `LV_RESP_W-1:0] m_ref_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_ref_rid,

    // Write-back port
    output wire                     m_wb_awvalid,
    input  wire                     m_wb_awready,
    output wire [   `LV_ADDR_W-1:0] m_wb_awaddr,
    output wire [`LV_MEM_LEN_W-1:0] m_wb_awlen,
    output wire [`LV_MEM_LID_W-1:0] m_wb_awid,
    output wire                     m_wb_wvalid,
    input  wire                     m_wb_wready,
    output wire                     m_wb_wlast,
    output wire [   `LV_MEM_DW-1:0] m_wb_wdata,
    output wire [   `LV_MEM_SW-1:0] m_wb_wstrb,
    input  wire                     m_wb_bvalid,
    output wire                     m_wb_bready,
    input  wire [   `LV_RESP_W-1:0] m_wb_bresp,
    input  wire [`LV_MEM_LID_W-1:0] m_wb_bid
);

    // Idle outputs until the pipeline is connected
    assign s_start_ready = '0;
    assign ring_consumed_pos = '0;
    assign ring_eop_seen = '0;
    assign progress = '0;
    assign cur_mb_addr = '0;
    assign m_done_valid = '0;
    assign m_done_tag = '0;
    assign m_done_result = '0;
    assign m_done_flags = '0;
    assign m_done_decoded = '0;
    assign m_done_concealed = '0;
    assign m_done_cycles = '0;
    assign m_done_errmap = '0;
    assign stall_rec = '0;
    assign stall_fence = '0;
    assign stall_write = '0;
    assign stall_read = '0;
    assign mb_done = '0;
    assign m_rec_arvalid = '0;
    assign m_rec_araddr = '0;
    assign m_rec_arlen = '0;
    assign m_rec_arid = '0;
    assign m_rec_rready = '0;
    assign m_col_arvalid = '0;
    assign m_col_araddr = '0;
    assign m_col_arlen = '0;
    assign m_col_arid = '0;
    assign m_col_rready = '0;
    assign m_ref_arvalid = '0;
    assign m_ref_araddr = '0;
    assign m_ref_arlen = '0;
    assign m_ref_arid = '0;
    assign m_ref_rready = '0;
    assign m_wb_awvalid = '0;
    assign m_wb_awaddr = '0;
    assign m_wb_awlen = '0;
    assign m_wb_awid = '0;
    assign m_wb_wvalid = '0;
    assign m_wb_wlast = '0;
    assign m_wb_wdata = '0;
    assign m_wb_wstrb = '0;
    assign m_wb_bready = '0;

endmodule
