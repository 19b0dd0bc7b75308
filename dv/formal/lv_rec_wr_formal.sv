// ============================================================================
// lv_rec_wr_formal.sv : record writer proof harness, ring bounds
// ============================================================================
`include "lv_defs.vh"

module lv_rec_wr_formal (
    input wire clk,

    // Free stimulus
    input wire                          rst_n,
    input wire [        `LV_ADDR_W-1:0] ring_base,
    input wire [                   4:0] ring_size_log2,
    input wire [         `LV_POS_W-1:0] ring_release_pos,
    input wire                          pic_start,
    input wire [      `LV_MBADDR_W-1:0] pic_mbs,
    input wire                          rec_drop,
    input wire                          flush,
    input wire                          s_rw_valid,
    input wire [    `LV_REC_WORD_W-1:0] s_rw_data,
    input wire                          s_rw_last,
    input wire                          m_rec_awready,
    input wire                          m_rec_wready,
    input wire                          m_rec_bvalid,
    input wire [        `LV_RESP_W-1:0] m_rec_bresp,
    input wire [     `LV_MEM_LID_W-1:0] m_rec_bid
);
    localparam ADDR_W = `LV_ADDR_W;
    localparam RING_MIN_LOG2 = 12;
    localparam RING_MAX_LOG2 = 28;

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg init_reg = 1'b0;
    always @(posedge clk) init_reg <= 1'b1;
    always @(*) assume (rst_n == init_reg);

    // ------------------------------------------------------------------------
    // Ring registers as the register unit accepts them
    // ------------------------------------------------------------------------
    // The ring can only be set while the decoder is idle, so the harness
    // holds it over the trace: a size from 4,096 bytes to 2^28 bytes and a
    // base aligned to it.
    reg [ADDR_W-1:0] base_seen_reg;
    reg [       4:0] log2_seen_reg;

    always @(posedge clk) begin
        base_seen_reg <= ring_base;
        log2_seen_reg <= ring_size_log2;
    end

    wire [ADDR_W:0] ring_bytes = {{ADDR_W{1'b0}}, 1'b1} << ring_size_log2;

    always @(*) begin
        if (init_reg) begin
            assume (ring_base == base_seen_reg);
            assume (ring_size_log2 == log2_seen_reg);
        end
        assume (ring_size_log2 >= RING_MIN_LOG2 && ring_size_log2 <= RING_MAX_LOG2);
        assume (({1'b0, ring_base} & (ring_bytes - 1'b1)) == {(ADDR_W + 1) {1'b0}});
    end

    // ------------------------------------------------------------------------
    // Unit under proof
    // ------------------------------------------------------------------------
    wire [    `LV_POS_W-1:0] ring_ack_pos;
    wire                     ring_full;
    wire                     flush_done;
    wire [    `LV_POS_W-1:0] pos;
    wire [ `LV_MBADDR_W-1:0] mb_count;
    wire                     err_record;
    wire                     err_axi;
    wire                     s_rw_ready;
    wire                     m_rec_awvalid;
    wire [   `LV_ADDR_W-1:0] m_rec_awaddr;
    wire [`LV_MEM_LEN_W-1:0] m_rec_awlen;
    wire [`LV_MEM_LID_W-1:0] m_rec_awid;
    wire                     m_rec_wvalid;
    wire                     m_rec_wlast;
    wire [   `LV_MEM_DW-1:0] m_rec_wdata;
    wire [   `LV_MEM_SW-1:0] m_rec_wstrb;
    wire                     m_rec_bready;

    lv_rec_wr u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .ring_base       (ring_base),
        .ring_size_log2  (ring_size_log2),
        .ring_release_pos(ring_release_pos),
        .ring_ack_pos    (ring_ack_pos),
        .ring_full       (ring_full),
        .pic_start       (pic_start),
        .pic_mbs         (pic_mbs),
        .rec_drop        (rec_drop),
        .flush           (flush),
        .flush_done      (flush_done),
        .pos             (pos),
        .mb_count        (mb_count),
        .err_record      (err_record),
        .err_axi         (err_axi),
        .s_rw_valid      (s_rw_valid),
        .s_rw_ready      (s_rw_ready),
        .s_rw_data       (s_rw_data),
        .s_rw_last       (s_rw_last),
        .m_rec_awvalid   (m_rec_awvalid),
        .m_rec_awready   (m_rec_awready),
        .m_rec_awaddr    (m_rec_awaddr),
        .m_rec_awlen     (m_rec_awlen),
        .m_rec_awid      (m_rec_awid),
        .m_rec_wvalid    (m_rec_wvalid),
        .m_rec_wready    (m_rec_wready),
        .m_rec_wlast     (m_rec_wlast),
        .m_rec_wdata     (m_rec_wdata),
        .m_rec_wstrb     (m_rec_wstrb),
        .m_rec_bvalid    (m_rec_bvalid),
        .m_rec_bready    (m_rec_bready),
        .m_rec_bresp     (m_rec_bresp),
        .m_rec_bid       (m_rec_bid)
    );

    // ------------------------------------------------------------------------
    // F3: every record burst inside the ring
    // ------------------------------------------------------------------------
    wire [ADDR_W:0] ring_low = {1'b0, ring_base};
    wire [ADDR_W:0] ring_high = ring_low + ring_bytes;
    wire [ADDR_W:0] burst_low = {1'b0, m_rec_awaddr};
    wire [ADDR_W:0] burst_high = burst_low + {{(ADDR_W - 8) {1'b0}}, {1'b0, m_rec_awlen} + 4'd1,
        5'd0};

    always @(*) begin
        if (init_reg && m_rec_awvalid) begin
            f3_ring_low: assert (burst_low >= ring_low);
            f3_ring_high: assert (burst_high <= ring_high);
        end
    end

    // ------------------------------------------------------------------------
    // Strengthening invariants
    // ------------------------------------------------------------------------
    // Bursts start on a beat and stay inside their 256-byte block, and the
    // mask register holds the ring size from the first cycle after reset.
    reg mask_known_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            mask_known_reg <= 1'b0;
        end else begin
            mask_known_reg <= 1'b1;
        end
    end

    wire [`LV_POS_W-1:0] mask_want = ring_bytes[`LV_POS_W-1:0] - 1'b1;
    wire [ADDR_W-1:0] ring_mask = ring_bytes[ADDR_W-1:0] - 1'b1;
    wire [3:0] beats = {1'b0, m_rec_awlen} + 4'd1;

    always @(*) begin
        if (init_reg) begin
            i_beat: assert (u_dut.out_pos_reg[1:0] == 2'd0);
            if (mask_known_reg) begin
                i_mask: assert (u_dut.size_mask_reg == mask_want);
            end else begin
                i_mask_reset: assert (u_dut.size_mask_reg == {`LV_POS_W{1'b0}});
            end
            if (m_rec_awvalid) begin
                i_aligned: assert (m_rec_awaddr[4:0] == 5'd0);
                i_block: assert ({1'b0, m_rec_awaddr[7:5]} + beats <= 4'd8);
                i_ring: assert ((m_rec_awaddr & ~ring_mask) == ring_base);
            end
        end
    end

    always @(*) begin
        if (init_reg) begin
            c_burst: cover (m_rec_awvalid);
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, ring_ack_pos, ring_full, flush_done, pos, mb_count, err_record,
        err_axi, s_rw_ready, m_rec_awid, m_rec_wvalid, m_rec_wlast, m_rec_wdata, m_rec_wstrb,
        m_rec_bready};
    // verilator lint_on UNUSEDSIGNAL
endmodule
