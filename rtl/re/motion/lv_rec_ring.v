// ============================================================================
// lv_rec_ring.v : record ring prefetch into a beat buffer
// ============================================================================
`include "lv_defs.vh"

module lv_rec_ring (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                 start,
    input wire [`LV_POS_W-1:0] start_pos,
    input wire                 stop,

    // Ring
    input  wire [`LV_ADDR_W-1:0] ring_base,
    input  wire [           4:0] ring_size_log2,
    input  wire [ `LV_POS_W-1:0] ring_ack_pos,
    input  wire                  ring_final,
    output reg                   ring_final_reg,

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
    // Reads use one ID and return in order.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LV_MEM_LID_W-1:0] m_rec_rid,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beats in ring order
    output wire                  m_beat_valid,
    input  wire                  m_beat_ready,
    output wire [`LV_MEM_DW-1:0] m_beat_data,

    output wire axi_idle,
    output reg  axi_error,
    output wire starved
);
    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam BUFFER_BEATS = 64;
    localparam PTR_W = 7;

    // ------------------------------------------------------------------------
    // Ring inputs
    // ------------------------------------------------------------------------
    // The acknowledged position and the final flag are registered together,
    // so a final flag never meets an older position. A late position only
    // holds the prefetch back. The selected ring has moved to the new
    // picture's in its start cycle, so the registers hold it a cycle later,
    // before the first burst is formed.
    reg [`LV_ADDR_W-1:0] ring_base_reg;
    reg [ `LV_POS_W-1:0] ring_mask_reg;
    reg [ `LV_POS_W-1:0] ack_pos_reg;

    always @(posedge clk) begin
        ring_base_reg <= ring_base;
        ring_mask_reg <= ~({`LV_POS_W{1'b1}} << ring_size_log2);
        ack_pos_reg   <= ring_ack_pos;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            ring_final_reg <= 1'b0;
        end else begin
            ring_final_reg <= ring_final;
        end
    end

    // ------------------------------------------------------------------------
    // Issue position and credits
    // ------------------------------------------------------------------------
    reg active_reg;
    reg [`LV_POS_W-1:0] fetch_pos_reg;
    reg [PTR_W-1:0] reserve_ptr_reg;
    reg [PTR_W-1:0] write_ptr_reg;
    reg [PTR_W-1:0] read_ptr_reg;
    reg [6:0] bursts_reg;
    // Only whole beats of the gap count.
    /* verilator lint_off UNUSEDSIGNAL */

    wire [`LV_POS_W-1:0] ack_gap = ack_pos_reg - fetch_pos_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [PTR_W-1:0] used = reserve_ptr_reg - read_ptr_reg;
    wire [PTR_W-1:0] credits = BUFFER_BEATS[PTR_W-1:0] - used;
    wire [3:0] block_beats = 4'd8 - {1'b0, fetch_pos_reg[7:5]};

    // Whole beats below the acknowledged position only; the gap is taken as
    // empty when the ack position is behind the fetch position.
    wire [3:0] ack_beats = ack_gap[31] ? 4'd0 : ((ack_gap[30:5] > 26'd8) ? 4'd8 : ack_gap[8:5]);
    wire [3:0] credit_beats = (credits > 7'd8) ? 4'd8 : credits[3:0];

    reg [3:0] burst_beats_next;
    always @(*) begin
        burst_beats_next = block_beats;
        if (ack_beats < burst_beats_next) burst_beats_next = ack_beats;
        if (credit_beats < burst_beats_next) burst_beats_next = credit_beats;
    end

    // The burst length is registered a cycle ahead of its use. A burst waits
    // at least a cycle for its address handshake, so the next length is
    // formed from the moved fetch position. The cycle after a start or a
    // burst forms nothing, because its length was formed from the old one.
    reg  [3:0] burst_beats_reg;
    reg        burst_fresh_reg;
    wire [3:0] burst_beats = burst_beats_reg;

    always @(posedge clk) begin
        burst_beats_reg <= burst_beats_next;
    end

    // A burst is formed into registers and held until accepted, so the credit
    // and ack inputs may move while it waits.
    reg                   ar_valid_reg;
    reg  [`LV_ADDR_W-1:0] ar_addr_reg;
    reg  [           2:0] ar_len_reg;
    wire                  form = active_reg && burst_fresh_reg && !ar_valid_reg
        && (burst_beats != 4'd0);
    wire                  issue = ar_valid_reg && m_rec_arready;

    always @(posedge clk) begin
        if (!rst_n) begin
            burst_fresh_reg <= 1'b0;
        end else begin
            burst_fresh_reg <= !start && !form;
        end
    end

    assign m_rec_arvalid = ar_valid_reg;
    assign m_rec_araddr  = ar_addr_reg;
    assign m_rec_arlen   = ar_len_reg;
    assign m_rec_arid    = {`LV_MEM_LID_W{1'b0}};

    always @(posedge clk) begin
        if (form) begin
            ar_addr_reg <= ring_base_reg + {8'd0, fetch_pos_reg & ring_mask_reg};
            ar_len_reg  <= burst_beats[2:0] - 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg      <= 1'b0;
            ar_valid_reg    <= 1'b0;
            fetch_pos_reg   <= {`LV_POS_W{1'b0}};
            reserve_ptr_reg <= {PTR_W{1'b0}};
            bursts_reg      <= 7'd0;
        end else begin
            if (start) begin
                active_reg      <= 1'b1;
                fetch_pos_reg   <= start_pos;
                reserve_ptr_reg <= {PTR_W{1'b0}};
            end else begin
                if (stop) begin
                    active_reg <= 1'b0;
                end
                if (form) begin
                    fetch_pos_reg   <= fetch_pos_reg + {23'd0, burst_beats, 5'd0};
                    reserve_ptr_reg <= reserve_ptr_reg + {3'd0, burst_beats};
                end
            end
            if (form) begin
                ar_valid_reg <= 1'b1;
            end else if (issue) begin
                ar_valid_reg <= 1'b0;
            end
            bursts_reg <= bursts_reg + {6'd0, issue} - {6'd0, m_rec_rvalid && m_rec_rlast};
        end
    end

    assign axi_idle = (bursts_reg == 7'd0) && !ar_valid_reg;

    // ------------------------------------------------------------------------
    // Beat buffer
    // ------------------------------------------------------------------------
    wire                  beat_write = m_rec_rvalid;
    wire                  beat_error = m_rec_rresp != `LV_RESP_OKAY;
    wire [`LV_MEM_DW-1:0] beat_data = beat_error ? {`LV_MEM_DW{1'b0}} : m_rec_rdata;

    reg                   out_valid_reg;
    wire                  buffered = (write_ptr_reg != read_ptr_reg);
    wire                  slice_ready;
    wire                  read_en = buffered && (!out_valid_reg || slice_ready);
    wire [`LV_MEM_DW-1:0] out_data;

    assign m_rec_rready = 1'b1;
    assign starved = active_reg && ack_beats == 4'd0 && !buffered && !out_valid_reg && axi_idle
        && !m_beat_valid;

    // The record walk settles its beat take late in the cycle, so the beats
    // leave through a register slice.
    lv_reg_slice #(
        .WIDTH(`LV_MEM_DW)
    ) u_beat_slice (
        .clk    (clk),
        .rst_n  (rst_n && !start),
        .s_valid(out_valid_reg),
        .s_ready(slice_ready),
        .s_data (out_data),
        .m_valid(m_beat_valid),
        .m_ready(m_beat_ready),
        .m_data (m_beat_data)
    );

    lv_ram_tp #(
        .WIDTH(`LV_MEM_DW),
        .DEPTH(BUFFER_BEATS)
    ) u_buffer (
        .clk    (clk),
        .wr_en  (beat_write),
        .wr_addr(write_ptr_reg[PTR_W-2:0]),
        .wr_data(beat_data),
        .rd_en  (read_en),
        .rd_addr(read_ptr_reg[PTR_W-2:0]),
        .rd_data(out_data)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            write_ptr_reg <= {PTR_W{1'b0}};
            read_ptr_reg  <= {PTR_W{1'b0}};
            out_valid_reg <= 1'b0;
            axi_error     <= 1'b0;
        end else begin
            if (start) begin
                write_ptr_reg <= {PTR_W{1'b0}};
                read_ptr_reg  <= {PTR_W{1'b0}};
                out_valid_reg <= 1'b0;
                axi_error     <= 1'b0;
            end else begin
                if (beat_write) begin
                    write_ptr_reg <= write_ptr_reg + 1'b1;
                    if (beat_error) begin
                        axi_error <= 1'b1;
                    end
                end
                if (read_en) begin
                    read_ptr_reg  <= read_ptr_reg + 1'b1;
                    out_valid_reg <= 1'b1;
                end else if (slice_ready) begin
                    out_valid_reg <= 1'b0;
                end
            end
        end
    end


endmodule
