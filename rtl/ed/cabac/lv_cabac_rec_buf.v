// ============================================================================
// lv_cabac_rec_buf.v : MB record assembly and release buffer
// ============================================================================
`include "lv_defs.vh"

module lv_cabac_rec_buf (
    input  wire        clk,
    input  wire        rst_n,
    // Sequential words, with room kept after a block header
    input  wire        append_valid,
    input  wire [63:0] append_data,
    input  wire [ 5:0] append_reserve,
    // Coefficient entries placed by their slot in the last block
    input  wire        entry_valid,
    input  wire [ 5:0] entry_slot,
    input  wire [31:0] entry_data,
    input  wire        entry_zero_high,
    // Record control
    input  wire        record_end,
    input  wire        record_drop,
    output wire        slot_free,
    output wire        idle,
    // Record words
    output wire        m_rw_valid,
    input  wire        m_rw_ready,
    output wire [63:0] m_rw_data,
    output wire        m_rw_last
);

    localparam SLOT_WORDS = 256;
    localparam PTR_W = 8;
    localparam OUT_DEPTH = 8;

    // ------------------------------------------------------------------------
    // Write side
    // ------------------------------------------------------------------------
    reg              wr_slot_reg;
    reg  [PTR_W-1:0] wr_ptr_reg;
    reg  [PTR_W-1:0] block_base_reg;
    reg  [      1:0] full_reg;
    reg  [  PTR_W:0] length_reg                                                   [0:1];

    wire [PTR_W-1:0] entry_word = block_base_reg + {3'd0, entry_slot[5:1]} + 8'd1;

    reg              lo_wr_en;
    reg              hi_wr_en;
    reg  [PTR_W-1:0] wr_addr;
    reg  [     31:0] lo_wr_data;
    reg  [     31:0] hi_wr_data;
    always @* begin
        lo_wr_en   = 1'b0;
        hi_wr_en   = 1'b0;
        wr_addr    = wr_ptr_reg;
        lo_wr_data = append_data[31:0];
        hi_wr_data = append_data[63:32];
        if (append_valid) begin
            lo_wr_en = 1'b1;
            hi_wr_en = 1'b1;
        end else if (entry_valid) begin
            wr_addr    = entry_word;
            lo_wr_en   = !entry_slot[0];
            hi_wr_en   = entry_slot[0] || entry_zero_high;
            lo_wr_data = entry_data;
            hi_wr_data = entry_slot[0] ? entry_data : 32'h0;
        end
    end

    assign slot_free = !full_reg[wr_slot_reg];

    // ------------------------------------------------------------------------
    // Storage, low and high halves of two record slots
    // ------------------------------------------------------------------------
    reg              rd_en;
    reg  [PTR_W-1:0] rd_ptr_reg;
    reg              rd_slot_reg;
    wire [     31:0] lo_rd_data;
    wire [     31:0] hi_rd_data;

    lv_ram_tp #(
        .WIDTH(32),
        .DEPTH(2 * SLOT_WORDS)
    ) u_lo (
        .clk    (clk),
        .wr_en  (lo_wr_en),
        .wr_addr({wr_slot_reg, wr_addr}),
        .wr_data(lo_wr_data),
        .rd_en  (rd_en),
        .rd_addr({rd_slot_reg, rd_ptr_reg}),
        .rd_data(lo_rd_data)
    );

    lv_ram_tp #(
        .WIDTH(32),
        .DEPTH(2 * SLOT_WORDS)
    ) u_hi (
        .clk    (clk),
        .wr_en  (hi_wr_en),
        .wr_addr({wr_slot_reg, wr_addr}),
        .wr_data(hi_wr_data),
        .rd_en  (rd_en),
        .rd_addr({rd_slot_reg, rd_ptr_reg}),
        .rd_data(hi_rd_data)
    );

    // ------------------------------------------------------------------------
    // Release of whole records, in slot order
    // ------------------------------------------------------------------------
    reg            rd_valid_reg;
    reg            rd_last_reg;
    // The read credit below already keeps the FIFO from filling.
    /* verilator lint_off UNUSEDSIGNAL */
    wire           fifo_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [    3:0] fifo_count;
    wire [PTR_W:0] rd_length = length_reg[rd_slot_reg];
    wire           rd_final = ({1'b0, rd_ptr_reg} + 9'd1 == rd_length);

    // One read may still be on its way to the FIFO, so one place is kept for it.
    always @* begin
        rd_en = full_reg[rd_slot_reg] &&
            (({1'b0, fifo_count} + {4'd0, rd_valid_reg}) < OUT_DEPTH[4:0]);
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_slot_reg    <= 1'b0;
            wr_ptr_reg     <= {PTR_W{1'b0}};
            block_base_reg <= {PTR_W{1'b0}};
            full_reg       <= 2'b00;
            length_reg[0]  <= {(PTR_W + 1) {1'b0}};
            length_reg[1]  <= {(PTR_W + 1) {1'b0}};
            rd_ptr_reg     <= {PTR_W{1'b0}};
            rd_slot_reg    <= 1'b0;
            rd_valid_reg   <= 1'b0;
            rd_last_reg    <= 1'b0;
        end else begin
            if (append_valid) begin
                block_base_reg <= wr_ptr_reg;
                wr_ptr_reg     <= wr_ptr_reg + 8'd1 + {2'd0, append_reserve};
            end
            if (record_drop) begin
                wr_ptr_reg <= {PTR_W{1'b0}};
            end else if (record_end) begin
                full_reg[wr_slot_reg]   <= 1'b1;
                length_reg[wr_slot_reg] <= {1'b0, wr_ptr_reg};
                wr_slot_reg             <= !wr_slot_reg;
                wr_ptr_reg              <= {PTR_W{1'b0}};
            end

            rd_valid_reg <= rd_en;
            rd_last_reg  <= rd_final;
            if (rd_en) begin
                if (rd_final) begin
                    rd_ptr_reg            <= {PTR_W{1'b0}};
                    rd_slot_reg           <= !rd_slot_reg;
                    full_reg[rd_slot_reg] <= 1'b0;
                end else begin
                    rd_ptr_reg <= rd_ptr_reg + 8'd1;
                end
            end
        end
    end

    assign idle = (full_reg == 2'b00) && !rd_valid_reg && (fifo_count == 4'd0);

    // ------------------------------------------------------------------------
    // Output FIFO
    // ------------------------------------------------------------------------
    wire [64:0] fifo_out;

    lv_fifo #(
        .WIDTH(65),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(rd_valid_reg),
        .s_ready(fifo_ready),
        .s_data ({rd_last_reg, hi_rd_data, lo_rd_data}),
        .m_valid(m_rw_valid),
        .m_ready(m_rw_ready),
        .m_data (fifo_out),
        .count  (fifo_count)
    );

    assign m_rw_data = fifo_out[63:0];
    assign m_rw_last = fifo_out[64];

endmodule
