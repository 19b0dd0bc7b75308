// ============================================================================
// lv_deblock_out.v : tile output of finished MBs and of the bottom row
// ============================================================================
`include "lv_defs.vh"

module lv_deblock_out #(
    parameter LINE_ADDR_W = 9
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      `LV_MBX_W-1:0] pic_width_mbs,
    input  wire [      `LV_MBY_W-1:0] pic_height_mbs,
    // Jobs
    input  wire                       job_start,
    input  wire [                1:0] job_slot,
    input  wire [      `LV_MBX_W-1:0] job_x,
    input  wire [      `LV_MBY_W-1:0] job_y,
    input  wire                       bottom_start,
    output wire                       busy,
    output wire [                1:0] busy_slot,
    output wire [      `LV_MBX_W-1:0] busy_x,
    // Block store
    output wire                       store_rd_en,
    output wire [                1:0] store_slot,
    output reg  [                3:0] store_addr,
    input  wire [              255:0] store_rd_data,
    // Line buffer
    output wire                       line_wr_en,
    output wire [    LINE_ADDR_W-1:0] line_wr_addr,
    output wire [             1023:0] line_wr_data,
    output wire                       line_rd_en,
    input  wire [             1023:0] line_rd_data,
    // Tiles
    output wire                       m_tile_valid,
    input  wire                       m_tile_ready,
    output reg  [`LV_TILE_BEAT_W-1:0] m_tile_data,
    output wire                       m_tile_plane,
    output wire [      `LV_MBX_W-1:0] m_tile_x,
    output wire [     `LV_TROW_W-1:0] m_tile_row,
    output wire                       m_tile_half,
    output wire                       m_tile_last
);
    integer k;

    // Block rows of a job, in order: luma rows -1 to 2 and chroma rows -1
    // and 0 go out as tiles, luma row 3 and chroma row 1 to the line buffer.
    // Unit u fills buffer u mod 2, so the luma row 3 lands in the luma half
    // of the line word and the chroma row 1 in its chroma half.
    localparam U_LINE_LUMA = 4'd6;
    localparam U_LINE_CHROMA = 4'd7;
    localparam U_TILES = 3'd6;
    localparam U_END = 4'd8;

    // Bottom job phases
    localparam B_ADDR = 2'd0;
    localparam B_READ = 2'd1;
    localparam B_WAIT = 2'd2;
    localparam B_EMIT = 2'd3;

    reg                  busy_reg;
    reg                  bottom_reg;
    reg  [          1:0] slot_reg;
    reg  [`LV_MBX_W-1:0] x_reg;
    reg  [`LV_MBY_W-1:0] y_reg;

    // Two buffers of four blocks, which together form a line word: luma
    // blocks 0-3, then Cb 0-1 and Cr 0-1, 128 bits each
    reg  [       1023:0] line_reg;
    reg  [          1:0] claimed_reg;
    reg  [          1:0] filled_reg;
    // The line word has its own register, so the line units are read while
    // the last tiles leave and the next job finds both tile buffers free.
    reg  [       1023:0] line_word_reg;
    reg  [          1:0] line_filled_reg;

    reg  [          2:0] em_unit_reg;
    reg                  em_half_reg;
    reg                  bottom_chroma_reg;
    reg  [          1:0] phase_reg;

    wire [`LV_MBX_W-1:0] last_x = pic_width_mbs - 1'b1;

    assign busy_slot = slot_reg;
    assign busy_x    = x_reg;

    // ------------------------------------------------------------------------
    // Reader: two words of each unit, into the buffer of the unit
    // ------------------------------------------------------------------------
    reg [3:0] rd_unit_reg;
    reg rd_pair_reg;
    reg cap_valid_reg;
    reg [2:0] cap_unit_reg;
    reg cap_pair_reg;

    wire rd_buffer = rd_unit_reg[0];
    wire rd_line = (rd_unit_reg == U_LINE_LUMA) || (rd_unit_reg == U_LINE_CHROMA);
    wire      rd_issue = busy_reg && !bottom_reg && (rd_unit_reg != U_END) &&
        (rd_line || rd_pair_reg || !claimed_reg[rd_buffer]);
    wire rd_chroma = rd_unit_reg[2] && (rd_unit_reg != U_LINE_LUMA);
    wire [2:0] rd_row = (rd_unit_reg == U_LINE_LUMA) ? 3'd4 :
        (rd_unit_reg == U_LINE_CHROMA) ? 3'd2 : (rd_chroma ? {2'b00, rd_unit_reg[0]} :
        rd_unit_reg[2:0]);

    assign store_rd_en = rd_issue;
    assign store_slot  = slot_reg;

    always @(*) begin
        if (rd_chroma) begin
            store_addr = rd_pair_reg ? 4'd13 + {1'b0, rd_row} : 4'd10 + {1'b0, rd_row};
        end else begin
            store_addr = {rd_row, rd_pair_reg};
        end
    end

    // The read of each cycle is captured in the next. Parity 0 holds the
    // block whose column parity equals the row parity.
    // Units 1, 3 and 5 read odd rows of the slot
    wire       cap_odd = cap_unit_reg[0] && (cap_unit_reg != U_LINE_CHROMA[2:0]);
    wire       cap_line = (cap_unit_reg[2:1] == 2'b11);
    wire [9:0] cap_base = {cap_unit_reg[0], 9'd0} + {1'b0, cap_pair_reg, 8'd0};

    always @(posedge clk) begin
        if (cap_valid_reg) begin
            if (cap_line) begin
                line_word_reg[cap_base+{2'b00, cap_odd, 7'd0}+:128]  <= store_rd_data[127:0];
                line_word_reg[cap_base+{2'b00, !cap_odd, 7'd0}+:128] <= store_rd_data[255:128];
            end else begin
                line_reg[cap_base+{2'b00, cap_odd, 7'd0}+:128]  <= store_rd_data[127:0];
                line_reg[cap_base+{2'b00, !cap_odd, 7'd0}+:128] <= store_rd_data[255:128];
            end
        end else if (busy_reg && bottom_reg && (phase_reg == B_WAIT)) begin
            line_reg <= line_rd_data;
        end
    end

    // ------------------------------------------------------------------------
    // Emitter: two beats of each tile unit, from its buffer
    // ------------------------------------------------------------------------
    wire em_chroma = bottom_reg ? bottom_chroma_reg : em_unit_reg[2];
    wire em_buffer = bottom_reg ? bottom_chroma_reg : em_unit_reg[0];
    wire em_skip = !bottom_reg && (y_reg == {`LV_MBY_W{1'b0}}) && (em_unit_reg[1:0] == 2'd0);
    wire       emitting = busy_reg && (bottom_reg ? (phase_reg == B_EMIT) :
        ((em_unit_reg != U_TILES) && filled_reg[em_buffer]));
    wire [511:0] em_data = em_buffer ? line_reg[1023:512] : line_reg[511:0];

    // Byte b of tile row r is sample row 2h+r of its block
    always @(*) begin
        for (k = 0; k < 32; k = k + 1) begin
            if (em_chroma) begin
                m_tile_data[8*k+:8] = em_data[{k[0], k[3], em_half_reg, k[4], k[2:1], 3'd0}+:8];
            end else begin
                m_tile_data[8*k+:8] = em_data[{k[3:2], em_half_reg, k[4], k[1:0], 3'd0}+:8];
            end
        end
    end

    wire [`LV_TROW_W-1:0] row_luma = bottom_reg ? {pic_height_mbs, 2'b00} - 1'b1 :
        {y_reg, 2'b00} + {9'd0, em_unit_reg[1:0]} - 1'b1;
    wire [`LV_TROW_W-1:0] row_chroma = bottom_reg ? {1'b0, pic_height_mbs, 1'b0} - 1'b1 :
        {1'b0, y_reg, 1'b0} + {10'd0, em_unit_reg[0]} - 1'b1;

    assign m_tile_valid = emitting && !em_skip;
    assign m_tile_plane = em_chroma;
    assign m_tile_x     = x_reg;
    assign m_tile_row   = em_chroma ? row_chroma : row_luma;
    assign m_tile_half  = em_half_reg;
    assign m_tile_last  = bottom_reg && (x_reg == last_x) && em_chroma && em_half_reg;

    wire em_done = emitting && (em_skip || m_tile_ready);
    wire em_unit_done = em_done && em_half_reg;

    // ------------------------------------------------------------------------
    // Line buffer
    // ------------------------------------------------------------------------
    // The line word is written once both line units are in and every tile
    // has left.
    wire line_go = busy_reg && !bottom_reg && (em_unit_reg == U_TILES) &&
        (line_filled_reg == 2'b11);
    assign busy = busy_reg && !line_go;

    assign line_wr_en = line_go;
    assign line_wr_addr = x_reg[LINE_ADDR_W-1:0];
    assign line_wr_data = line_word_reg;
    assign line_rd_en = busy_reg && bottom_reg && (phase_reg == B_READ);

    // ------------------------------------------------------------------------
    // Job sequencing
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg        <= 1'b0;
            bottom_reg      <= 1'b0;
            rd_unit_reg     <= 4'd0;
            rd_pair_reg     <= 1'b0;
            cap_valid_reg   <= 1'b0;
            claimed_reg     <= 2'b00;
            filled_reg      <= 2'b00;
            line_filled_reg <= 2'b00;
            em_unit_reg     <= 3'd0;
            em_half_reg     <= 1'b0;
            phase_reg       <= B_ADDR;
        end else begin
            cap_valid_reg <= rd_issue;
            // A job may start in the cycle the line word of the last one is
            // written, so no cycle passes without a job.
            if (!busy_reg || line_go) begin
                busy_reg          <= 1'b0;
                rd_unit_reg       <= 4'd0;
                rd_pair_reg       <= 1'b0;
                claimed_reg       <= 2'b00;
                filled_reg        <= 2'b00;
                line_filled_reg   <= 2'b00;
                em_unit_reg       <= 3'd0;
                em_half_reg       <= 1'b0;
                bottom_chroma_reg <= 1'b0;
                phase_reg         <= B_ADDR;
                if (job_start) begin
                    busy_reg <= 1'b1;
                    slot_reg <= job_slot;
                    x_reg    <= job_x;
                    y_reg    <= job_y;
                end else if (bottom_start) begin
                    busy_reg   <= 1'b1;
                    bottom_reg <= 1'b1;
                    x_reg      <= {`LV_MBX_W{1'b0}};
                end
            end else if (bottom_reg) begin
                case (phase_reg)
                    B_ADDR: phase_reg <= B_READ;
                    B_READ: phase_reg <= B_WAIT;
                    B_WAIT: phase_reg <= B_EMIT;
                    default: begin
                        if (em_done) begin
                            em_half_reg <= !em_half_reg;
                            if (em_half_reg) begin
                                bottom_chroma_reg <= !bottom_chroma_reg;
                                if (bottom_chroma_reg) begin
                                    phase_reg <= B_ADDR;
                                    x_reg     <= x_reg + 1'b1;
                                    if (x_reg == last_x) begin
                                        busy_reg   <= 1'b0;
                                        bottom_reg <= 1'b0;
                                    end
                                end
                            end
                        end
                    end
                endcase
            end else begin
                // Reader
                if (rd_issue) begin
                    rd_pair_reg <= !rd_pair_reg;
                    if (rd_pair_reg) begin
                        rd_unit_reg <= rd_unit_reg + 4'd1;
                    end else if (!rd_line) begin
                        claimed_reg[rd_buffer] <= 1'b1;
                    end
                end
                if (cap_valid_reg && cap_pair_reg && cap_line) begin
                    line_filled_reg[cap_unit_reg[0]] <= 1'b1;
                end else if (cap_valid_reg && cap_pair_reg) begin
                    filled_reg[cap_unit_reg[0]] <= 1'b1;
                end

                // Emitter
                if (em_done) begin
                    em_half_reg <= !em_half_reg;
                end
                if (em_unit_done) begin
                    em_unit_reg            <= em_unit_reg + 3'd1;
                    claimed_reg[em_buffer] <= 1'b0;
                    filled_reg[em_buffer]  <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        cap_unit_reg <= rd_unit_reg[2:0];
        cap_pair_reg <= rd_pair_reg;
    end

endmodule
