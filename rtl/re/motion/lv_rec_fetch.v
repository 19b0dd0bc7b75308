// ============================================================================
// lv_rec_fetch.v : record ring inputs, prefetch and beat slice
// ============================================================================
`include "lv_defs.vh"

module lv_rec_fetch (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                 start,
    input wire [`LV_POS_W-1:0] start_pos,
    input wire                 stop,

    // Ring of the picture's entropy decoder
    input  wire [`LV_ADDR_W-1:0] ring_base,
    input  wire [           4:0] ring_size_log2,
    input  wire [ `LV_POS_W-1:0] ring_ack_pos,
    input  wire                  ring_final,
    output reg                   final_taken,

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

    // Beats in ring order
    output wire                  m_beat_valid,
    input  wire                  m_beat_ready,
    output wire [`LV_MEM_DW-1:0] m_beat_data,

    output wire axi_idle,
    output wire axi_error,
    output wire starved
);
    // ------------------------------------------------------------------------
    // Ring inputs
    // ------------------------------------------------------------------------
    // The acknowledged position and the final flag are taken together, one
    // cycle late, so a final flag never meets an older position. A late
    // position only holds the prefetch back.
    reg [`LV_ADDR_W-1:0] ring_base_reg;
    reg [ `LV_POS_W-1:0] ring_mask_reg;
    reg [ `LV_POS_W-1:0] ring_ack_pos_reg;

    always @(posedge clk) begin
        ring_base_reg    <= ring_base;
        ring_mask_reg    <= ~({`LV_POS_W{1'b1}} << ring_size_log2);
        ring_ack_pos_reg <= ring_ack_pos;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            final_taken <= 1'b0;
        end else begin
            final_taken <= ring_final;
        end
    end

    // ------------------------------------------------------------------------
    // Ring prefetch
    // ------------------------------------------------------------------------
    wire                  ring_beat_valid;
    wire                  ring_beat_ready;
    wire [`LV_MEM_DW-1:0] ring_beat_data;
    wire                  ring_starved;

    lv_rec_ring u_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (start),
        .start_pos    (start_pos),
        .stop         (stop),
        .ring_base    (ring_base_reg),
        .ring_mask    (ring_mask_reg),
        .ring_ack_pos (ring_ack_pos_reg),
        .m_rec_arvalid(m_rec_arvalid),
        .m_rec_arready(m_rec_arready),
        .m_rec_araddr (m_rec_araddr),
        .m_rec_arlen  (m_rec_arlen),
        .m_rec_arid   (m_rec_arid),
        .m_rec_rvalid (m_rec_rvalid),
        .m_rec_rready (m_rec_rready),
        .m_rec_rlast  (m_rec_rlast),
        .m_rec_rdata  (m_rec_rdata),
        .m_rec_rresp  (m_rec_rresp),
        .m_rec_rid    (m_rec_rid),
        .m_beat_valid (ring_beat_valid),
        .m_beat_ready (ring_beat_ready),
        .m_beat_data  (ring_beat_data),
        .axi_idle     (axi_idle),
        .axi_error    (axi_error),
        .starved      (ring_starved)
    );

    // The walk settles its beat take late in the cycle, so the beat buffer
    // sees it through a register slice.
    lv_reg_slice #(
        .WIDTH(`LV_MEM_DW)
    ) u_beat_slice (
        .clk    (clk),
        .rst_n  (rst_n && !start),
        .s_valid(ring_beat_valid),
        .s_ready(ring_beat_ready),
        .s_data (ring_beat_data),
        .m_valid(m_beat_valid),
        .m_ready(m_beat_ready),
        .m_data (m_beat_data)
    );

    assign starved = ring_starved && !m_beat_valid;

endmodule
