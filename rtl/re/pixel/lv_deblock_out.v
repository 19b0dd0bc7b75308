// ============================================================================
// lv_deblock_out.v : tile output of finished MBs and of the bottom row
// ============================================================================
`include "lv_defs.vh"

module lv_deblock_out #(
    parameter LINE_ADDR_W = 9
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [  `LV_MBX_W-1:0] pic_width_mbs,
    input  wire [  `LV_MBY_W-1:0] pic_height_mbs,
    // Jobs
    input  wire                   job_start,
    input  wire [            1:0] job_slot,
    input  wire [  `LV_MBX_W-1:0] job_x,
    input  wire [  `LV_MBY_W-1:0] job_y,
    input  wire                   bottom_start,
    output wire                   busy,
    output wire [            1:0] busy_slot,
    output wire [  `LV_MBX_W-1:0] busy_x,
    // Block store
    output wire                   store_rd_en,
    output wire [            1:0] store_slot,
    output reg  [            3:0] store_addr,
    input  wire [          255:0] store_rd_data,
    // Line buffer
    output wire                   line_wr_en,
    output wire [LINE_ADDR_W-1:0] line_wr_addr,
    output wire [         1023:0] line_wr_data,
    output wire                   line_rd_en,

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

    localparam P_READ0 = 4'd0;
    localparam P_READ1 = 4'd1;
    localparam P_WAIT = 4'd2;
    localparam P_EMIT0 = 4'd3;
    localparam P_EMIT1 = 4'd4;
    localparam P_LINE = 4'd5;
    localparam P_LB_ADDR = 4'd6;
    localparam P_LB_READ = 4'd7;
    localparam P_LB_WAIT = 4'd8;

    // Block rows of a job: luma rows -1 to 2 and chroma rows -1 and 0 go out
    // as tiles, luma row 3 and chroma row 1 go to the line buffer.
    localparam U_CHROMA = 3'd4;
    localparam U_LINE_LUMA = 3'd6;
    localparam U_LINE_CHROMA = 3'd7;

    reg                  busy_reg;
    reg                  bottom_reg;
    reg  [          3:0] phase_reg;
    reg  [          2:0] unit_reg;
    reg  [          1:0] slot_reg;
    reg  [`LV_MBX_W-1:0] x_reg;
    reg  [`LV_MBY_W-1:0] y_reg;

    // Blocks of a finished row: luma 0-3, Cb 0-1 and Cr 0-1, 128 bits each
    reg  [       1023:0] line_reg;

    wire [`LV_MBX_W-1:0] last_x = pic_width_mbs - 1'b1;

    assign busy      = busy_reg;
    assign busy_slot = slot_reg;
    assign busy_x    = x_reg;

    // ------------------------------------------------------------------------
    // Block reads
    // ------------------------------------------------------------------------
    wire unit_chroma = unit_reg[2] && (unit_reg != U_LINE_LUMA);
    wire [2:0] unit_row = (unit_reg == U_LINE_LUMA) ? 3'd4 :
        (unit_reg == U_LINE_CHROMA) ? 3'd2 : (unit_chroma ? {2'b00, unit_reg[0]} : unit_reg);

    assign store_rd_en = busy_reg && !bottom_reg &&
        ((phase_reg == P_READ0) || (phase_reg == P_READ1));
    assign store_slot = slot_reg;

    always @(*) begin
        if (unit_chroma) begin
            store_addr = (phase_reg == P_READ0) ? 4'd10 + {1'b0, unit_row} :
                4'd13 + {1'b0, unit_row};
        end else begin
            store_addr = {unit_row, phase_reg == P_READ1};
        end
    end

    // The read of each cycle is captured in the next. Parity 0 holds the
    // block whose column parity equals the row parity.
    wire capture = busy_reg && !bottom_reg && ((phase_reg == P_READ1) || (phase_reg == P_WAIT));
    wire capture_pair = (phase_reg == P_WAIT);

    always @(posedge clk) begin
        if (capture) begin
            if (unit_chroma) begin
                line_reg[512+256*capture_pair+128*unit_row[0]+:128]  <= store_rd_data[127:0];
                line_reg[512+256*capture_pair+128*!unit_row[0]+:128] <= store_rd_data[255:128];
            end else begin
                line_reg[256*capture_pair+128*unit_row[0]+:128]  <= store_rd_data[127:0];
                line_reg[256*capture_pair+128*!unit_row[0]+:128] <= store_rd_data[255:128];
            end
        end else if (busy_reg && bottom_reg && (phase_reg == P_LB_WAIT)) begin
            line_reg <= line_rd_data;
        end
    end

    // ------------------------------------------------------------------------
    // Line buffer
    // ------------------------------------------------------------------------
    assign line_wr_en   = busy_reg && (phase_reg == P_LINE);
    assign line_wr_addr = x_reg[LINE_ADDR_W-1:0];
    assign line_wr_data = line_reg;
    assign line_rd_en   = busy_reg && bottom_reg && (phase_reg == P_LB_READ);


    // ------------------------------------------------------------------------
    // Tile beats
    // ------------------------------------------------------------------------
    wire emit_half = (phase_reg == P_EMIT1);
    wire emit_chroma = unit_reg[2];
    wire emit_skip = !bottom_reg && (y_reg == {`LV_MBY_W{1'b0}}) && (unit_row == 3'd0);
    wire emitting = busy_reg && ((phase_reg == P_EMIT0) || (phase_reg == P_EMIT1));

    // Byte b of tile row r is sample row 2h+r of its block
    always @(*) begin
        for (k = 0; k < 32; k = k + 1) begin
            if (emit_chroma) begin
                m_tile_data[8*k+:8] = line_reg[{
                    1'b1, k[0], k[3], emit_half, k[4], k[2:1], 3'd0
                }+:8];
            end else begin
                m_tile_data[8*k+:8] = line_reg[{1'b0, k[3:2], emit_half, k[4], k[1:0], 3'd0}+:8];
            end
        end
    end

    wire [`LV_TROW_W-1:0] row_luma = bottom_reg ? {pic_height_mbs, 2'b00} - 1'b1 :
        {y_reg, 2'b00} + {9'd0, unit_reg[1:0]} - 1'b1;
    wire [`LV_TROW_W-1:0] row_chroma = bottom_reg ? {1'b0, pic_height_mbs, 1'b0} - 1'b1 :
        {1'b0, y_reg, 1'b0} + {10'd0, unit_reg[0]} - 1'b1;

    assign m_tile_valid = emitting && !emit_skip;
    assign m_tile_plane = emit_chroma;
    assign m_tile_x     = x_reg;
    assign m_tile_row   = emit_chroma ? row_chroma : row_luma;
    assign m_tile_half  = emit_half;
    assign m_tile_last  = bottom_reg && (x_reg == last_x) && emit_chroma && emit_half;

    wire emit_done = emitting && (emit_skip || m_tile_ready);

    // ------------------------------------------------------------------------
    // Job sequencing
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg   <= 1'b0;
            bottom_reg <= 1'b0;
            phase_reg  <= P_READ0;
            unit_reg   <= 3'd0;
        end else if (!busy_reg) begin
            if (job_start) begin
                busy_reg  <= 1'b1;
                phase_reg <= P_READ0;
                unit_reg  <= 3'd0;
                slot_reg  <= job_slot;
                x_reg     <= job_x;
                y_reg     <= job_y;
            end else if (bottom_start) begin
                busy_reg   <= 1'b1;
                bottom_reg <= 1'b1;
                phase_reg  <= P_LB_ADDR;
                unit_reg   <= 3'd0;
                x_reg      <= {`LV_MBX_W{1'b0}};
            end
        end else begin
            case (phase_reg)
                P_READ0:   phase_reg <= P_READ1;
                P_READ1:   phase_reg <= P_WAIT;
                P_WAIT: begin
                    if (unit_reg == U_LINE_CHROMA) begin
                        phase_reg <= P_LINE;
                    end else if (unit_reg == U_LINE_LUMA) begin
                        phase_reg <= P_READ0;
                        unit_reg  <= U_LINE_CHROMA;
                    end else begin
                        phase_reg <= P_EMIT0;
                    end
                end
                P_EMIT0: begin
                    if (emit_done) begin
                        phase_reg <= P_EMIT1;
                    end
                end
                P_EMIT1: begin
                    if (emit_done) begin
                        if (bottom_reg) begin
                            if (unit_reg == 3'd0) begin
                                phase_reg <= P_EMIT0;
                                unit_reg  <= U_CHROMA;
                            end else if (x_reg == last_x) begin
                                busy_reg   <= 1'b0;
                                bottom_reg <= 1'b0;
                            end else begin
                                phase_reg <= P_LB_ADDR;
                                unit_reg  <= 3'd0;
                                x_reg     <= x_reg + 1'b1;
                            end
                        end else begin
                            phase_reg <= P_READ0;
                            unit_reg  <= unit_reg + 3'd1;
                        end
                    end
                end
                P_LINE:    busy_reg <= 1'b0;
                P_LB_ADDR: phase_reg <= P_LB_READ;
                P_LB_READ: phase_reg <= P_LB_WAIT;
                default:   phase_reg <= P_EMIT0;
            endcase
        end
    end

endmodule
