// ============================================================================
// lv_sched_status_free.v : status writer cut for proofs, outputs free
// ============================================================================
`include "lv_defs.vh"

// The scheduler proofs read this in place of the status writer, whose
// outputs only free tags and write status entries. They are left free.
module lv_sched_status #(
    parameter NUM_CTX = 32
) (
    input wire clk,
    input wire rst_n,

    // Context status rings
    input wire [      NUM_CTX*`LV_ADDR_W-1:0] ctx_stat_base,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_size,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_wr,

    // Order entries from admission
    input  wire                        order_valid,
    output wire                        order_ready,
    input  wire [                 1:0] order_kind,
    input  wire [       `LV_TAG_W-1:0] order_tag,
    input  wire [       `LV_CTX_W-1:0] order_ctx,
    input  wire [`LV_RING_INDEX_W-1:0] order_index,
    input  wire [    `LV_RESULT_W-1:0] order_reject,

    // Picture at the head of the order
    output wire [`LV_TAG_W-1:0] head_tag,
    input  wire                 head_complete,

    // Picture being written and its table entries
    output reg  [  `LV_TAG_W-1:0] info_tag,
    input  wire [ `LV_SLOT_W-1:0] info_slot,
    input  wire [ `LV_ADDR_W-1:0] info_base,
    input  wire                   info_compressed,
    input  wire [           15:0] info_pages,
    input  wire [`LV_FLAGS_W-1:0] info_ed_flags,
    input  wire [  `LV_CYC_W-1:0] info_ed_cycles,
    input  wire                   info_ed_timeout,
    input  wire                   info_ref_error,

    // Engine results of finished pictures
    output wire                                                                      result_rd_en,
    output wire [                                                     `LV_TAG_W-1:0] result_rd_tag,
    input  wire [`LV_RESULT_W+`LV_FLAGS_W+2*`LV_MBADDR_W+`LV_CYC_W+`LV_ERRMAP_W-1:0] result_rd_data,

    // Buffer table update
    output wire                  bt_done_valid,
    input  wire                  bt_done_ready,
    output reg  [ `LV_CTX_W-1:0] bt_done_ctx,
    output reg  [`LV_SLOT_W-1:0] bt_done_slot,
    output reg  [`LV_ADDR_W-1:0] bt_done_base,
    output reg                   bt_done_compressed,
    output reg                   bt_done_error,
    output reg  [          15:0] bt_done_pages,

    // Status write port
    output wire                     m_stat_awvalid,
    input  wire                     m_stat_awready,
    output wire [   `LV_ADDR_W-1:0] m_stat_awaddr,
    output wire [`LV_MEM_LEN_W-1:0] m_stat_awlen,
    output wire [`LV_MEM_LID_W-1:0] m_stat_awid,
    output wire                     m_stat_wvalid,
    input  wire                     m_stat_wready,
    output wire                     m_stat_wlast,
    output wire [   `LV_MEM_DW-1:0] m_stat_wdata,
    output wire [   `LV_MEM_SW-1:0] m_stat_wstrb,
    input  wire                     m_stat_bvalid,
    output wire                     m_stat_bready,
    input  wire [   `LV_RESP_W-1:0] m_stat_bresp,
    input  wire [`LV_MEM_LID_W-1:0] m_stat_bid,

    // Results
    output wire                        stat_adv_valid,
    output wire [       `LV_CTX_W-1:0] stat_adv_ctx,
    output wire [`LV_RING_INDEX_W-1:0] stat_adv_index,
    output wire                        err_status_axi,
    output wire                        free_valid,
    output wire [       `LV_TAG_W-1:0] free_tag,
    output wire                        free_error,
    output wire                        idle
);
endmodule
