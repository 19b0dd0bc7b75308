// ============================================================================
// lv_sched_status.v : status entries in admission order
// ============================================================================
`include "lv_defs.vh"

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

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam TAG_W = `LV_TAG_W;
    localparam CTX_W = `LV_CTX_W;
    localparam ADDR_W = `LV_ADDR_W;
    localparam IW = `LV_RING_INDEX_W;
    localparam MBA_W = `LV_MBADDR_W;
    localparam FLAGS_W = `LV_FLAGS_W;
    localparam CYC_W = `LV_CYC_W;
    localparam MAP_W = `LV_ERRMAP_W;
    localparam RES_W = `LV_RESULT_W;
    localparam CI_W = (NUM_CTX <= 2) ? 1 : $clog2(NUM_CTX);
    localparam ORDER_W = 2 + TAG_W + CTX_W + IW + RES_W;
    localparam ORDER_DEPTH = 32;
    localparam RESULT_W = RES_W + FLAGS_W + 2 * MBA_W + CYC_W + MAP_W;

    localparam [1:0] KIND_PIC = 2'd0;
    localparam [1:0] KIND_FLUSH = 2'd2;

    // ------------------------------------------------------------------------
    // Status order
    // ------------------------------------------------------------------------
    wire               order_head_valid;
    wire [ORDER_W-1:0] order_head;
    wire               order_pop;

    lv_fifo #(
        .WIDTH(ORDER_W),
        .DEPTH(ORDER_DEPTH)
    ) u_order (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(order_valid),
        .s_ready(order_ready),
        .s_data ({order_kind, order_tag, order_ctx, order_index, order_reject}),
        .m_valid(order_head_valid),
        .m_ready(order_pop),
        .m_data (order_head),
        // verilator lint_off PINCONNECTEMPTY
        // The fill level is not needed, s_ready holds admission.
        .count  ()
        // verilator lint_on PINCONNECTEMPTY
    );

    wire [      1:0] oh_kind = order_head[ORDER_W-1-:2];
    wire [TAG_W-1:0] oh_tag = order_head[ORDER_W-3-:TAG_W];
    wire [CTX_W-1:0] oh_ctx = order_head[IW+RES_W+:CTX_W];
    wire [   IW-1:0] oh_index = order_head[RES_W+:IW];
    wire [RES_W-1:0] oh_reject = order_head[RES_W-1:0];
    wire             oh_pic = (oh_kind == KIND_PIC);
    wire             oh_complete = head_complete;

    // ------------------------------------------------------------------------
    // Status writer
    // ------------------------------------------------------------------------
    localparam [2:0] S_IDLE = 3'd0;
    localparam [2:0] S_LOAD = 3'd1;
    localparam [2:0] S_FORM = 3'd2;
    localparam [2:0] S_TABLE = 3'd3;
    localparam [2:0] S_WRITE = 3'd4;
    localparam [2:0] S_RESP = 3'd5;
    localparam [2:0] S_DONE = 3'd6;

    reg [2:0] st_state_reg;
    reg [CTX_W-1:0] st_ctx_reg;
    reg st_pic_reg;
    reg st_flush_reg;
    reg [IW-1:0] st_index_reg;
    reg [RES_W-1:0] st_reject_reg;
    reg [IW-1:0] st_position_reg;
    reg [ADDR_W-1:0] st_base_reg;
    reg [ADDR_W-1:0] st_addr_reg;
    reg st_aw_done_reg;
    reg [1:0] st_beat_reg;
    reg [2*`LV_MEM_DW-1:0] st_data_reg;
    reg st_bresp_error_reg;

    wire st_start = (st_state_reg == S_IDLE) && order_head_valid && (!oh_pic || oh_complete);

    assign result_rd_en  = st_start;
    assign result_rd_tag = oh_tag;

    // Status words of a finished picture
    wire [  RES_W-1:0] rs_result = result_rd_data[RESULT_W-1-:RES_W];
    wire [FLAGS_W-1:0] rs_flags = result_rd_data[RESULT_W-RES_W-1-:FLAGS_W];
    wire [  MBA_W-1:0] rs_decoded = result_rd_data[CYC_W+MAP_W+MBA_W+:MBA_W];
    wire [  MBA_W-1:0] rs_concealed = result_rd_data[CYC_W+MAP_W+:MBA_W];
    wire [  CYC_W-1:0] rs_cycles = result_rd_data[MAP_W+:CYC_W];
    wire [  MAP_W-1:0] rs_map = result_rd_data[MAP_W-1:0];

    reg  [FLAGS_W-1:0] st_flags;
    reg  [  RES_W-1:0] st_result;

    always @(*) begin
        st_flags = rs_flags | info_ed_flags;
        if (info_ref_error) begin
            st_flags[`LV_ERRF_REF_ERROR] = 1'b1;
        end
        if (info_ed_timeout) begin
            st_flags[`LV_ERRF_WD_ED] = 1'b1;
        end
        if ((rs_result == `LV_RESULT_TIMEOUT) || info_ed_timeout) begin
            st_result = `LV_RESULT_TIMEOUT;
        end else if ((rs_result == `LV_RESULT_CONCEALED) || (rs_concealed != {MBA_W{1'b0}})) begin
            st_result = `LV_RESULT_CONCEALED;
        end else begin
            st_result = `LV_RESULT_DECODED;
        end
    end

    wire [IW-1:0] st_stat_size = ctx_stat_size[st_ctx_reg[CI_W-1:0]*IW+:IW];
    wire [IW-1:0] st_stat_wr = ctx_stat_wr[st_ctx_reg[CI_W-1:0]*IW+:IW];
    wire [ADDR_W-1:0] st_stat_base = ctx_stat_base[st_ctx_reg[CI_W-1:0]*ADDR_W+:ADDR_W];

    assign bt_done_valid = (st_state_reg == S_TABLE) && st_pic_reg;

    assign m_stat_awvalid = (st_state_reg == S_WRITE) && !st_aw_done_reg;
    assign m_stat_awaddr = st_addr_reg;
    assign m_stat_awlen = 3'd1;
    assign m_stat_awid = {`LV_MEM_LID_W{1'b0}};
    assign m_stat_wvalid = (st_state_reg == S_WRITE) && (st_beat_reg != 2'd2);
    assign m_stat_wlast = (st_beat_reg == 2'd1);
    assign m_stat_wdata   = st_beat_reg[0] ? st_data_reg[2*`LV_MEM_DW-1:`LV_MEM_DW] :
        st_data_reg[`LV_MEM_DW-1:0];
    assign m_stat_wstrb = {`LV_MEM_SW{1'b1}};
    assign m_stat_bready = (st_state_reg == S_RESP);

    assign stat_adv_valid = (st_state_reg == S_DONE);
    assign stat_adv_ctx = st_ctx_reg;
    assign order_pop = (st_state_reg == S_DONE);
    assign err_status_axi = (st_state_reg == S_DONE) && st_bresp_error_reg;
    assign stat_adv_index = st_index_reg;
    assign head_tag = oh_tag;
    assign free_valid = (st_state_reg == S_DONE) && st_pic_reg;
    assign free_tag = info_tag;
    assign free_error = bt_done_error;
    assign idle = !order_head_valid && (st_state_reg == S_IDLE);

    always @(posedge clk) begin
        if (!rst_n) begin
            st_state_reg       <= S_IDLE;
            st_aw_done_reg     <= 1'b0;
            st_beat_reg        <= 2'd0;
            st_bresp_error_reg <= 1'b0;
            st_pic_reg         <= 1'b0;
            st_flush_reg       <= 1'b0;
        end else begin
            case (st_state_reg)
                S_IDLE: begin
                    if (st_start) begin
                        st_state_reg  <= S_LOAD;
                        st_pic_reg    <= oh_pic;
                        st_flush_reg  <= (oh_kind == KIND_FLUSH);
                        info_tag      <= oh_tag;
                        st_ctx_reg    <= oh_ctx;
                        st_index_reg  <= oh_index;
                        st_reject_reg <= oh_reject;
                    end
                end
                S_LOAD: begin
                    st_state_reg       <= S_FORM;
                    st_position_reg    <= st_stat_wr & (st_stat_size - 1'b1);
                    st_base_reg        <= st_stat_base;
                    bt_done_ctx        <= st_ctx_reg;
                    bt_done_slot       <= info_slot;
                    bt_done_base       <= info_base;
                    bt_done_compressed <= info_compressed;
                    bt_done_pages      <= info_pages;
                end
                S_FORM: begin
                    st_state_reg <= S_TABLE;
                    st_addr_reg  <= st_base_reg + {{(ADDR_W - IW - 6) {1'b0}}, st_position_reg, 6'd0};
                    bt_done_error <= (st_result != `LV_RESULT_DECODED) ||
                        (st_flags != {FLAGS_W{1'b0}});
                    if (st_pic_reg) begin
                        st_data_reg <= {
                            rs_map,
                            rs_cycles,
                            info_ed_cycles,
                            {(32 - MBA_W) {1'b0}},
                            rs_concealed,
                            {(32 - MBA_W) {1'b0}},
                            rs_decoded,
                            {(32 - FLAGS_W) {1'b0}},
                            st_flags,
                            `LV_REJ_NONE,
                            st_result,
                            st_index_reg
                        };
                    end else begin
                        st_data_reg <= {
                            {(2 * `LV_MEM_DW - 32) {1'b0}},
                            st_flush_reg ? `LV_REJ_NONE : st_reject_reg,
                            st_flush_reg ? `LV_RESULT_FLUSHED : `LV_RESULT_REJECTED,
                            st_index_reg
                        };
                    end
                end
                S_TABLE: begin
                    if (!st_pic_reg || bt_done_ready) begin
                        st_state_reg   <= S_WRITE;
                        st_aw_done_reg <= 1'b0;
                        st_beat_reg    <= 2'd0;
                    end
                end
                S_WRITE: begin
                    if (m_stat_awvalid && m_stat_awready) begin
                        st_aw_done_reg <= 1'b1;
                    end
                    if (m_stat_wvalid && m_stat_wready) begin
                        st_beat_reg <= st_beat_reg + 1'b1;
                    end
                    if ((st_aw_done_reg || m_stat_awready) &&
                        ((st_beat_reg == 2'd2) || (m_stat_wready && m_stat_wlast))) begin
                        st_state_reg <= S_RESP;
                    end
                end
                S_RESP: begin
                    if (m_stat_bvalid) begin
                        st_bresp_error_reg <= m_stat_bresp != `LV_RESP_OKAY;
                        st_state_reg       <= S_DONE;
                    end
                end
                default: begin
                    st_state_reg       <= S_IDLE;
                    st_bresp_error_reg <= 1'b0;
                end
            endcase
        end
    end


    wire unused_status = &{1'b0, m_stat_bid};

endmodule
