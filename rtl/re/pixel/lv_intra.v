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
    reg  [       7:0] top_luma_reg                                          [ 0:15];
    reg  [       7:0] tr_luma_reg                                           [  0:7];
    reg  [       7:0] top_chroma_reg                                        [ 0:15];
    reg  [       7:0] tl_luma_reg;
    reg  [       7:0] tl_cb_reg;
    reg  [       7:0] tl_cr_reg;
    reg  [INFO_W-1:0] top_info_reg;
    reg  [      15:0] tr_slice_reg;
    reg               tr_inter_reg;
    reg  [      15:0] tl_slice_reg;
    reg               tl_inter_reg;
    reg  [       7:0] left_luma_reg                                         [ 0:15];
    reg  [       7:0] left_chroma_reg                                       [ 0:15];
    reg  [INFO_W-1:0] left_info_reg;
    reg  [INFO_W-1:0] info_lb_wr_right;

    // Info word: {modes of the bottom or right blocks, inter, NxN, slice}
    wire [      15:0] top_slice = top_info_reg[15:0];
    wire              top_nxn = top_info_reg[16];
    wire              top_inter = top_info_reg[17];
    wire [      15:0] top_modes = top_info_reg[33:18];
    wire [      15:0] left_slice = left_info_reg[15:0];
    wire              left_nxn = left_info_reg[16];
    wire              left_inter = left_info_reg[17];
    wire [      15:0] left_modes = left_info_reg[33:18];

    // Availability by slice, then for sample use under constrained intra
    reg               avail_left_reg;
    reg               avail_top_reg;
    reg               avail_tr_reg;
    reg               avail_tl_reg;
    wire              use_left = avail_left_reg && !(cip_reg && left_inter);
    wire              use_top = avail_top_reg && !(cip_reg && top_inter);
    wire              use_tr = avail_tr_reg && !(cip_reg && tr_inter_reg);
    wire              use_tl = avail_tl_reg && !(cip_reg && tl_inter_reg);

    // ------------------------------------------------------------------------
    // Reconstructed MB
    // ------------------------------------------------------------------------
    reg  [       7:0] rec_luma_reg                                          [0:255];
    reg  [       7:0] rec_chroma_reg                                        [0:127];
    reg  [       3:0] cur_modes_reg                                         [ 0:15];

    // ------------------------------------------------------------------------
    // Neighbor samples for prediction
    // ------------------------------------------------------------------------
    // Unavailable neighbors read as 128, so that a mode a broken stream names
    // against missing neighbors still predicts defined samples
    wire [       7:0] top_luma                                              [ 0:15];
    wire [       7:0] tr_luma                                               [  0:7];
    wire [       7:0] left_luma                                             [ 0:15];
    wire [       7:0] top_chroma                                            [ 0:15];
    wire [       7:0] left_chroma                                           [ 0:15];
    wire [       7:0] tl_luma = use_tl ? tl_luma_reg : 8'd128;
    wire [       7:0] tl_cb = use_tl ? tl_cb_reg : 8'd128;
    wire [       7:0] tl_cr = use_tl ? tl_cr_reg : 8'd128;

    wire [     127:0] top_luma_bus;
    wire [     127:0] left_luma_bus;
    wire [     127:0] top_chroma_bus;
    wire [     127:0] left_chroma_bus;
    wire [      63:0] tr_luma_bus;

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_masked
            assign top_luma[g]    = use_top ? top_luma_reg[g] : 8'd128;
            assign left_luma[g]   = use_left ? left_luma_reg[g] : 8'd128;
            assign top_chroma[g]  = use_top ? top_chroma_reg[g] : 8'd128;
            assign left_chroma[g] = use_left ? left_chroma_reg[g] : 8'd128;
            assign top_luma_bus[8*g+:8]    = top_luma[g];
            assign left_luma_bus[8*g+:8]   = left_luma[g];
            assign top_chroma_bus[8*g+:8]  = top_chroma[g];
            assign left_chroma_bus[8*g+:8] = left_chroma[g];
        end
        for (g = 0; g < 8; g = g + 1) begin : g_masked_tr
            assign tr_luma[g] = use_tr ? tr_luma_reg[g] : 8'd128;
            assign tr_luma_bus[8*g+:8] = tr_luma[g];
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Plane and DC parameters per MB
    // ------------------------------------------------------------------------
    wire [59:0] plane_a;
    wire [38:0] plane_b;
    wire [38:0] plane_c;
    wire [ 7:0] dc16;

    lv_intra_plane u_plane (
        .clk            (clk),
        .top_luma_bus   (top_luma_bus),
        .left_luma_bus  (left_luma_bus),
        .top_chroma_bus (top_chroma_bus),
        .left_chroma_bus(left_chroma_bus),
        .tl_luma        (tl_luma),
        .tl_cb          (tl_cb),
        .tl_cr          (tl_cr),
        .use_top        (use_top),
        .use_left       (use_left),
        .prep           ({state_reg == M_PREP2, state_reg == M_PREP1, state_reg == M_PREP0}),
        .plane_a        (plane_a),
        .plane_b        (plane_b),
        .plane_c        (plane_c),
        .dc16_reg       (dc16)
    );

    // ------------------------------------------------------------------------
    // Block position
    // ------------------------------------------------------------------------
    wire            is_chroma_blk = blk_reg[4];
    wire [     1:0] bx = is_chroma_blk ? {1'b0, blk_reg[0]} : {blk_reg[2], blk_reg[0]};
    wire [     1:0] by = is_chroma_blk ? {1'b0, blk_reg[1]} : {blk_reg[3], blk_reg[1]};
    wire            comp = blk_reg[2];

    // ------------------------------------------------------------------------
    // Intra 4x4 edge and mode
    // ------------------------------------------------------------------------
    // An 8x8 block uses the neighbors of its top-left 4x4 block and its own
    // syntax entry.
    wire            is_i8 = is_nxn && t8x8_reg;
    wire [     3:0] mode4;
    wire [16*8-1:0] pred4;
    wire [  2047:0] rec_luma_bus;
    wire [    63:0] cur_modes_bus;

    generate
        for (g = 0; g < 256; g = g + 1) begin : g_rec_bus
            assign rec_luma_bus[8*g+:8] = rec_luma_reg[g];
        end
        for (g = 0; g < 16; g = g + 1) begin : g_modes_bus
            assign cur_modes_bus[4*g+:4] = cur_modes_reg[g];
        end
    endgenerate

    lv_intra_edge4 u_edge4 (
        .blk_reg         (blk_reg[3:0]),
        .bx              (bx),
        .by              (by),
        .is_i8           (is_i8),
        .rec_luma_bus    (rec_luma_bus),
        .top_luma_bus    (top_luma_bus),
        .tr_luma_bus     (tr_luma_bus),
        .left_luma_bus   (left_luma_bus),
        .tl_luma         (tl_luma),
        .use_top         (use_top),
        .use_left        (use_left),
        .use_tr          (use_tr),
        .use_tl          (use_tl),
        .avail_left_reg  (avail_left_reg),
        .avail_top_reg   (avail_top_reg),
        .cip_reg         (cip_reg),
        .left_inter      (left_inter),
        .top_inter       (top_inter),
        .left_nxn        (left_nxn),
        .top_nxn         (top_nxn),
        .left_modes      (left_modes),
        .top_modes       (top_modes),
        .cur_modes_bus   (cur_modes_bus),
        .modes_syntax_reg(modes_syntax_reg),
        .mode4           (mode4),
        .pred4           (pred4)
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
    wire [16*8-1:0] pred_mb;

    lv_intra_pred16 u_pred16 (
        .is_chroma_blk  (is_chroma_blk),
        .bx             (bx),
        .by             (by),
        .comp           (comp),
        .i16_mode       (i16_mode_reg),
        .chroma_mode    (chroma_mode_reg),
        .top_luma_bus   (top_luma_bus),
        .left_luma_bus  (left_luma_bus),
        .top_chroma_bus (top_chroma_bus),
        .left_chroma_bus(left_chroma_bus),
        .use_top        (use_top),
        .use_left       (use_left),
        .plane_a        (plane_a),
        .plane_b        (plane_b),
        .plane_c        (plane_c),
        .dc16           (dc16),
        .pred_mb        (pred_mb)
    );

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
