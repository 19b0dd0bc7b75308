// ============================================================================
// tb_inter.sv : inter prediction against the interpolation model
// ============================================================================
`include "lv_defs.vh"

module tb_inter;

    localparam MAX_ROWS   = 131072;
    localparam MAX_PREDS  = 32768;
    localparam MAX_PWS    = 16384;
    localparam MAX_GROUPS = 24;
    localparam PW_RATE    = 70;
    localparam WATCHDOG   = 20000;
    localparam RW_RATE    = 75;
    localparam PRED_RATE  = 60;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    // ------------------------------------------------------------------------
    // Stimulus and expected beats
    // ------------------------------------------------------------------------
    reg     [551:0] rw_mem        [0:MAX_ROWS-1];
    reg     [119:0] pw_mem        [0:MAX_PWS-1];
    reg     [135:0] pred_mem      [0:MAX_PREDS-1];
    integer         group_mbs     [0:MAX_GROUPS-1];
    string          group_name    [0:MAX_GROUPS-1];
    reg             group_timed   [0:MAX_GROUPS-1];
    integer         group_budget  [0:MAX_GROUPS-1];
    integer         pair_budget   [0:MAX_GROUPS-1];
    integer         preds_before  [0:MAX_GROUPS];
    integer         n_groups;
    integer         n_rows;
    integer         n_preds;
    integer         n_pws;
    string          out_dir;

    initial begin
        integer fd;
        integer code;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = $fopen({out_dir, "/inter_cfg.txt"}, "r");
        if (fd == 0) begin
            $error("cannot open %s/inter_cfg.txt", out_dir);
            $finish;
        end
        code = $fscanf(fd, "%d %d %d", n_rows, n_preds, n_pws);
        code = $fscanf(fd, "%d", n_groups);
        if (n_groups > MAX_GROUPS || n_groups <= 0) begin
            $error("group count %0d out of range", n_groups);
            $finish;
        end
        for (int g = 0; g < n_groups; g++) begin
            code = $fscanf(fd, "%s %d %d %d", group_name[g], group_mbs[g], group_budget[g],
                           pair_budget[g]);
            if (code != 4) begin
                $error("group line %0d of inter_cfg.txt unreadable", g);
                $finish;
            end
            group_timed[g] = (group_name[g] != "random");
        end
        $fclose(fd);
        if (n_rows > MAX_ROWS || n_preds > MAX_PREDS || n_pws > MAX_PWS || n_rows <= 0) begin
            $error("stimulus size out of range: %0d rows, %0d beats", n_rows, n_preds);
            $finish;
        end
        preds_before[0] = 0;
        for (int g = 0; g < n_groups; g++) preds_before[g+1] = preds_before[g] + 24 * group_mbs[g];
        if (preds_before[n_groups] != n_preds) begin
            $error("group sizes do not add up to %0d beats", n_preds);
            $finish;
        end
        $readmemh({out_dir, "/inter_rw.hex"}, rw_mem, 0, n_rows - 1);
        $readmemh({out_dir, "/inter_pred.hex"}, pred_mem, 0, n_preds - 1);
        $readmemh({out_dir, "/inter_pw.hex"}, pw_mem, 0, n_pws - 1);
    end

    // ------------------------------------------------------------------------
    // Unit under test
    // ------------------------------------------------------------------------
    reg                        rw_valid;
    wire                       rw_ready;
    reg  [               31:0] rw_index;
    wire [              551:0] rw_beat = rw_mem[rw_index];
    reg                        pw_valid;
    wire                       pw_ready;
    reg  [               31:0] pw_index;
    wire [              119:0] pw_word = pw_mem[pw_index];
    wire                       pred_valid;
    reg                        pred_ready;
    wire [`LV_PRED_BEAT_W-1:0] pred_data;
    wire [ `LV_PRED_BLK_W-1:0] pred_blk;
    wire                       pred_mb_last;

    lv_inter u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .rw_valid    (rw_valid),
        .rw_ready    (rw_ready),
        .rw_pred     (rw_beat[537:536]),
        .rw_data0    (rw_beat[255:0]),
        .rw_data1    (rw_beat[511:256]),
        .rw_plane    (rw_beat[512]),
        .rw_rows     (rw_beat[545:544]),
        .rw_first    (rw_beat[513]),
        .rw_last     (rw_beat[514]),
        .rw_mb_last  (rw_beat[515]),
        .rw_frac0_x  (rw_beat[518:516]),
        .rw_frac0_y  (rw_beat[521:519]),
        .rw_frac1_x  (rw_beat[540:538]),
        .rw_frac1_y  (rw_beat[543:541]),
        .rw_blk_x    (rw_beat[523:522]),
        .rw_blk_y    (rw_beat[525:524]),
        .rw_width    (rw_beat[527:526]),
        .s_pw_valid  (pw_valid),
        .s_pw_ready  (pw_ready),
        .s_pw_data   (pw_word[`LV_PW_W-1:0]),
        .pred_valid  (pred_valid),
        .pred_ready  (pred_ready),
        .pred_data   (pred_data),
        .pred_blk    (pred_blk),
        .pred_mb_last(pred_mb_last)
    );

    // ------------------------------------------------------------------------
    // Window rows in order, each group after the previous one has drained
    // ------------------------------------------------------------------------
    integer cycle = 0;
    integer pred_count = 0;
    integer active_group = 0;
    integer group_start [0:MAX_GROUPS-1];
    integer group_end   [0:MAX_GROUPS-1];
    integer mb_end      [0:MAX_PREDS/24-1];
    integer idle = 0;

    always @(posedge clk) cycle <= cycle + 1;

    always @(posedge clk) begin
        integer next_index;
        integer next_group;
        if (!rst_n) begin
            rw_index <= 0;
            rw_valid <= 1'b0;
            active_group <= 0;
        end else begin
            next_index = rw_index;
            if (rw_valid && rw_ready) begin
                next_index = rw_index + 1;
                if (rw_index == 0 || rw_mem[rw_index][535:528] != rw_mem[rw_index-1][535:528])
                    group_start[rw_mem[rw_index][535:528]] = cycle;
            end
            rw_index <= next_index;
            if (!(rw_valid && !rw_ready)) begin
                rw_valid <= 1'b0;
                if (next_index < n_rows) begin
                    next_group = rw_mem[next_index][535:528];
                    if (next_group == active_group || pred_count == preds_before[next_group]) begin
                        active_group <= next_group;
                        rw_valid <= group_timed[next_group] || ($urandom % 100 < RW_RATE);
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Partition weights in order, ahead of the rows as far as the unit takes
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        integer next_pw;
        if (!rst_n) begin
            pw_index <= 0;
            pw_valid <= 1'b0;
        end else begin
            next_pw = pw_index;
            if (pw_valid && pw_ready) next_pw = pw_index + 1;
            pw_index <= next_pw;
            if (!(pw_valid && !pw_ready)) begin
                pw_valid <= (next_pw < n_pws)
                    && (group_timed[pw_mem[next_pw][119:112]] || ($urandom % 100 < PW_RATE));
            end
        end
    end

    // ------------------------------------------------------------------------
    // Prediction beats against the model
    // ------------------------------------------------------------------------
    integer checks = 0;
    integer errors = 0;

    function automatic integer group_of(input integer beat);
        integer g;
        g = 0;
        while (g < n_groups - 1 && beat >= preds_before[g+1]) g = g + 1;
        return g;
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            pred_ready <= 1'b0;
        end else begin
            pred_ready <= group_timed[group_of(pred_count)] || ($urandom % 100 < PRED_RATE);
        end
    end

    always @(posedge clk) begin
        reg [135:0] expect_beat;
        if (rst_n && pred_valid && pred_ready) begin
            if (pred_count >= n_preds) begin
                $error("prediction beat %0d beyond the %0d expected", pred_count, n_preds);
                errors = errors + 1;
            end else begin
                expect_beat = pred_mem[pred_count];
                checks = checks + 1;
                if (pred_blk != expect_beat[132:128] || pred_mb_last != expect_beat[133]) begin
                    errors = errors + 1;
                    if (errors <= 20)
                        $error("beat %0d: block %0d last %0d, expected block %0d last %0d",
                               pred_count, pred_blk, pred_mb_last, expect_beat[132:128],
                               expect_beat[133]);
                end
                for (int j = 0; j < 16; j++) begin
                    checks = checks + 1;
                    if (pred_data[8*j+:8] != expect_beat[8*j+:8]) begin
                        errors = errors + 1;
                        if (errors <= 20)
                            $error("MB %0d block %0d sample %0d: %0d, expected %0d",
                                   pred_count / 24, expect_beat[132:128], j,
                                   pred_data[8*j+:8], expect_beat[8*j+:8]);
                    end
                end
                group_end[group_of(pred_count)] = cycle;
                if (expect_beat[133]) mb_end[pred_count/24] = cycle;
            end
            pred_count = pred_count + 1;
        end
    end

    // ------------------------------------------------------------------------
    // Watchdog and end of test
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if ((rw_valid && rw_ready) || (pred_valid && pred_ready)) idle <= 0;
        else idle <= idle + 1;
        if (rst_n && idle > WATCHDOG) begin
            $error("watchdog: no transfer for %0d cycles, %0d of %0d rows, %0d of %0d beats, %0d of %0d weights",
                   WATCHDOG, rw_index, n_rows, pred_count, n_preds, pw_index, n_pws);
            $finish;
        end
    end

    initial begin
        repeat (10) @(posedge clk);
        rst_n <= 1'b1;
        wait (pred_count >= n_preds && rw_index >= n_rows && pw_index >= n_pws);
        repeat (200) @(posedge clk);
        if (pred_valid) begin
            $error("prediction beat offered after the last MB");
            errors = errors + 1;
        end
        for (int g = 0; g < n_groups; g++) begin
            real per_mb;
            integer first_mb;
            integer worst_pair;
            per_mb = real'(group_end[g] - group_start[g] + 1) / group_mbs[g];
            $display("cycles per MB, %s partitions%s: %0.2f", group_name[g],
                     group_timed[g] ? " without flow control" : " under flow control", per_mb);
            if (group_budget[g] > 0) begin
                checks = checks + 1;
                if (per_mb > group_budget[g]) begin
                    $error("%s: %0.2f cycles per MB against a budget of %0d", group_name[g],
                           per_mb, group_budget[g]);
                    errors = errors + 1;
                end
            end
            // Two consecutive MBs: from the end of the MB before them to the
            // end of the second, so the pipeline fill is not counted
            if (pair_budget[g] > 0) begin
                first_mb = preds_before[g] / 24;
                worst_pair = 0;
                for (int m = first_mb + 1; m + 1 < first_mb + group_mbs[g]; m++)
                    if (mb_end[m+1] - mb_end[m-1] > worst_pair)
                        worst_pair = mb_end[m+1] - mb_end[m-1];
                $display("cycles per two MBs, %s, worst: %0d", group_name[g], worst_pair);
                checks = checks + 1;
                if (worst_pair > pair_budget[g] || worst_pair == 0) begin
                    $error("%s: %0d cycles for two MBs against a budget of %0d", group_name[g],
                           worst_pair, pair_budget[g]);
                    errors = errors + 1;
                end
            end
        end
        if (errors == 0 && checks > 0) begin
            $display("TEST PASSED checks=%0d", checks);
        end else begin
            $error("TEST FAILED errors=%0d checks=%0d", errors, checks);
        end
        $finish;
    end

endmodule
