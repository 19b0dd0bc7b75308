// ============================================================================
// tb_sd_check.svh : bit window, slice driver and record scoreboard
// ============================================================================
// Included inside tb_cabac and tb_cavlc. The including module defines
// SD_STIM_FILE, SD_HAS_BINS and instantiates the parser on the signals below.

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    integer checks = 0;
    integer errors = 0;
    integer cycle = 0;
    always @(posedge clk) cycle <= cycle + 1;

    // ------------------------------------------------------------------------
    // Parser signals
    // ------------------------------------------------------------------------
    reg                     bw_valid;
    reg  [63:0]             bw_bits;
    reg  [6:0]              bw_rbsp_left;
    wire [5:0]              bw_consume;
    reg                     bw_overrun;
    reg  [2:0]              bw_bit_phase;

    reg                     sd_start;
    reg  [1:0]              sd_slice_type;
    reg  [`LV_MBADDR_W-1:0] sd_first_mb;
    reg  [5:0]              sd_slice_qp;
    reg  [1:0]              sd_cabac_init_idc;
    reg  [4:0]              sd_nref0;
    reg  [4:0]              sd_nref1;
    reg                     sd_direct_spatial;
    reg  [8:0]              sd_width_mbs;
    reg  [8:0]              sd_height_mbs;
    reg                     sd_t8x8_mode;
    reg                     sd_direct_8x8;
    reg                     sd_cip;
    wire                    sd_done;
    wire                    sd_done_error;
    wire [15:0]             sd_done_code;
    wire [`LV_MBADDR_W-1:0] sd_done_last_mb;

    wire                    m_rw_valid;
    reg                     m_rw_ready;
    wire [63:0]             m_rw_data;
    wire                    m_rw_last;

    // ------------------------------------------------------------------------
    // Bit window model
    // ------------------------------------------------------------------------
    // Registered outputs; a consume is applied to the next cycle's window and
    // bits past the NAL end read as zero.
    byte unsigned nal_data[];
    longint       nal_bits = 0;
    longint       nal_stop = 0;
    longint       win_pos = 0;
    integer       stall_pct = 0;
    bit           reload_req = 1'b0;
    longint       reload_pos = 0;

    function automatic bit nal_bit(longint p);
        if (p < 0 || p >= nal_bits) return 1'b0;
        return nal_data[p >> 3][7 - (p & 7)];
    endfunction

    function automatic [63:0] window_at(longint p);
        reg [63:0] w;
        for (int i = 0; i < 64; i++) w[63-i] = nal_bit(p + i);
        return w;
    endfunction

    task automatic window_show();
        longint left;
        bw_bits      <= window_at(win_pos);
        left          = nal_stop - win_pos;
        bw_rbsp_left <= (left <= 0) ? 7'd0 : (left > 127) ? 7'd127 : left[6:0];
        bw_bit_phase <= win_pos[2:0];
        if (win_pos > nal_bits) bw_overrun <= 1'b1;
        bw_valid     <= ($urandom_range(99) >= stall_pct);
    endtask

    always @(posedge clk) begin
        if (reload_req) begin
            win_pos    = reload_pos;
            reload_req = 1'b0;
            bw_overrun <= 1'b0;
            window_show();
        end else begin
            if (rst_n && $isunknown(bw_consume)) begin
                $error("window: bw_consume unknown out of reset (cycle %0d)", cycle);
                errors = errors + 1;
            end
            if (bw_consume != 6'd0) begin
                if (!bw_valid) begin
                    $error("window: consume of %0d bits while bw_valid is low (cycle %0d)",
                           bw_consume, cycle);
                    errors = errors + 1;
                end
                if (bw_consume > 6'd32) begin
                    $error("window: consume of %0d bits, above 32", bw_consume);
                    errors = errors + 1;
                end
            end
            win_pos = win_pos + bw_consume;
            window_show();
        end
    end

    task automatic window_load(input longint start_bit);
        longint s;
        nal_bits = nal_data.size() * 8;
        nal_stop = -1;
        for (s = nal_bits - 1; s >= 0; s--) begin
            if (nal_bit(s)) begin
                nal_stop = s;
                break;
            end
        end
        reload_pos = start_bit;
        reload_req = 1'b1;
        repeat (2) @(posedge clk);
    endtask

    // ------------------------------------------------------------------------
    // Record capture and handshake rules
    // ------------------------------------------------------------------------
    integer     ready_pct = 100;
    reg [63:0]  got_word[$];
    reg         got_last[$];
    reg         held_valid = 1'b0;
    reg [64:0]  held_payload;

    always @(posedge clk) begin
        if (!rst_n) begin
            m_rw_ready <= 1'b0;
            held_valid <= 1'b0;
        end else begin
            if ($isunknown({m_rw_valid, sd_done}) || (m_rw_valid === 1'b1 && $isunknown(m_rw_last))) begin
                $error("records: m_rw_valid %b, m_rw_last %b or sd_done %b unknown out of reset (cycle %0d)",
                       m_rw_valid, m_rw_last, sd_done, cycle);
                errors = errors + 1;
            end
            if (held_valid && m_rw_valid !== 1'b1) begin
                $error("records: m_rw_valid dropped before the transfer (cycle %0d)", cycle);
                errors = errors + 1;
            end
            if (held_valid && m_rw_valid && {m_rw_last, m_rw_data} !== held_payload) begin
                $error("records: payload changed while waiting for ready (cycle %0d)", cycle);
                errors = errors + 1;
            end
            if (m_rw_valid && m_rw_ready) begin
                got_word.push_back(m_rw_data);
                got_last.push_back(m_rw_last);
            end
            held_valid   <= m_rw_valid && !m_rw_ready;
            held_payload <= {m_rw_last, m_rw_data};
            m_rw_ready   <= ($urandom_range(99) < ready_pct);
        end
    end

    integer bins_sum = 0;
    integer bins_at_start = 0;
    integer done_seen = 0;
    reg     done_error_q;
    reg [15:0] done_code_q;
    reg [`LV_MBADDR_W-1:0] done_last_q;
    always @(posedge clk) begin
`ifdef SD_HAS_BINS
        if (rst_n) begin
            if ($isunknown(bins_count)) begin
                $error("bins_count unknown out of reset (cycle %0d)", cycle);
                errors = errors + 1;
            end
            bins_sum <= bins_sum + bins_count;
        end
`endif
        if (sd_done) begin
            done_seen    <= done_seen + 1;
            done_error_q <= sd_done_error;
            done_code_q  <= sd_done_code;
            done_last_q  <= sd_done_last_mb;
        end
    end

    // ------------------------------------------------------------------------
    // Expected records
    // ------------------------------------------------------------------------
    reg [63:0] exp_word[$];
    integer    exp_code[$];
    integer    exp_mb[$];

    function automatic string code_name(integer c);
        case (c)
            0: return "header word 0";
            1: return "word 1 (references, sub-MB types)";
            2: return "word 2 (intra modes)";
            3: return "motion vector difference word";
            4: return "residual block header";
            5: return "coefficient word";
            6: return "PCM sample word";
            default: return "word";
        endcase
    endfunction

    task automatic field_diff(string name, reg [63:0] got, reg [63:0] exp, integer hi, integer lo);
        reg [63:0] mask;
        mask = ((64'd1 << (hi - lo + 1)) - 1) << lo;
        if ((got & mask) != (exp & mask))
            $display("    field %s: got %0d, expected %0d", name, (got & mask) >> lo,
                     (exp & mask) >> lo);
    endtask

    task automatic report_word(integer slice_id, integer first_mb, integer i, reg [63:0] got);
        reg [63:0] exp;
        exp = exp_word[i];
        $error("slice %0d MB %0d %s (record word %0d): got %016h, expected %016h",
               slice_id, first_mb + exp_mb[i], code_name(exp_code[i]), i, got, exp);
        if (exp_code[i] == 0) begin
            field_diff("REC_TYPE", got, exp, 63, 60);
            field_diff("REC_LEN", got, exp, 59, 51);
            field_diff("MB_ADDR", got, exp, 50, 34);
            field_diff("MB_KIND", got, exp, 33, 30);
            field_diff("MB_PART", got, exp, 29, 28);
            field_diff("MB_PRED0", got, exp, 27, 26);
            field_diff("MB_PRED1", got, exp, 25, 24);
            field_diff("MB_T8X8", got, exp, 23, 23);
            field_diff("MB_CBP_CHROMA", got, exp, 22, 21);
            field_diff("MB_CBP_LUMA", got, exp, 20, 17);
            field_diff("MB_QP", got, exp, 16, 11);
            field_diff("MB_I16_MODE", got, exp, 10, 9);
            field_diff("MB_CHROMA_MODE", got, exp, 8, 7);
            field_diff("MB_NMVD", got, exp, 6, 1);
            field_diff("unused bits", got, exp, 0, 0);
        end else if (exp_code[i] == 1) begin
            for (int k = 0; k < 4; k++) begin
                field_diff($sformatf("MB_SUB%0d", k), got, exp, 51 + 4 * k, 48 + 4 * k);
                field_diff($sformatf("MB_REF%0d_L0", k), got, exp, 4 + 5 * k, 5 * k);
                field_diff($sformatf("MB_REF%0d_L1", k), got, exp, 24 + 5 * k, 20 + 5 * k);
            end
            field_diff("unused bits", got, exp, 47, 40);
        end else if (exp_code[i] == 4) begin
            field_diff("BLK_CAT", got, exp, 63, 60);
            field_diff("BLK_IDX", got, exp, 59, 56);
            field_diff("BLK_NCOEF", got, exp, 55, 49);
        end
        // the record around the mismatch, for the designers
        for (int k = (i > 6) ? i - 6 : 0; k < i + 6 && k < exp_word.size(); k++)
            $display("    word %0d %s: expected %016h got %s", k, code_name(exp_code[k]), exp_word[k],
                     (k < got_word.size()) ? $sformatf("%016h", got_word[k]) : "-");
    endtask

    // ------------------------------------------------------------------------
    // Slice sequence
    // ------------------------------------------------------------------------
    string  out_dir;
    integer fd;
    integer slices_total;
    integer slice_type, first_mb, slice_qp, init_idc, nref0, nref1, dspatial;
    integer width_mbs, height_mbs, t8x8, d8x8, cip, start_bit, nbytes, nwords;
    integer trunc, min_mbs, max_mbs, model_bins, measure, slice_id;

    task automatic read_slice();
        string tag;
        integer r, v, code, mb;
        reg [63:0] w;
        r = $fscanf(fd, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                    tag, slice_type, first_mb, slice_qp, init_idc, nref0, nref1, dspatial,
                    width_mbs, height_mbs, t8x8, d8x8, cip, start_bit, nbytes, nwords,
                    trunc, min_mbs, max_mbs, model_bins, measure, slice_id);
        if (r != 22 || tag != "SLICE") $fatal(1, "stimulus: bad slice line (%0d fields)", r);
        nal_data = new[nbytes];
        for (int i = 0; i < nbytes; i++) begin
            r = $fscanf(fd, "%h", v);
            if (r != 1) $fatal(1, "stimulus: short byte list in slice %0d", slice_id);
            nal_data[i] = v[7:0];
        end
        exp_word.delete();
        exp_code.delete();
        exp_mb.delete();
        for (int i = 0; i < nwords; i++) begin
            r = $fscanf(fd, "%h %d %d", w, code, mb);
            if (r != 3) $fatal(1, "stimulus: short word list in slice %0d", slice_id);
            exp_word.push_back(w);
            exp_code.push_back(code);
            exp_mb.push_back(mb);
        end
    endtask

    function automatic string trunc_name();
        return (trunc == 3) ? "past the picture" : (trunc == 2) ? "invalid value" : "truncated";
    endfunction

    function automatic bit exp_last(integer i);
        return (i == exp_word.size() - 1) || (exp_code[i + 1] == 0);
    endfunction

    // mode 3: a slice of a real stream, without expected records; the MB
    // records are counted and the bins per cycle measured
    integer real_bins = 0;
    integer real_cycles = 0;

    task automatic check_real(integer cycles);
        integer records, expect_addr;
        bit     ok;
        ok = 1'b1;
        records = 0;
        expect_addr = first_mb;
        for (int i = 0; i < got_word.size(); i++) begin
            if (i == 0 || got_last[i-1]) begin
                if (got_word[i][63:60] !== `LV_REC_MB || got_word[i][50:34] !== expect_addr) begin
                    $error("slice %0d (stream): record %0d starts with %016h, expected the MB record of MB %0d",
                           slice_id, records, got_word[i], expect_addr);
                    ok = 1'b0;
                    break;
                end
                records = records + 1;
                expect_addr = expect_addr + 1;
            end
        end
        checks = checks + 1;
        if (ok && (records != max_mbs || done_error_q !== 1'b0)) begin
            $error("slice %0d (stream): %0d MB records, sd_done_error %0d; expected %0d records and no error",
                   slice_id, records, done_error_q, max_mbs);
            ok = 1'b0;
        end
        if (!ok) errors = errors + 1;
        real_bins   = real_bins + (bins_sum - bins_at_start);
        real_cycles = real_cycles + cycles;
        $display("slice %0d (stream): %0d MB records, %0d bins in %0d cycles", slice_id, records,
                 bins_sum - bins_at_start, cycles);
    endtask

    task automatic check_slice(integer cycles);
        integer n_got, n_cmp, records;
        reg [15:0] err_code;
        bit     ok;
        reg [63:0] err_word;

        if (measure == 3) begin
            check_real(cycles);
            return;
        end
        ok    = 1'b1;
        n_got = got_word.size();

        // MB records: every word written must be the expected one
        n_cmp = trunc ? n_got - 1 : n_got;
        if (n_cmp < 0) n_cmp = 0;
        for (int i = 0; i < n_cmp && ok; i++) begin
            if (i >= exp_word.size()) begin
                $error("slice %0d: record word %0d %016h written after the last expected MB",
                       slice_id, i, got_word[i]);
                ok = 1'b0;
            end else begin
                checks = checks + 1;
                if (got_word[i] !== exp_word[i]) begin
                    report_word(slice_id, first_mb, i, got_word[i]);
                    ok = 1'b0;
                end else if (got_last[i] !== exp_last(i)) begin
                    $error("slice %0d MB %0d %s (record word %0d): m_rw_last %0d, expected %0d",
                           slice_id, first_mb + exp_mb[i], code_name(exp_code[i]), i,
                           got_last[i], exp_last(i));
                    ok = 1'b0;
                end
            end
        end

        if (!trunc) begin
            checks = checks + 1;
            if (ok && n_got < exp_word.size()) begin
                $error("slice %0d: %0d record words written, %0d expected (next: MB %0d %s)",
                       slice_id, n_got, exp_word.size(), first_mb + exp_mb[n_got],
                       code_name(exp_code[n_got]));
                ok = 1'b0;
            end
            checks = checks + 1;
            if (done_error_q !== 1'b0) begin
                $error("slice %0d: sd_done_error set (code %04h) on a complete slice", slice_id,
                       done_code_q);
                ok = 1'b0;
            end
            checks = checks + 1;
            if (done_last_q !== first_mb + max_mbs - 1) begin
                $error("slice %0d: sd_done_last_mb %0d, expected %0d", slice_id, done_last_q,
                       first_mb + max_mbs - 1);
                ok = 1'b0;
            end
`ifdef SD_HAS_BINS
            checks = checks + 1;
            if (bins_sum - bins_at_start !== model_bins) begin
                $error("slice %0d: bins_count sums to %0d, the model decodes %0d bins", slice_id,
                       bins_sum - bins_at_start, model_bins);
                ok = 1'b0;
            end
`endif
        end else begin
            // truncated (code 1), invalid (code 2) or running past the last MB of the
            // picture (code 3): whole MB records, then one ERR record
            err_code = (trunc == 3) ? (16'd1 << `LV_ERRF_MB_ORDER) :
                       (trunc == 2) ? (16'd1 << `LV_ERRF_ENTROPY) : (16'd1 << `LV_ERRF_OVERRUN);
            records = 0;
            for (int i = 0; i < n_cmp && i < exp_word.size(); i++)
                if (exp_code[i] == 0) records = records + 1;
            checks = checks + 1;
            if (n_got == 0) begin
                $error("slice %0d (%s): no ERR record written", slice_id, trunc_name());
                ok = 1'b0;
            end else if (ok) begin
                err_word = got_word[n_got-1];
                if (n_cmp < exp_word.size() && exp_code[n_cmp] != 0) begin
                    $error("slice %0d (%s): MB %0d written in part (%0d words)",
                           slice_id, trunc_name(), first_mb + exp_mb[n_cmp], n_cmp);
                    ok = 1'b0;
                end
                checks = checks + 1;
                if (records < min_mbs || records > max_mbs) begin
                    $error("slice %0d (%s): %0d MB records written, %0d to %0d expected",
                           slice_id, trunc_name(), records, min_mbs, max_mbs);
                    ok = 1'b0;
                end
                checks = checks + 1;
                if (err_word[63:60] !== `LV_REC_ERR || got_last[n_got-1] !== 1'b1
                    || (err_word[59:51] !== 0 && err_word[59:51] !== 1)
                    || err_word[50:34] !== first_mb + records
                    || err_word[33:16] !== 0
                    || err_word[15:0] !== err_code) begin
                    $error("slice %0d (%s): last word %016h, expected an ERR record of MB %0d code %04h",
                           slice_id, trunc_name(), err_word, first_mb + records, err_code);
                    ok = 1'b0;
                end
                checks = checks + 1;
                if (done_error_q !== 1'b1 || done_code_q !== err_code) begin
                    $error("slice %0d (%s): sd_done_error %0d code %04h, expected 1 and %04h",
                           slice_id, trunc_name(), done_error_q, done_code_q, err_code);
                    ok = 1'b0;
                end
                if (records > 0) begin
                    checks = checks + 1;
                    if (done_last_q !== first_mb + records - 1) begin
                        $error("slice %0d (%s): sd_done_last_mb %0d, expected %0d",
                               slice_id, trunc_name(), done_last_q, first_mb + records - 1);
                        ok = 1'b0;
                    end
                end
            end
        end
        if (trunc && n_got > 0)
            $display("slice %0d (%s): %0d MB records (%0d to %0d allowed), then %016h", slice_id,
                     trunc_name(), records, min_mbs, max_mbs, got_word[n_got-1]);
        if (!ok) errors = errors + 1;
`ifdef SD_HAS_BINS
        if (measure == 1) begin
            $display("%s bins per cycle: %0.3f (%0d bins in %0d cycles from sd_start to sd_done, %0d MBs)",
                     SD_UNIT_NAME, real'(model_bins) / real'(cycles), model_bins, cycles, max_mbs);
            checks = checks + 1;
            if (real'(model_bins) / real'(cycles) < SD_MIN_BINS_PER_CYCLE) begin
                $error("%s bins per cycle %0.3f below the target %0.2f", SD_UNIT_NAME,
                       real'(model_bins) / real'(cycles), SD_MIN_BINS_PER_CYCLE);
                errors = errors + 1;
            end
        end
`endif
    endtask

    task automatic run_slice();
        integer cycles, limit, done_before, target;
        stall_pct = (measure == 1 || measure == 3) ? 0 : (slice_id % 7 == 3) ? 50 : $urandom_range(2) * 8;
        ready_pct = (measure == 1 || measure == 3) ? 100 : (slice_id % 3 == 0) ? 100 : (slice_id % 3 == 1) ? 70 : 25;
        window_load(start_bit);
        got_word.delete();
        got_last.delete();
        repeat (2) @(posedge clk);

        sd_slice_type     <= slice_type[1:0];
        sd_first_mb       <= first_mb;
        sd_slice_qp       <= slice_qp[5:0];
        sd_cabac_init_idc <= init_idc[1:0];
        sd_nref0          <= nref0[4:0];
        sd_nref1          <= nref1[4:0];
        sd_direct_spatial <= dspatial[0];
        sd_width_mbs      <= width_mbs[8:0];
        sd_height_mbs     <= height_mbs[8:0];
        sd_t8x8_mode      <= t8x8[0];
        sd_direct_8x8     <= d8x8[0];
        sd_cip            <= cip[0];
        sd_start          <= 1'b1;
        bins_at_start      = bins_sum;
        done_before        = done_seen;
        @(posedge clk);
        sd_start <= 1'b0;

        cycles = 0;
        limit  = 4000 + 200 * nbytes;

        // mode 2: reset in the middle of the slice, then the next slices must decode
        if (measure == 2) begin
            target = $urandom_range(nwords / 2, 1);
            while (got_word.size() < target && done_seen == done_before && cycles < limit) begin
                @(posedge clk);
                cycles = cycles + 1;
            end
            rst_n <= 1'b0;
            repeat (3) @(posedge clk);
            rst_n <= 1'b1;
            @(posedge clk);
            checks = checks + 1;
            if (m_rw_valid !== 1'b0 || sd_done !== 1'b0) begin
                $error("slice %0d: m_rw_valid %0d sd_done %0d after reset", slice_id, m_rw_valid,
                       sd_done);
                errors = errors + 1;
            end
            repeat (20) @(posedge clk);
            checks = checks + 1;
            if (m_rw_valid !== 1'b0 || bw_consume !== 6'd0) begin
                $error("slice %0d: parser not idle after reset (m_rw_valid %0d, bw_consume %0d)",
                       slice_id, m_rw_valid, bw_consume);
                errors = errors + 1;
            end
            $display("slice %0d: reset after %0d record words, parser idle", slice_id,
                     got_word.size());
            return;
        end
        while (done_seen == done_before && cycles < limit) begin
            @(posedge clk);
            cycles = cycles + 1;
        end
        if (done_seen == done_before) begin
            $error("slice %0d: watchdog, no sd_done within %0d cycles (%0d record words so far)",
                   slice_id, limit, got_word.size());
            errors = errors + 1;
            $display("TEST FAILED checks=%0d errors=%0d", checks, errors);
            $finish;
        end

        // drain record words still in flight
        ready_pct = 100;
        repeat (40) @(posedge clk);
        checks = checks + 1;
        if (done_seen != done_before + 1) begin
            $error("slice %0d: %0d sd_done pulses", slice_id, done_seen - done_before);
            errors = errors + 1;
        end
        check_slice(cycles);
    endtask

    initial begin
        sd_start          = 1'b0;
        sd_slice_type     = 2'd0;
        sd_first_mb       = '0;
        sd_slice_qp       = 6'd26;
        sd_cabac_init_idc = 2'd0;
        sd_nref0          = 5'd0;
        sd_nref1          = 5'd0;
        sd_direct_spatial = 1'b0;
        sd_width_mbs      = 9'd1;
        sd_height_mbs     = 9'd1;
        sd_t8x8_mode      = 1'b0;
        sd_direct_8x8     = 1'b0;
        sd_cip            = 1'b0;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = $fopen({out_dir, "/", SD_STIM_FILE}, "r");
        if (fd == 0) $fatal(1, "cannot open %s/%s (run the prep script)", out_dir, SD_STIM_FILE);
        if ($fscanf(fd, "%d", slices_total) != 1 || slices_total <= 0)
            $fatal(1, "stimulus: no slice count");

        repeat (5) @(posedge clk);
        rst_n <= 1'b1;
        repeat (5) @(posedge clk);

        for (int s = 0; s < slices_total; s++) begin
            read_slice();
            run_slice();
        end
        $fclose(fd);
`ifdef SD_HAS_BINS
        if (real_cycles > 0) begin
            $display("%s bins per cycle on the stream I slices: %0.3f (%0d bins in %0d cycles)",
                     SD_UNIT_NAME, real'(real_bins) / real'(real_cycles), real_bins, real_cycles);
            checks = checks + 1;
            if (real'(real_bins) / real'(real_cycles) < SD_MIN_BINS_PER_CYCLE) begin
                $error("%s bins per cycle on the stream %0.3f below the target %0.2f", SD_UNIT_NAME,
                       real'(real_bins) / real'(real_cycles), SD_MIN_BINS_PER_CYCLE);
                errors = errors + 1;
            end
        end
`endif

        if (errors == 0 && checks > 0) begin
            $display("TEST PASSED checks=%0d", checks);
        end else begin
            $error("TEST FAILED checks=%0d errors=%0d", checks, errors);
        end
        $finish;
    end
