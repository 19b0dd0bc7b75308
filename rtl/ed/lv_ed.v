// ============================================================================
// lv_ed.v : entropy decoder top
// ============================================================================
`include "lv_defs.vh"

module lv_ed #(
    parameter MAX_WIDTH_MBS  = `LV_MAX_WIDTH_MBS,
    parameter MAX_HEIGHT_MBS = `LV_MAX_HEIGHT_MBS
) (
    input wire clk,
    input wire rst_n,

    // Picture start
    input  wire                  s_start_valid,
    output wire                  s_start_ready,
    input  wire [ `LV_TAG_W-1:0] s_start_tag,
    input  wire [`LV_ADDR_W-1:0] s_start_desc_addr,
    input  wire [  `LV_WD_W-1:0] s_start_wd_limit,

    output wire                 started_valid,
    output wire [`LV_TAG_W-1:0] started_tag,
    output wire [`LV_POS_W-1:0] started_pos,

    // Picture done
    output wire                    m_done_valid,
    input  wire                    m_done_ready,
    output wire [   `LV_TAG_W-1:0] m_done_tag,
    output wire [ `LV_FLAGS_W-1:0] m_done_flags,
    output wire [`LV_MBADDR_W-1:0] m_done_mbs,
    output wire [   `LV_CYC_W-1:0] m_done_cycles,
    output wire                    m_done_timeout,

    // Record ring
    input  wire [`LV_ADDR_W-1:0] ring_base,
    input  wire [           4:0] ring_size_log2,
    input  wire [ `LV_POS_W-1:0] ring_release_pos,
    output wire [ `LV_POS_W-1:0] ring_ack_pos,

    output wire [1:0] bins_count,

    // Descriptor and bitstream read port
    output wire                     m_bs_arvalid,
    input  wire                     m_bs_arready,
    output wire [   `LV_ADDR_W-1:0] m_bs_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_bs_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_bs_arid,
    input  wire                     m_bs_rvalid,
    output wire                     m_bs_rready,
    input  wire                     m_bs_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_bs_rdata,
    input  wire [   `LV_RESP_W-1:0] m_bs_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_bs_rid,

    // Record ring write port
    output wire                     m_rec_awvalid,
    input  wire                     m_rec_awready,
    output wire [   `LV_ADDR_W-1:0] m_rec_awaddr,
    output wire [`LV_MEM_LEN_W-1:0] m_rec_awlen,
    output wire [`LV_MEM_LID_W-1:0] m_rec_awid,
    output wire                     m_rec_wvalid,
    input  wire                     m_rec_wready,
    output wire                     m_rec_wlast,
    output wire [   `LV_MEM_DW-1:0] m_rec_wdata,
    output wire [   `LV_MEM_SW-1:0] m_rec_wstrb,
    input  wire                     m_rec_bvalid,
    output wire                     m_rec_bready,
    input  wire [   `LV_RESP_W-1:0] m_rec_bresp,
    input  wire [`LV_MEM_LID_W-1:0] m_rec_bid
);

    // The body lands with the bitstream reader, slice header parser and record
    // writer. Until then every output is idle.
    assign s_start_ready  = 1'b0;
    assign started_valid  = 1'b0;
    assign started_tag    = {`LV_TAG_W{1'b0}};
    assign started_pos    = {`LV_POS_W{1'b0}};
    assign m_done_valid   = 1'b0;
    assign m_done_tag     = {`LV_TAG_W{1'b0}};
    assign m_done_flags   = {`LV_FLAGS_W{1'b0}};
    assign m_done_mbs     = {`LV_MBADDR_W{1'b0}};
    assign m_done_cycles  = {`LV_CYC_W{1'b0}};
    assign m_done_timeout = 1'b0;
    assign ring_ack_pos   = {`LV_POS_W{1'b0}};
    assign bins_count     = 2'd0;
    assign m_bs_arvalid   = 1'b0;
    assign m_bs_araddr    = {`LV_ADDR_W{1'b0}};
    assign m_bs_arlen     = {`LV_MEM_LEN_W{1'b0}};
    assign m_bs_arid      = {`LV_MEM_LID_W{1'b0}};
    assign m_bs_rready    = 1'b1;
    assign m_rec_awvalid  = 1'b0;
    assign m_rec_awaddr   = {`LV_ADDR_W{1'b0}};
    assign m_rec_awlen    = {`LV_MEM_LEN_W{1'b0}};
    assign m_rec_awid     = {`LV_MEM_LID_W{1'b0}};
    assign m_rec_wvalid   = 1'b0;
    assign m_rec_wlast    = 1'b0;
    assign m_rec_wdata    = {`LV_MEM_DW{1'b0}};
    assign m_rec_wstrb    = {`LV_MEM_SW{1'b0}};
    assign m_rec_bready   = 1'b1;

endmodule
