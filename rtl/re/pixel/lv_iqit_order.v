// ============================================================================
// lv_iqit_order.v : residual blocks out in decoding order
// ============================================================================
`include "lv_defs.vh"

module lv_iqit_order (
    input  wire                      clk,
    input  wire                      rst_n,
    // One entry per MB: whether its luma comes from the 8x8 engine
    input  wire                      mb_valid,
    output wire                      mb_ready,
    input  wire                      mb_t8x8,
    // 4x4 transform results: {pcm, zero, block, residuals}
    input  wire                      idct4_valid,
    output wire                      idct4_ready,
    input  wire [  16*`LV_RES_W+6:0] idct4_data,
    // 8x8 transform results
    input  wire                      idct8_valid,
    output wire                      idct8_ready,
    input  wire [  16*`LV_RES_W-1:0] idct8_data,
    input  wire [`LV_PRED_BLK_W-1:0] idct8_blk,
    input  wire                      idct8_zero,
    // Residual blocks
    output wire                      m_res_valid,
    input  wire                      m_res_ready,
    output wire [  16*`LV_RES_W-1:0] m_res_data,
    output wire [`LV_PRED_BLK_W-1:0] m_res_blk,
    output wire                      m_res_zero,
    output wire                      m_res_pcm,
    output wire                      m_res_mb_last
);
    localparam Q_W = 16 * `LV_RES_W + 7;

    // ------------------------------------------------------------------------
    // 4x4 output queue
    // ------------------------------------------------------------------------
    wire           queue_valid;
    wire           queue_ready;
    wire [Q_W-1:0] queue_data;
    wire [    3:0] queue_count;

    lv_fifo #(
        .WIDTH(Q_W),
        .DEPTH(8)
    ) u_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(idct4_ready && idct4_valid),
        .s_ready(idct4_ready),
        .s_data (idct4_data),
        .m_valid(queue_valid),
        .m_ready(queue_ready),
        .m_data (queue_data),
        .count  (queue_count)
    );

    // ------------------------------------------------------------------------
    // Output in decoding order
    // ------------------------------------------------------------------------
    wire       order_valid;
    wire       order_t8x8;
    wire       order_take;
    wire [2:0] order_count;
    reg  [4:0] out_blk_reg;

    lv_fifo #(
        .WIDTH(1),
        .DEPTH(4)
    ) u_order (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(mb_valid),
        .s_ready(mb_ready),
        .s_data (mb_t8x8),
        .m_valid(order_valid),
        .m_ready(order_take),
        .m_data (order_t8x8),
        .count  (order_count)
    );

    wire from_idct8 = order_t8x8 && !out_blk_reg[4];
    assign m_res_valid   = order_valid && (from_idct8 ? idct8_valid : queue_valid);
    assign m_res_data    = from_idct8 ? idct8_data : queue_data[16*`LV_RES_W-1:0];
    assign m_res_blk     = out_blk_reg;
    assign m_res_zero    = from_idct8 ? idct8_zero : queue_data[16*`LV_RES_W+5];
    assign m_res_pcm     = !from_idct8 && queue_data[16*`LV_RES_W+6];
    assign m_res_mb_last = (out_blk_reg == 5'd23);
    assign idct8_ready   = order_valid && from_idct8 && m_res_ready;
    assign queue_ready   = order_valid && !from_idct8 && m_res_ready;
    assign order_take    = m_res_valid && m_res_ready && m_res_mb_last;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_blk_reg <= 5'd0;
        end else if (m_res_valid && m_res_ready) begin
            out_blk_reg <= m_res_mb_last ? 5'd0 : out_blk_reg + 5'd1;
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, queue_count, order_count, idct8_blk, queue_data[16*`LV_RES_W+:5]};
    // verilator lint_on UNUSEDSIGNAL
endmodule
