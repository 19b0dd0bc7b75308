// ============================================================================
// lv_sched_admit_free.v : admission cut for proofs, outputs free
// ============================================================================
`include "lv_defs.vh"

// The scheduler proofs read this in place of admission. Its outputs are
// left undriven, the proof script makes them free, and the harness
// constrains them to what admission can present.
module lv_sched_admit #(
    parameter NUM_ED         = 4,
    parameter NUM_CTX        = 32,
    parameter NUM_RE         = 2,
    parameter HAS_L2         = 1,
    parameter MAX_WIDTH_MBS  = 480,
    parameter MAX_HEIGHT_MBS = 270,
    parameter TAGS           = 16
) (
    input wire clk,
    input wire rst_n,

    // Settings
    input wire                                ctrl_enable,
    input wire                                ctrl_rc_en,
    input wire [                        31:0] wd_limit,
    input wire [                 NUM_CTX-1:0] ctx_enable,
    input wire [                 NUM_CTX-1:0] ctx_flush,
    input wire [                 NUM_CTX-1:0] ctx_sync,
    input wire [      NUM_CTX*`LV_ADDR_W-1:0] ctx_desc_base,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_size,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_prod,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_cons,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_size,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_wr,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_rd,

    // Context bookkeeping
    input  wire                 stat_adv_valid,
    input  wire [`LV_CTX_W-1:0] stat_adv_ctx,
    output wire                 cons_adv_valid,
    output wire [`LV_CTX_W-1:0] cons_adv_ctx,
    input  wire [          2:0] ed_avail,
    output reg  [  NUM_CTX-1:0] flush_done,
    output reg  [  NUM_CTX-1:0] ctx_active,
    output wire                 err_desc_axi,
    output wire                 idle,

    // Descriptor read port
    output wire                     m_desc_arvalid,
    input  wire                     m_desc_arready,
    output wire [   `LV_ADDR_W-1:0] m_desc_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_desc_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_desc_arid,
    input  wire                     m_desc_rvalid,
    output wire                     m_desc_rready,
    input  wire                     m_desc_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_desc_rdata,
    input  wire [   `LV_RESP_W-1:0] m_desc_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_desc_rid,
    output wire                     desc_beat_valid,
    output wire [              4:0] desc_beat_index,

    // Decode tags
    input  wire [     TAGS-1:0] tag_free,
    output wire                 tag_claim,
    output wire [`LV_TAG_W-1:0] tag_claim_id,
    output wire                 tag_release,

    // Status order entries
    input  wire                        order_ready,
    output wire                        order_valid,
    output wire [                 1:0] order_kind,
    output wire [       `LV_TAG_W-1:0] order_tag,
    output wire [       `LV_CTX_W-1:0] order_ctx,
    output wire [`LV_RING_INDEX_W-1:0] order_index,
    output wire [    `LV_RESULT_W-1:0] order_reject,

    // Admitted picture
    output wire                  pic_valid,
    output wire [ `LV_TAG_W-1:0] pic_tag,
    output wire [ `LV_CTX_W-1:0] pic_ctx,
    output wire [`LV_ADDR_W-1:0] pic_desc_addr,
    output wire [`LV_SLOT_W-1:0] pic_out_slot,
    output wire [`LV_ADDR_W-1:0] pic_out_base,
    output wire [ `LV_MBX_W-1:0] pic_width,
    output wire [ `LV_MBY_W-1:0] pic_height,
    output wire [  `LV_WD_W-1:0] pic_wd_budget,
    output wire [`LV_SLOT_W-1:0] pic_conceal,
    output wire                  pic_sync,
    output wire                  pic_pair_first,
    output wire                  pic_compressed,
    output wire [          15:0] pic_pages,
    output wire                  pic_ref_error,
    output wire [      TAGS-1:0] pic_depends,

    // Sync pair decision for the last first-of-pair picture
    output wire                 pair_valid,
    output wire [`LV_TAG_W-1:0] pair_tag,
    output wire                 pair_joined,
    output wire                 pair_independent,

    // Reference table of admitted pictures
    output wire                  ref_wr_en,
    output wire [           7:0] ref_wr_addr,
    output wire [`LV_ADDR_W-5:0] ref_wr_data,

    // Buffer table update of a finished picture
    input  wire                  bt_done_valid,
    output wire                  bt_done_ready,
    input  wire [ `LV_CTX_W-1:0] bt_done_ctx,
    input  wire [`LV_SLOT_W-1:0] bt_done_slot,
    input  wire [`LV_ADDR_W-1:0] bt_done_base,
    input  wire                  bt_done_compressed,
    input  wire                  bt_done_error,
    input  wire [          15:0] bt_done_pages,
    input  wire [ `LV_TAG_W-1:0] bt_done_tag,
    input  wire                  bt_done_skip
);
endmodule
