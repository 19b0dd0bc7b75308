// ============================================================================
// lv_intra.v : intra prediction and reconstruction
// ============================================================================
`include "lv_defs.vh"

module lv_intra #(
    parameter MAX_WIDTH_MBS = `LV_MAX_WIDTH_MBS,
    parameter LINE_ADDR_W   = (MAX_WIDTH_MBS <= 2) ? 1 : $clog2(MAX_WIDTH_MBS)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      `LV_MBX_W-1:0] pic_width_mbs,
    // MB information
    input  wire                       s_mbi_valid,
    output wire                       s_mbi_ready,
    input  wire [      `LV_MBI_W-1:0] s_mbi_data,
    // Residual blocks
    input  wire                       s_res_valid,
    output wire                       s_res_ready,
    input  wire [   16*`LV_RES_W-1:0] s_res_data,
    input  wire [ `LV_PRED_BLK_W-1:0] s_res_blk,
    input  wire                       s_res_zero,
    input  wire                       s_res_pcm,
    input  wire                       s_res_mb_last,
    // Inter prediction
    input  wire                       s_pred_valid,
    output wire                       s_pred_ready,
    input  wire [`LV_PRED_BEAT_W-1:0] s_pred_data,
    input  wire [ `LV_PRED_BLK_W-1:0] s_pred_blk,
    input  wire                       s_pred_mb_last,
    // Reconstructed blocks
    output wire                       m_rec_valid,
    input  wire                       m_rec_ready,
    output wire [`LV_PRED_BEAT_W-1:0] m_rec_data,
    output wire [ `LV_PRED_BLK_W-1:0] m_rec_blk,
    output wire                       m_rec_mb_last,
    output wire [      `LV_MBI_W-1:0] m_rec_mbi
);
    genvar g;
    integer k;

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam M_IDLE = 4'd0;
    localparam M_READ0 = 4'd1;
    localparam M_READ1 = 4'd2;
    localparam M_READ2 = 4'd3;
    localparam M_PREP0 = 4'd4;
    localparam M_PREP1 = 4'd5;
    localparam M_PREP2 = 4'd6;
    localparam M_PRED = 4'd7;
    localparam M_RECON = 4'd8;
    localparam M_WRITE = 4'd9;
    localparam M_FILT8 = 4'd10;
    localparam M_PRED8 = 4'd11;

    localparam INFO_W = 34;

    // ------------------------------------------------------------------------
    // Current MB
    // ------------------------------------------------------------------------
    reg [3:0] state_reg;
    reg [4:0] blk_reg;
    reg [`LV_MBX_W-1:0] mb_x_reg;
    reg [`LV_MBY_W-1:0] mb_y_reg;
    reg [`LV_KIND_W-1:0] kind_reg;
    reg t8x8_reg;
    reg cip_reg;
    reg [15:0] slice_reg;
    reg [1:0] i16_mode_reg;
    reg [1:0] chroma_mode_reg;
    reg [63:0] modes_syntax_reg;

    wire             is_inter = (kind_reg != `LV_KIND_I_NXN) && (kind_reg != `LV_KIND_I_16X16) &&
        (kind_reg != `LV_KIND_I_PCM);
    wire is_nxn = (kind_reg == `LV_KIND_I_NXN);
    wire is_pcm = (kind_reg == `LV_KIND_I_PCM);

    wire mbi_fifo_ready;

    // ------------------------------------------------------------------------
    // Line buffers: bottom luma row, bottom Cb and Cr rows, MB information
    // ------------------------------------------------------------------------
    reg lb_rd_en;
    reg [LINE_ADDR_W-1:0] lb_rd_addr;
    reg lb_wr_en;
    reg [LINE_ADDR_W-1:0] lb_wr_addr;
    wire [127:0] luma_lb_rd;
    wire [127:0] chroma_lb_rd;
    wire [INFO_W-1:0] info_lb_rd;
    reg [127:0] luma_lb_wr;
    reg [127:0] chroma_lb_wr;
    reg [INFO_W-1:0] info_lb_wr;

    lv_ram_tp #(
        .WIDTH(128),
        .DEPTH(MAX_WIDTH_MBS)
    ) u_luma_line (
        .clk    (clk),
        .wr_en  (lb_wr_en),
        .wr_addr(lb_wr_addr),
        .wr_data(luma_lb_wr),
        .rd_en  (lb_rd_en),
        .rd_addr(lb_rd_addr),
        .rd_data(luma_lb_rd)
    );

    lv_ram_tp #(
        .WIDTH(128),
        .DEPTH(MAX_WIDTH_MBS)
    ) u_chroma_line (
        .clk    (clk),
        .wr_en  (lb_wr_en),
        .wr_addr(lb_wr_addr),
        .wr_data(chroma_lb_wr),
        .rd_en  (lb_rd_en),
        .rd_addr(lb_rd_addr),
        .rd_data(chroma_lb_rd)
    );

    lv_ram_tp #(
        .WIDTH(INFO_W),
        .DEPTH(MAX_WIDTH_MBS)
    ) u_info_line (
        .clk    (clk),
        .wr_en  (lb_wr_en),
        .wr_addr(lb_wr_addr),
        .wr_data(info_lb_wr),
        .rd_en  (lb_rd_en),
        .rd_addr(lb_rd_addr),
        .rd_data(info_lb_rd)
    );

    always @(*) begin
        lb_rd_en = (state_reg == M_READ0) || (state_reg == M_READ1);
        lb_rd_addr = mb_x_reg[LINE_ADDR_W-1:0] + {{(LINE_ADDR_W - 1) {1'b0}}, state_reg == M_READ1};
    end

    // ------------------------------------------------------------------------
    // Neighbor samples and information
    // ------------------------------------------------------------------------
    reg        [       7:0] top_luma_reg                                          [ 0:15];
    reg        [       7:0] tr_luma_reg                                           [  0:7];
    reg        [       7:0] top_chroma_reg                                        [ 0:15];
    reg        [       7:0] tl_luma_reg;
    reg        [       7:0] tl_cb_reg;
    reg        [       7:0] tl_cr_reg;
    reg        [INFO_W-1:0] top_info_reg;
    reg        [      15:0] tr_slice_reg;
    reg                     tr_inter_reg;
    reg        [      15:0] tl_slice_reg;
    reg                     tl_inter_reg;
    reg        [       7:0] left_luma_reg                                         [ 0:15];
    reg        [       7:0] left_chroma_reg                                       [ 0:15];
    reg        [INFO_W-1:0] left_info_reg;
    reg        [INFO_W-1:0] info_lb_wr_right;

    // Info word: {modes of the bottom or right blocks, inter, NxN, slice}
    wire       [      15:0] top_slice = top_info_reg[15:0];
    wire                    top_nxn = top_info_reg[16];
    wire                    top_inter = top_info_reg[17];
    wire       [      15:0] top_modes = top_info_reg[33:18];
    wire       [      15:0] left_slice = left_info_reg[15:0];
    wire                    left_nxn = left_info_reg[16];
    wire                    left_inter = left_info_reg[17];
    wire       [      15:0] left_modes = left_info_reg[33:18];

    // Availability by slice, then for sample use under constrained intra
    reg                     avail_left_reg;
    reg                     avail_top_reg;
    reg                     avail_tr_reg;
    reg                     avail_tl_reg;
    wire                    use_left = avail_left_reg && !(cip_reg && left_inter);
    wire                    use_top = avail_top_reg && !(cip_reg && top_inter);
    wire                    use_tr = avail_tr_reg && !(cip_reg && tr_inter_reg);
    wire                    use_tl = avail_tl_reg && !(cip_reg && tl_inter_reg);

    // ------------------------------------------------------------------------
    // Reconstructed MB
    // ------------------------------------------------------------------------
    reg        [       7:0] rec_luma_reg                                          [0:255];
    reg        [       7:0] rec_chroma_reg                                        [0:127];
    reg        [       3:0] cur_modes_reg                                         [ 0:15];

    // ------------------------------------------------------------------------
    // Plane and DC parameters per MB
    // ------------------------------------------------------------------------
    reg signed [      15:0] plane_h_reg                                           [  0:2];
    reg signed [      15:0] plane_v_reg                                           [  0:2];
    reg signed [      12:0] plane_b_reg                                           [  0:2];
    reg signed [      12:0] plane_c_reg                                           [  0:2];
    reg signed [      19:0] plane_a_reg                                           [  0:2];
    reg        [       7:0] dc16_reg;

    // Unavailable neighbors read as 128, so that a mode a broken stream names
    // against missing neighbors still predicts defined samples
    wire       [       7:0] top_luma                                              [ 0:15];
    wire       [       7:0] tr_luma                                               [  0:7];
    wire       [       7:0] left_luma                                             [ 0:15];
    wire       [       7:0] top_chroma                                            [ 0:15];
    wire       [       7:0] left_chroma                                           [ 0:15];
    wire       [       7:0] tl_luma = use_tl ? tl_luma_reg : 8'd128;
    wire       [       7:0] tl_cb = use_tl ? tl_cb_reg : 8'd128;
    wire       [       7:0] tl_cr = use_tl ? tl_cr_reg : 8'd128;

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_masked
            assign top_luma[g]    = use_top ? top_luma_reg[g] : 8'd128;
            assign left_luma[g]   = use_left ? left_luma_reg[g] : 8'd128;
            assign top_chroma[g]  = use_top ? top_chroma_reg[g] : 8'd128;
            assign left_chroma[g] = use_left ? left_chroma_reg[g] : 8'd128;
        end
        for (g = 0; g < 8; g = g + 1) begin : g_masked_tr
            assign tr_luma[g] = use_tr ? tr_luma_reg[g] : 8'd128;
        end
    endgenerate

    // Luma edges as signed samples for the gradient sums
    wire signed [9:0] luma_top_s [-1:15];
    wire signed [9:0] luma_left_s[-1:15];
    wire signed [9:0] cb_top_s   [ -1:7];
    wire signed [9:0] cb_left_s  [ -1:7];
    wire signed [9:0] cr_top_s   [ -1:7];
    wire signed [9:0] cr_left_s  [ -1:7];

    assign luma_top_s[-1]  = {2'b00, tl_luma};
    assign luma_left_s[-1] = {2'b00, tl_luma};
    assign cb_top_s[-1]    = {2'b00, tl_cb};
    assign cb_left_s[-1]   = {2'b00, tl_cb};
    assign cr_top_s[-1]    = {2'b00, tl_cr};
    assign cr_left_s[-1]   = {2'b00, tl_cr};

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_luma_edge
            assign luma_top_s[g]  = {2'b00, top_luma[g]};
            assign luma_left_s[g] = {2'b00, left_luma[g]};
        end
        for (g = 0; g < 8; g = g + 1) begin : g_chroma_edge
            assign cb_top_s[g]  = {2'b00, top_chroma[g]};
            assign cr_top_s[g]  = {2'b00, top_chroma[8+g]};
            assign cb_left_s[g] = {2'b00, left_chroma[g]};
            assign cr_left_s[g] = {2'b00, left_chroma[8+g]};
        end
    endgenerate

    function signed [15:0] weighted;
        input signed [9:0] high;
        input signed [9:0] low;
        input [3:0] weight;
        reg signed [15:0] diff;
        begin
            diff     = {{6{high[9]}}, high} - {{6{low[9]}}, low};
            weighted = diff * $signed({12'd0, weight});
        end
    endfunction

    reg signed [15:0] luma_h;
    reg signed [15:0] luma_v;
    reg signed [15:0] cb_h;
    reg signed [15:0] cb_v;
    reg signed [15:0] cr_h;
    reg signed [15:0] cr_v;
    reg        [12:0] sum_top16;
    reg        [12:0] sum_left16;

    always @(*) begin
        luma_h = 16'sd0;
        luma_v = 16'sd0;
        for (k = 1; k <= 8; k = k + 1) begin
            luma_h = luma_h + weighted(luma_top_s[7+k], luma_top_s[7-k], k[3:0]);
            luma_v = luma_v + weighted(luma_left_s[7+k], luma_left_s[7-k], k[3:0]);
        end
        cb_h = 16'sd0;
        cb_v = 16'sd0;
        cr_h = 16'sd0;
        cr_v = 16'sd0;
        for (k = 1; k <= 4; k = k + 1) begin
            cb_h = cb_h + weighted(cb_top_s[3+k], cb_top_s[3-k], k[3:0]);
            cb_v = cb_v + weighted(cb_left_s[3+k], cb_left_s[3-k], k[3:0]);
            cr_h = cr_h + weighted(cr_top_s[3+k], cr_top_s[3-k], k[3:0]);
            cr_v = cr_v + weighted(cr_left_s[3+k], cr_left_s[3-k], k[3:0]);
        end
        sum_top16  = 13'd0;
        sum_left16 = 13'd0;
        for (k = 0; k < 16; k = k + 1) begin
            sum_top16  = sum_top16 + {5'd0, top_luma[k]};
            sum_left16 = sum_left16 + {5'd0, left_luma[k]};
        end
    end

    // Rounded averages drop their fraction bits
    // verilator lint_off UNUSEDSIGNAL
    wire [12:0] dc16_both = {1'b0, sum_top16[11:0]} + {1'b0, sum_left16[11:0]} + 13'd16;
    wire [12:0] dc16_top = sum_top16 + 13'd8;
    wire [12:0] dc16_left = sum_left16 + 13'd8;
    // verilator lint_on UNUSEDSIGNAL

    // b and c: luma (5x + 32) >> 6, chroma (34x + 32) >> 6
    // verilator lint_off UNUSEDSIGNAL
    function signed [12:0] slope;
        input signed [15:0] value;
        input chroma;
        reg signed [21:0] scaled;
        begin
            if (chroma) begin
                scaled = ({{6{value[15]}}, value} <<< 5) + ({{6{value[15]}}, value} <<< 1) + 22'sd32;
            end else begin
                scaled = ({{6{value[15]}}, value} <<< 2) + {{6{value[15]}}, value} + 22'sd32;
            end
            slope = scaled[18:6];
        end
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        if (state_reg == M_PREP0) begin
            plane_h_reg[0] <= luma_h;
            plane_v_reg[0] <= luma_v;
            plane_h_reg[1] <= cb_h;
            plane_v_reg[1] <= cb_v;
            plane_h_reg[2] <= cr_h;
            plane_v_reg[2] <= cr_v;
            if (use_top && use_left) begin
                dc16_reg <= dc16_both[12:5];
            end else if (use_top) begin
                dc16_reg <= dc16_top[11:4];
            end else if (use_left) begin
                dc16_reg <= dc16_left[11:4];
            end else begin
                dc16_reg <= 8'd128;
            end
        end
        if (state_reg == M_PREP1) begin
            for (k = 0; k < 3; k = k + 1) begin
                plane_b_reg[k] <= slope(plane_h_reg[k], k != 0);
                plane_c_reg[k] <= slope(plane_v_reg[k], k != 0);
            end
        end
        if (state_reg == M_PREP2) begin
            // A = 16 (p[-1,N-1] + p[N-1,-1]) - (N/2-1)(b + c) + 16
            plane_a_reg[0] <= ({12'd0, top_luma[15]} + {12'd0, left_luma[15]}) * 16 -
                7 * ({{7{plane_b_reg[0][12]}}, plane_b_reg[0]} +
                {{7{plane_c_reg[0][12]}}, plane_c_reg[0]}) + 20'sd16;
            plane_a_reg[1] <= ({12'd0, top_chroma[7]} + {12'd0, left_chroma[7]}) * 16 -
                3 * ({{7{plane_b_reg[1][12]}}, plane_b_reg[1]} +
                {{7{plane_c_reg[1][12]}}, plane_c_reg[1]}) + 20'sd16;
            plane_a_reg[2] <= ({12'd0, top_chroma[15]} + {12'd0, left_chroma[15]}) * 16 -
                3 * ({{7{plane_b_reg[2][12]}}, plane_b_reg[2]} +
                {{7{plane_c_reg[2][12]}}, plane_c_reg[2]}) + 20'sd16;
        end
    end

    // ------------------------------------------------------------------------
    // Block position
    // ------------------------------------------------------------------------
    wire       is_chroma_blk = blk_reg[4];
    wire [1:0] bx = is_chroma_blk ? {1'b0, blk_reg[0]} : {blk_reg[2], blk_reg[0]};
    wire [1:0] by = is_chroma_blk ? {1'b0, blk_reg[1]} : {blk_reg[3], blk_reg[1]};
    wire       comp = blk_reg[2];

    function [3:0] blk_index;
        input [1:0] x;
        input [1:0] y;
        begin
            blk_index = {y[1], x[1], y[0], x[0]};
        end
    endfunction

    // Top-right inside the MB is decoded already for these blocks
    localparam [15:0] TR_INSIDE = 16'b0101_0111_0100_0100;

    // ------------------------------------------------------------------------
    // Intra 4x4 edge and mode
    // ------------------------------------------------------------------------
    reg [7:0] top4       [0:3];
    reg [7:0] tr4        [0:3];
    reg [7:0] left4      [0:3];
    reg [7:0] corner4;
    reg       top4_ok;
    reg       left4_ok;
    reg       tr4_ok;
    reg       corner4_ok;

    always @(*) begin
        for (k = 0; k < 4; k = k + 1) begin
            if (by == 2'd0) begin
                top4[k] = top_luma[{bx, k[1:0]}];
                tr4[k]  = (bx == 2'd3) ? tr_luma[k] : top_luma[{bx+2'd1, k[1:0]}];
            end else begin
                top4[k] = rec_luma_reg[{by-2'd1, 2'd3, bx, k[1:0]}];
                tr4[k]  = rec_luma_reg[{by-2'd1, 2'd3, bx+2'd1, k[1:0]}];
            end
            if (bx == 2'd0) begin
                left4[k] = left_luma[{by, k[1:0]}];
            end else begin
                left4[k] = rec_luma_reg[{by, k[1:0], bx-2'd1, 2'd3}];
            end
        end
        if (by == 2'd0) begin
            corner4 = (bx == 2'd0) ? tl_luma : top_luma[{bx-2'd1, 2'd3}];
        end else begin
            corner4 = (bx == 2'd0) ? left_luma[{by - 2'd1, 2'd3}] :
                rec_luma_reg[{by - 2'd1, 2'd3, bx - 2'd1, 2'd3}];
        end
        top4_ok = (by != 2'd0) || use_top;
        left4_ok = (bx != 2'd0) || use_left;
        corner4_ok = (by == 2'd0) ? ((bx == 2'd0) ? use_tl : use_top) :
            ((bx == 2'd0) ? use_left : 1'b1);
        if (by == 2'd0) begin
            tr4_ok = (bx == 2'd3) ? use_tr : use_top;
        end else begin
            tr4_ok = TR_INSIDE[blk_reg[3:0]];
        end
    end

    reg [13*8-1:0] edge4;

    always @(*) begin
        for (k = 0; k < 4; k = k + 1) begin
            edge4[8*(3-k)+:8] = left4_ok ? left4[k] : 8'd128;
            edge4[8*(5+k)+:8] = top4_ok ? top4[k] : 8'd128;
            edge4[8*(9+k)+:8] = tr4_ok ? tr4[k] : top4_ok ? top4[3] : 8'd128;
        end
        edge4[8*4+:8] = corner4_ok ? corner4 : 8'd128;
    end

    // Predicted mode from the left (A) and top (B) neighbors; an 8x8 block
    // uses the neighbors of its top-left 4x4 block and its own syntax entry
    wire       is_i8 = is_nxn && t8x8_reg;
    wire [3:0] syntax_index = is_i8 ? {2'b00, blk_reg[3:2]} : blk_reg[3:0];
    reg  [3:0] mode_a;
    reg  [3:0] mode_b;
    reg        dc_forced;
    reg  [3:0] mode_pred;
    reg  [3:0] mode4;

    always @(*) begin
        dc_forced = 1'b0;
        if (bx != 2'd0) begin
            mode_a = cur_modes_reg[blk_index(bx-2'd1, by)];
        end else if (!avail_left_reg || (left_inter && cip_reg)) begin
            mode_a    = 4'd2;
            dc_forced = 1'b1;
        end else if (!left_nxn) begin
            mode_a = 4'd2;
        end else begin
            mode_a = left_modes[4*by+:4];
        end
        if (by != 2'd0) begin
            mode_b = cur_modes_reg[blk_index(bx, by-2'd1)];
        end else if (!avail_top_reg || (top_inter && cip_reg)) begin
            mode_b    = 4'd2;
            dc_forced = 1'b1;
        end else if (!top_nxn) begin
            mode_b = 4'd2;
        end else begin
            mode_b = top_modes[4*bx+:4];
        end
        mode_pred = dc_forced ? 4'd2 : (mode_a < mode_b) ? mode_a : mode_b;
        if (modes_syntax_reg[4*syntax_index+3]) begin
            mode4 = mode_pred;
        end else if ({1'b0, modes_syntax_reg[4*syntax_index+:3]} < mode_pred) begin
            mode4 = {1'b0, modes_syntax_reg[4*syntax_index+:3]};
        end else begin
            mode4 = {1'b0, modes_syntax_reg[4*syntax_index+:3]} + 4'd1;
        end
    end

    wire [16*8-1:0] pred4;

    lv_intra_pred4 u_pred4 (
        .edge_samples  (edge4),
        .top_available (top4_ok),
        .left_available(left4_ok),
        .mode          (mode4),
        .pred          (pred4)
    );

    // ------------------------------------------------------------------------
    // Intra 8x8: reference gather and filter, then prediction
    // ------------------------------------------------------------------------
    wire            bx8 = blk_reg[2];
    wire            by8 = blk_reg[3];
    reg  [     7:0] top8             [0:7];
    reg  [     7:0] tr8              [0:7];
    reg  [     7:0] left8            [0:7];
    reg  [     7:0] corner8;
    reg             top8_ok;
    reg             left8_ok;
    reg             tr8_ok;
    reg             corner8_ok;
    reg  [ 8*8-1:0] left8_bus;
    reg  [16*8-1:0] top8_bus;

    always @(*) begin
        for (k = 0; k < 8; k = k + 1) begin
            if (!by8) begin
                top8[k] = top_luma[{bx8, k[2:0]}];
                tr8[k]  = bx8 ? tr_luma[k] : top_luma[{1'b1, k[2:0]}];
            end else begin
                top8[k] = rec_luma_reg[{4'd7, bx8, k[2:0]}];
                tr8[k]  = rec_luma_reg[{4'd7, 1'b1, k[2:0]}];
            end
            left8[k] = bx8 ? rec_luma_reg[{by8, k[2:0], 4'd7}] : left_luma[{by8, k[2:0]}];
        end
        case ({
            by8, bx8
        })
            2'b00:   corner8 = tl_luma;
            2'b01:   corner8 = top_luma[7];
            2'b10:   corner8 = left_luma[7];
            default: corner8 = rec_luma_reg[{4'd7, 4'd7}];
        endcase
        top8_ok  = by8 || use_top;
        left8_ok = bx8 || use_left;
        case ({
            by8, bx8
        })
            2'b00: begin
                corner8_ok = use_tl;
                tr8_ok     = use_top;
            end
            2'b01: begin
                corner8_ok = use_top;
                tr8_ok     = use_tr;
            end
            2'b10: begin
                corner8_ok = use_left;
                tr8_ok     = 1'b1;
            end
            default: begin
                corner8_ok = 1'b1;
                tr8_ok     = 1'b0;
            end
        endcase
        for (k = 0; k < 8; k = k + 1) begin
            left8_bus[8*k+:8]   = left8[k];
            top8_bus[8*k+:8]    = top8[k];
            top8_bus[64+8*k+:8] = tr8_ok ? tr8[k] : top8[7];
        end
    end

    wire [25*8-1:0] edge8;
    reg  [25*8-1:0] edge8_reg;
    reg             top8_ok_reg;
    reg             left8_ok_reg;
    reg  [     3:0] mode8_reg;
    reg             have8_reg;
    wire [64*8-1:0] pred8;
    reg  [64*8-1:0] pred8_reg;

    lv_intra_filter8 u_filter8 (
        .left_samples    (left8_bus),
        .corner          (corner8),
        .top_samples     (top8_bus),
        .left_available  (left8_ok),
        .top_available   (top8_ok),
        .corner_available(corner8_ok),
        .edge_samples    (edge8)
    );

    lv_intra_pred8 u_pred8 (
        .edge_samples  (edge8_reg),
        .top_available (top8_ok_reg),
        .left_available(left8_ok_reg),
        .mode          (mode8_reg),
        .pred          (pred8)
    );

    wire need8 = is_i8 && !is_chroma_blk && (blk_reg[1:0] == 2'd0) && !have8_reg;

    always @(posedge clk) begin
        if (state_reg == M_FILT8) begin
            edge8_reg    <= edge8;
            top8_ok_reg  <= top8_ok;
            left8_ok_reg <= left8_ok;
            mode8_reg    <= mode4;
        end
        if (state_reg == M_PRED8) begin
            pred8_reg <= pred8;
        end
    end

    reg [16*8-1:0] pred8_quarter;

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin
            pred8_quarter[8*k+:8] = pred8_reg[8*{blk_reg[1], k[3:2], blk_reg[0], k[1:0]}+:8];
        end
    end

    // ------------------------------------------------------------------------
    // 16x16 luma and chroma prediction of the current block
    // ------------------------------------------------------------------------
    reg [7:0] chroma_top4[0:3];
    reg [7:0] chroma_left4[0:3];
    reg [9:0] chroma_sum_top;
    reg [9:0] chroma_sum_left;
    reg [7:0] chroma_dc;
    reg [16*8-1:0] pred_mb;

    reg signed [19:0] plane_value;
    reg [1:0] plane_sel;
    reg [3:0] plane_x;
    reg [3:0] plane_y;
    // verilator lint_off UNUSEDSIGNAL
    wire [9:0] chroma_round_top = chroma_sum_top + 10'd2;
    wire [9:0] chroma_round_left = chroma_sum_left + 10'd2;
    wire [10:0] chroma_round_both = {1'b0, chroma_sum_top} + {1'b0, chroma_sum_left} + 11'd4;
    // verilator lint_on UNUSEDSIGNAL

    always @(*) begin
        chroma_sum_top  = 10'd0;
        chroma_sum_left = 10'd0;
        for (k = 0; k < 4; k = k + 1) begin
            chroma_top4[k]  = top_chroma[{comp, bx[0], k[1:0]}];
            chroma_left4[k] = left_chroma[{comp, by[0], k[1:0]}];
            chroma_sum_top  = chroma_sum_top + {2'b00, chroma_top4[k]};
            chroma_sum_left = chroma_sum_left + {2'b00, chroma_left4[k]};
        end
    end

    always @(*) begin
        // Chroma DC: the corner blocks use both edges, the others prefer one
        if ((bx[0] == by[0]) && use_top && use_left) begin
            chroma_dc = chroma_round_both[10:3];
        end else if ((bx[0] && !by[0]) || (bx[0] == by[0])) begin
            chroma_dc = use_top ? chroma_round_top[9:2] :
                use_left ? chroma_round_left[9:2] : 8'd128;
        end else begin
            chroma_dc = use_left ? chroma_round_left[9:2] :
                use_top ? chroma_round_top[9:2] : 8'd128;
        end

        plane_sel = is_chroma_blk ? (comp ? 2'd2 : 2'd1) : 2'd0;
        for (k = 0; k < 16; k = k + 1) begin
            plane_x = {bx, k[1:0]};
            plane_y = {by, k[3:2]};
            plane_value = plane_a_reg[plane_sel] + plane_b_reg[plane_sel] *
                $signed({1'b0, plane_x}) + plane_c_reg[plane_sel] * $signed({1'b0, plane_y});
            plane_value = plane_value >>> 5;
            if (is_chroma_blk) begin
                case (chroma_mode_reg)
                    2'd0: pred_mb[8*k+:8] = chroma_dc;
                    2'd1: pred_mb[8*k+:8] = chroma_left4[k/4];
                    2'd2: pred_mb[8*k+:8] = chroma_top4[k%4];
                    default:
                    pred_mb[8*k+:8] = plane_value[19] ? 8'd0 :
                        (plane_value > 20'sd255) ? 8'd255 : plane_value[7:0];
                endcase
            end else begin
                case (i16_mode_reg)
                    2'd0: pred_mb[8*k+:8] = top_luma[{bx, k[1:0]}];
                    2'd1: pred_mb[8*k+:8] = left_luma[{by, k[3:2]}];
                    2'd2: pred_mb[8*k+:8] = dc16_reg;
                    default:
                    pred_mb[8*k+:8] = plane_value[19] ? 8'd0 :
                        (plane_value > 20'sd255) ? 8'd255 : plane_value[7:0];
                endcase
            end
        end
    end

    // ------------------------------------------------------------------------
    // Prediction register and reconstruction
    // ------------------------------------------------------------------------
    reg  [16*8-1:0] pred_reg;
    wire            use_stream = is_inter;
    wire            use_pred4 = is_nxn && !is_chroma_blk;

    wire            pred_step = (state_reg == M_PRED) && !need8 && (!use_stream || s_pred_valid);
    assign s_pred_ready = (state_reg == M_PRED) && use_stream && !need8;

    always @(posedge clk) begin
        if (pred_step) begin
            if (use_stream) begin
                pred_reg <= s_pred_data;
            end else if (is_pcm) begin
                pred_reg <= {16 * 8{1'b0}};
            end else if (use_pred4 && is_i8) begin
                pred_reg <= pred8_quarter;
            end else if (use_pred4) begin
                pred_reg <= pred4;
            end else begin
                pred_reg <= pred_mb;
            end
        end
        if (pred_step && use_pred4 && !is_i8) begin
            cur_modes_reg[blk_reg[3:0]] <= mode4;
        end
        if (state_reg == M_FILT8) begin
            for (k = 0; k < 4; k = k + 1) begin
                cur_modes_reg[{blk_reg[3:2], k[1:0]}] <= mode4;
            end
        end
    end

    wire            out_ready;
    wire            recon_step = (state_reg == M_RECON) && s_res_valid && out_ready;
    reg  [16*8-1:0] recon;

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin : l_recon
            reg signed [16:0] sum;
            sum = $signed({9'd0, pred_reg[8*k+:8]}) +
                $signed({s_res_data[`LV_RES_W*k+`LV_RES_W-1], s_res_data[`LV_RES_W*k+:`LV_RES_W]});
            recon[8*k+:8] = sum[16] ? 8'd0 : (sum > 17'sd255) ? 8'd255 : sum[7:0];
        end
    end

    assign s_res_ready = (state_reg == M_RECON) && out_ready;

    always @(posedge clk) begin
        if (recon_step) begin
            for (k = 0; k < 16; k = k + 1) begin
                if (is_chroma_blk) begin
                    rec_chroma_reg[{comp, by[0], k[3:2], bx[0], k[1:0]}] <= recon[8*k+:8];
                end else begin
                    rec_luma_reg[{by, k[3:2], bx, k[1:0]}] <= recon[8*k+:8];
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Output queue and MB information queue
    // ------------------------------------------------------------------------
    wire [`LV_PRED_BEAT_W+5:0] out_data;
    wire [                2:0] out_count;
    wire [                1:0] mbi_count;
    wire                       mbi_out_valid;

    lv_fifo #(
        .WIDTH(`LV_PRED_BEAT_W + 6),
        .DEPTH(4)
    ) u_out (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(recon_step),
        .s_ready(out_ready),
        .s_data ({blk_reg == 5'd23, blk_reg, recon}),
        .m_valid(m_rec_valid),
        .m_ready(m_rec_ready),
        .m_data (out_data),
        .count  (out_count)
    );

    assign m_rec_data    = out_data[`LV_PRED_BEAT_W-1:0];
    assign m_rec_blk     = out_data[`LV_PRED_BEAT_W+:5];
    assign m_rec_mb_last = out_data[`LV_PRED_BEAT_W+5];

    lv_fifo #(
        .WIDTH(`LV_MBI_W),
        .DEPTH(2)
    ) u_mbi_out (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_mbi_valid && s_mbi_ready),
        .s_ready(mbi_fifo_ready),
        .s_data (s_mbi_data),
        .m_valid(mbi_out_valid),
        .m_ready(m_rec_valid && m_rec_ready && m_rec_mb_last),
        .m_data (m_rec_mbi),
        .count  (mbi_count)
    );

    assign s_mbi_ready = (state_reg == M_IDLE) && mbi_fifo_ready;

    // ------------------------------------------------------------------------
    // MB sequencing
    // ------------------------------------------------------------------------
    wire [`LV_MBX_W-1:0] last_x = pic_width_mbs - 1'b1;

    always @(posedge clk) begin
        if (s_mbi_valid && s_mbi_ready) begin
            mb_x_reg         <= s_mbi_data[`LV_MBI_X];
            mb_y_reg         <= s_mbi_data[`LV_MBI_Y];
            kind_reg         <= s_mbi_data[`LV_MBI_KIND];
            t8x8_reg         <= s_mbi_data[`LV_MBI_T8X8];
            cip_reg          <= s_mbi_data[`LV_MBI_CIP];
            slice_reg        <= s_mbi_data[`LV_MBI_SLICE];
            i16_mode_reg     <= s_mbi_data[`LV_MBI_I16_MODE];
            chroma_mode_reg  <= s_mbi_data[`LV_MBI_CHROMA_MODE];
            modes_syntax_reg <= s_mbi_data[`LV_MBI_INTRA_MODES];
        end
        if (state_reg == M_READ1) begin
            for (k = 0; k < 16; k = k + 1) begin
                top_luma_reg[k]   <= luma_lb_rd[8*k+:8];
                top_chroma_reg[k] <= chroma_lb_rd[8*k+:8];
            end
            top_info_reg <= info_lb_rd;
        end
        if (state_reg == M_READ2) begin
            for (k = 0; k < 8; k = k + 1) begin
                tr_luma_reg[k] <= luma_lb_rd[8*k+:8];
            end
            tr_slice_reg <= info_lb_rd[15:0];
            tr_inter_reg <= info_lb_rd[17];
            avail_left_reg <= (mb_x_reg != {`LV_MBX_W{1'b0}}) && (left_slice == slice_reg);
            avail_top_reg <= (mb_y_reg != {`LV_MBY_W{1'b0}}) && (top_slice == slice_reg);
            avail_tl_reg   <= (mb_x_reg != {`LV_MBX_W{1'b0}}) &&
                (mb_y_reg != {`LV_MBY_W{1'b0}}) && (tl_slice_reg == slice_reg);
            avail_tr_reg   <= (mb_y_reg != {`LV_MBY_W{1'b0}}) && (mb_x_reg != last_x) &&
                (info_lb_rd[15:0] == slice_reg);
        end
        if (state_reg == M_WRITE) begin
            for (k = 0; k < 16; k = k + 1) begin
                left_luma_reg[k] <= rec_luma_reg[16*k+15];
            end
            for (k = 0; k < 8; k = k + 1) begin
                left_chroma_reg[k]   <= rec_chroma_reg[8*k+7];
                left_chroma_reg[8+k] <= rec_chroma_reg[64+8*k+7];
            end
            left_info_reg <= info_lb_wr_right;
            tl_luma_reg   <= top_luma_reg[15];
            tl_cb_reg     <= top_chroma_reg[7];
            tl_cr_reg     <= top_chroma_reg[15];
            tl_slice_reg  <= top_slice;
            tl_inter_reg  <= top_inter;
        end
    end

    // Line buffer words of the finished MB

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin
            luma_lb_wr[8*k+:8] = rec_luma_reg[240+k];
        end
        for (k = 0; k < 8; k = k + 1) begin
            chroma_lb_wr[8*k+:8]    = rec_chroma_reg[56+k];
            chroma_lb_wr[64+8*k+:8] = rec_chroma_reg[120+k];
        end
        info_lb_wr = {
            cur_modes_reg[15],
            cur_modes_reg[14],
            cur_modes_reg[11],
            cur_modes_reg[10],
            is_inter,
            is_nxn,
            slice_reg
        };
        info_lb_wr_right = {
            cur_modes_reg[15],
            cur_modes_reg[13],
            cur_modes_reg[7],
            cur_modes_reg[5],
            is_inter,
            is_nxn,
            slice_reg
        };
        lb_wr_en = (state_reg == M_WRITE);
        lb_wr_addr = mb_x_reg[LINE_ADDR_W-1:0];
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= M_IDLE;
            blk_reg   <= 5'd0;
            have8_reg <= 1'b0;
        end else begin
            case (state_reg)
                M_IDLE: begin
                    if (s_mbi_valid && s_mbi_ready) begin
                        state_reg <= M_READ0;
                        blk_reg   <= 5'd0;
                    end
                end
                M_READ0: state_reg <= M_READ1;
                M_READ1: state_reg <= M_READ2;
                M_READ2: state_reg <= M_PREP0;
                M_PREP0: state_reg <= M_PREP1;
                M_PREP1: state_reg <= M_PREP2;
                M_PREP2: state_reg <= M_PRED;
                M_PRED: begin
                    if (need8) begin
                        state_reg <= M_FILT8;
                    end else if (pred_step) begin
                        state_reg <= M_RECON;
                    end
                end
                M_FILT8: state_reg <= M_PRED8;
                M_PRED8: begin
                    state_reg <= M_PRED;
                    have8_reg <= 1'b1;
                end
                M_RECON: begin
                    if (recon_step) begin
                        have8_reg <= 1'b0;
                        blk_reg   <= blk_reg + 5'd1;
                        state_reg <= (blk_reg == 5'd23) ? M_WRITE : M_PRED;
                    end
                end
                M_WRITE: state_reg <= M_IDLE;
                default: state_reg <= M_IDLE;
            endcase
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, s_res_blk, s_res_zero, s_res_pcm, s_res_mb_last, s_pred_blk,
        s_pred_mb_last, out_count, mbi_count, mbi_out_valid, tr_slice_reg,
        top_info_reg};
    // verilator lint_on UNUSEDSIGNAL
endmodule
