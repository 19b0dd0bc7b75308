// ============================================================================
// lv_buf_layout.v : picture buffer section offsets from the geometry
// ============================================================================
`include "lv_defs.vh"

module lv_buf_layout (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_valid,
    input  wire [`LV_MBX_W-1:0] width_mbs,
    input  wire [`LV_MBY_W-1:0] height_mbs,
    // Valid LATENCY cycles after in_valid, held until the next in_valid
    output reg                  out_valid,
    output reg  [         15:0] tile_pitch,
    output reg  [         11:0] header_pitch,
    output reg  [         31:0] raw_chroma_offset,
    output reg  [         31:0] comp_luma_offset,
    output reg  [         31:0] comp_chroma_offset,
    output reg  [         31:0] header_luma_offset,
    output reg  [         31:0] header_chroma_offset,
    output reg  [         31:0] motion_offset,
    output reg  [         31:0] total_bytes
);
    localparam LATENCY = 7;

    function [31:0] align4k;
        input [31:0] value;
        begin
            align4k = (value + 32'd4095) & 32'hFFFF_F000;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Stage 1: segment counts and products
    // ------------------------------------------------------------------------
    // Tile rows are ceil(W/4) segments of 256 bytes, header rows ceil(W/32)
    // lines of 128 bytes.
    wire [ 6:0] segments = width_mbs[8:2] + {6'd0, |width_mbs[1:0]};
    wire [ 4:0] lines = width_mbs[8:5] + {3'd0, |width_mbs[4:0]};

    reg  [15:0] luma_units_reg;
    reg  [13:0] header_units_reg;
    reg  [17:0] mbs_reg;
    reg  [ 7:0] valid_reg;

    always @(posedge clk) begin
        if (in_valid) begin
            luma_units_reg   <= segments * height_mbs;
            header_units_reg <= lines * height_mbs;
            mbs_reg          <= width_mbs * height_mbs;
            tile_pitch       <= {1'b0, segments, 8'd0};
            header_pitch     <= {lines, 7'd0};
        end
    end

    // ------------------------------------------------------------------------
    // Stages 2 to 7: one section end per cycle
    // ------------------------------------------------------------------------
    // Luma section 4H rows of pitch P is segments * H * 1,024 bytes.
    wire [31:0] luma_bytes = {6'd0, luma_units_reg, 10'd0};
    wire [31:0] chroma_bytes = {7'd0, luma_units_reg, 9'd0};
    wire [31:0] header_luma_bytes = {9'd0, header_units_reg, 9'd0};
    wire [31:0] header_chroma_bytes = {10'd0, header_units_reg, 8'd0};
    wire [31:0] motion_bytes = {7'd0, mbs_reg, 7'd0};

    always @(posedge clk) begin
        if (valid_reg[0]) begin
            raw_chroma_offset <= align4k(luma_bytes);
        end
        if (valid_reg[1]) begin
            comp_luma_offset <= align4k(raw_chroma_offset + chroma_bytes);
        end
        if (valid_reg[2]) begin
            comp_chroma_offset <= align4k(comp_luma_offset + luma_bytes);
        end
        if (valid_reg[3]) begin
            header_luma_offset <= align4k(comp_chroma_offset + chroma_bytes);
        end
        if (valid_reg[4]) begin
            header_chroma_offset <= align4k(header_luma_offset + header_luma_bytes);
        end
        if (valid_reg[5]) begin
            motion_offset <= align4k(header_chroma_offset + header_chroma_bytes);
        end
        if (valid_reg[6]) begin
            total_bytes <= motion_offset + motion_bytes;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= 8'd0;
            out_valid <= 1'b0;
        end else begin
            valid_reg <= {valid_reg[6:0], in_valid};
            if (in_valid) begin
                out_valid <= 1'b0;
            end else if (valid_reg[LATENCY-1]) begin
                out_valid <= 1'b1;
            end
        end
    end
endmodule
