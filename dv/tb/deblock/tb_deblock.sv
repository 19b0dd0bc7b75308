// ============================================================================
// tb_deblock.sv : deblocking of whole pictures against the filter model
// ============================================================================
`include "lv_defs.vh"

module tb_deblock;

    localparam MAX_PICS   = 64;
    localparam MAX_MBS    = 4096;
    localparam MAX_BEATS  = 65536;
    localparam WATCHDOG   = 20000;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    // ------------------------------------------------------------------------
    // Stimulus and expected tiles
    // ------------------------------------------------------------------------
    reg     [      `LV_MBI_W-1:0] mbi_mem [0:MAX_MBS-1];
    reg     [`LV_PRED_BEAT_W-1:0] rec_mem [0:24*MAX_MBS-1];
    reg     [      `LV_MVI_W-1:0] mvi_mem [0:4*MAX_MBS-1];
    reg     [`LV_TILE_BEAT_W-1:0] exp_mem [0:MAX_BEATS-1];
    reg                           seen    [0:MAX_BEATS-1];
    integer                       pic_w   [0:MAX_PICS-1];
    integer                       pic_h   [0:MAX_PICS-1];
    integer                       pic_timed [0:MAX_PICS-1];
    integer                       pic_mb0 [0:MAX_PICS];
    integer                       pic_beat0 [0:MAX_PICS];
    integer                       n_pics;
    integer                       n_mbs;
    integer                       n_beats;
    string                        out_dir;

    initial begin
        integer fd;
        integer code;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = $fopen({out_dir, "/dbk_cfg.txt"}, "r");
        if (fd == 0) begin
            $error("cannot open %s/dbk_cfg.txt", out_dir);
            $finish;
        end
        code = $fscanf(fd, "%d %d %d", n_pics, n_mbs, n_beats);
        if (n_pics > MAX_PICS || n_mbs > MAX_MBS || n_beats > MAX_BEATS || n_pics <= 0) begin
            $error("stimulus size out of range");
            $finish;
        end
        pic_mb0[0] = 0;
        pic_beat0[0] = 0;
        for (int p = 0; p < n_pics; p++) begin
            code = $fscanf(fd, "%d %d %d", pic_w[p], pic_h[p], pic_timed[p]);
            pic_mb0[p+1] = pic_mb0[p] + pic_w[p] * pic_h[p];
            pic_beat0[p+1] = pic_beat0[p] + 12 * pic_w[p] * pic_h[p];
        end
        $fclose(fd);
        if (pic_mb0[n_pics] != n_mbs || pic_beat0[n_pics] != n_beats) begin
            $error("picture sizes do not add up to %0d MBs and %0d beats", n_mbs, n_beats);
            $finish;
        end
        $readmemh({out_dir, "/dbk_mbi.hex"}, mbi_mem, 0, n_mbs - 1);
        $readmemh({out_dir, "/dbk_rec.hex"}, rec_mem, 0, 24 * n_mbs - 1);
        $readmemh({out_dir, "/dbk_mvi.hex"}, mvi_mem, 0, 4 * n_mbs - 1);
        $readmemh({out_dir, "/dbk_exp.hex"}, exp_mem, 0, n_beats - 1);
        for (int i = 0; i < n_beats; i++) seen[i] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // Unit under test
    // ------------------------------------------------------------------------
    reg  [      `LV_MBX_W-1:0] pic_width_mbs;
    reg  [      `LV_MBY_W-1:0] pic_height_mbs;
    reg                        rec_valid;
    wire                       rec_ready;
    integer                    rec_index;
    reg                        mvi_valid;
    wire                       mvi_ready;
    integer                    mvi_index;
    wire                       tile_valid;
    reg                        tile_ready;
    wire [`LV_TILE_BEAT_W-1:0] tile_data;
    wire                       tile_plane;
    wire [      `LV_MBX_W-1:0] tile_x;
    wire [     `LV_TROW_W-1:0] tile_row;
    wire                       tile_half;
    wire                       tile_last;

    lv_deblock u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .pic_width_mbs (pic_width_mbs),
        .pic_height_mbs(pic_height_mbs),
        .s_rec_valid   (rec_valid),
        .s_rec_ready   (rec_ready),
        .s_rec_data    (rec_mem[rec_index]),
        .s_rec_blk     (5'(rec_index % 24)),
        .s_rec_mb_last (rec_index % 24 == 23),
        .s_rec_mbi     (mbi_mem[rec_index / 24]),
        .s_mvi_valid   (mvi_valid),
        .s_mvi_ready   (mvi_ready),
        .s_mvi_data    (mvi_mem[mvi_index]),
        .s_mvi_quad    (2'(mvi_index % 4)),
        .s_mvi_mb_last (mvi_index % 4 == 3),
        .m_tile_valid  (tile_valid),
        .m_tile_ready  (tile_ready),
        .m_tile_data   (tile_data),
        .m_tile_plane  (tile_plane),
        .m_tile_x      (tile_x),
        .m_tile_row    (tile_row),
        .m_tile_half   (tile_half),
        .m_tile_last   (tile_last)
    );

    // ------------------------------------------------------------------------
    // Input streams, one picture at a time
    // ------------------------------------------------------------------------
    integer cycle = 0;
    integer picture = 0;
    integer pic_done = 0;
    reg     timed;
    integer idle = 0;
    integer start_cycle [0:MAX_PICS-1];
    integer end_cycle   [0:MAX_PICS-1];

    always @(posedge clk) cycle <= cycle + 1;

    always @(*) timed = (picture < n_pics) && (pic_timed[picture] != 0);

    // Each picture draws its own rates, so that either input stream can run
    // far ahead of the other and the output can stall for long stretches
    integer rec_rate = 100;
    integer mvi_rate = 100;
    integer tile_rate = 100;
    integer rate_pic = -1;

    always @(posedge clk) begin
        if (picture != rate_pic) begin
            rate_pic <= picture;
            case ($urandom % 4)
                0: rec_rate <= 15;
                1: rec_rate <= 50;
                2: rec_rate <= 80;
                default: rec_rate <= 100;
            endcase
            case ($urandom % 4)
                0: mvi_rate <= 10;
                1: mvi_rate <= 50;
                2: mvi_rate <= 90;
                default: mvi_rate <= 100;
            endcase
            case ($urandom % 4)
                0: tile_rate <= 10;
                1: tile_rate <= 40;
                2: tile_rate <= 70;
                default: tile_rate <= 95;
            endcase
        end
    end

    // The size inputs change only between pictures
    always @(posedge clk) begin
        if (picture < n_pics) begin
            pic_width_mbs <= `LV_MBX_W'(pic_w[picture]);
            pic_height_mbs <= `LV_MBY_W'(pic_h[picture]);
        end
    end

    always @(posedge clk) begin
        integer next;
        if (!rst_n) begin
            rec_index <= 0;
            rec_valid <= 1'b0;
        end else begin
            next = rec_index;
            if (rec_valid && rec_ready) begin
                if (rec_index == 24 * pic_mb0[picture]) start_cycle[picture] = cycle;
                next = rec_index + 1;
            end
            rec_index <= next;
            if (!(rec_valid && !rec_ready)) begin
                rec_valid <= (pic_done == picture) && (next < 24 * pic_mb0[picture+1]) &&
                    (timed || ($urandom % 100 < rec_rate));
            end
        end
    end

    always @(posedge clk) begin
        integer next;
        if (!rst_n) begin
            mvi_index <= 0;
            mvi_valid <= 1'b0;
        end else begin
            next = mvi_index;
            if (mvi_valid && mvi_ready) next = mvi_index + 1;
            mvi_index <= next;
            if (!(mvi_valid && !mvi_ready)) begin
                mvi_valid <= (pic_done == picture) && (next < 4 * pic_mb0[picture+1]) &&
                    (timed || ($urandom % 100 < mvi_rate));
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) tile_ready <= 1'b0;
        else tile_ready <= timed || ($urandom % 100 < tile_rate);
    end

    // ------------------------------------------------------------------------
    // Tiles against the model's picture
    // ------------------------------------------------------------------------
    integer checks = 0;
    integer errors = 0;
    integer received = 0;

    task automatic report_sample(input integer index, input integer byte_index,
                                 input integer got, input integer want);
        integer x;
        integer y;
        x = tile_x * 16 + byte_index % 16;
        y = tile_row * 4 + tile_half * 2 + byte_index / 16;
        if (tile_plane)
            $error("picture %0d %s (%0d, %0d), MB (%0d, %0d): %0d, expected %0d", picture,
                   (x % 2) ? "Cr" : "Cb", x / 2, y, x / 16, y / 8, got, want);
        else
            $error("picture %0d luma (%0d, %0d), MB (%0d, %0d): %0d, expected %0d", picture,
                   x, y, x / 16, y / 16, got, want);
    endtask

    always @(posedge clk) begin
        integer index;
        integer rows;
        reg [`LV_TILE_BEAT_W-1:0] want;
        if (rst_n && tile_valid && tile_ready) begin
            rows = tile_plane ? 2 * pic_h[picture] : 4 * pic_h[picture];
            checks = checks + 1;
            if (picture >= n_pics || tile_x >= pic_w[picture] || tile_row >= rows) begin
                errors = errors + 1;
                $error("tile outside picture %0d: plane %0d column %0d row %0d", picture,
                       tile_plane, tile_x, tile_row);
            end else begin
                index = pic_beat0[picture] + (tile_plane ? 8 * pic_w[picture] * pic_h[picture] : 0) +
                    2 * (tile_row * pic_w[picture] + tile_x) + tile_half;
                if (seen[index]) begin
                    errors = errors + 1;
                    $error("picture %0d plane %0d tile (%0d, %0d) half %0d sent twice", picture,
                           tile_plane, tile_x, tile_row, tile_half);
                end
                seen[index] = 1'b1;
                want = exp_mem[index];
                for (int b = 0; b < 32; b++) begin
                    checks = checks + 1;
                    if (tile_data[8*b+:8] != want[8*b+:8]) begin
                        errors = errors + 1;
                        if (errors <= 30) report_sample(index, b, tile_data[8*b+:8], want[8*b+:8]);
                    end
                end
            end
            received = received + 1;
            checks = checks + 1;
            if (tile_last != (received == pic_beat0[picture+1] - pic_beat0[picture])) begin
                errors = errors + 1;
                $error("picture %0d: tile_last %0d on beat %0d of %0d", picture, tile_last,
                       received, pic_beat0[picture+1] - pic_beat0[picture]);
            end
            if (tile_last) begin
                for (int i = pic_beat0[picture]; i < pic_beat0[picture+1]; i++) begin
                    if (!seen[i]) begin
                        errors = errors + 1;
                        if (errors <= 30) $error("picture %0d: tile beat %0d never sent", picture,
                                                 i - pic_beat0[picture]);
                    end
                end
                end_cycle[picture] = cycle;
                received = 0;
                picture = picture + 1;
            end
        end
    end

    // Inputs of the next picture wait until the previous one has left
    always @(posedge clk) begin
        if (rst_n && picture != pic_done && !rec_valid && !mvi_valid &&
            rec_index == 24 * pic_mb0[pic_done+1] && mvi_index == 4 * pic_mb0[pic_done+1]) begin
            pic_done <= picture;
        end
    end

    // ------------------------------------------------------------------------
    // Watchdog and end of test
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if ((rec_valid && rec_ready) || (mvi_valid && mvi_ready) || (tile_valid && tile_ready))
            idle <= 0;
        else idle <= idle + 1;
        if (rst_n && idle > WATCHDOG) begin
            $error("watchdog: no transfer for %0d cycles in picture %0d, %0d of %0d MBs in, %0d of %0d tile beats out",
                   WATCHDOG, picture, rec_index / 24, n_mbs, received,
                   pic_beat0[picture+1] - pic_beat0[picture]);
            $finish;
        end
    end

    initial begin
        repeat (10) @(posedge clk);
        rst_n <= 1'b1;
        wait (picture >= n_pics);
        repeat (200) @(posedge clk);
        if (tile_valid) begin
            $error("tile beat offered after the last picture");
            errors = errors + 1;
        end
                // The engine spends at most 96 cycles on an MB
        for (int p = 0; p < n_pics; p++) begin
            if (pic_timed[p] != 0) begin
                $display("cycles per MB, %0dx%0d MBs without flow control: %0.2f", pic_w[p],
                         pic_h[p], real'(end_cycle[p] - start_cycle[p] + 1) / (pic_w[p] * pic_h[p]));
                if (end_cycle[p] - start_cycle[p] + 1 > 96 * pic_w[p] * pic_h[p]) begin
                    $error("picture %0d took over 96 cycles per MB", p);
                    errors = errors + 1;
                end
                checks = checks + 1;
            end
        end
        begin
            integer busy;
            integer mbs;
            busy = 0;
            mbs = 0;
            for (int p = 0; p < n_pics; p++) begin
                if (pic_timed[p] == 0) begin
                    busy = busy + end_cycle[p] - start_cycle[p] + 1;
                    mbs = mbs + pic_w[p] * pic_h[p];
                end
            end
            if (mbs > 0)
                $display("cycles per MB, other pictures under flow control: %0.2f",
                         real'(busy) / mbs);
        end
        if (errors == 0 && checks > 0) begin
            $display("TEST PASSED checks=%0d", checks);
        end else begin
            $error("TEST FAILED errors=%0d checks=%0d", errors, checks);
        end
        $finish;
    end

endmodule
