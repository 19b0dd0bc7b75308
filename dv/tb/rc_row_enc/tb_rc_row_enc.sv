// ============================================================================
// tb_rc_row_enc.sv : row coder k and length against the row code rule
// ============================================================================
`timescale 1ns / 1ps
`include "lv_defs.vh"

module tb_rc_row_enc;
    localparam ROWS = 4000;
    localparam QUIET_CYCLES = 40;
    localparam ESC_ONES = 16;
    localparam ESC_BITS = 9;

    reg clk = 1'b0;
    always #1 clk = ~clk;

    reg                              rst_n;
    reg                              s_valid;
    reg  [                    127:0] s_row;
    wire                             m_valid;
    wire [         `LV_CMP_K_W-1:0]  m_k;
    wire [    `LV_RC_ROW_LEN_W-1:0]  m_length;
    wire [`LV_CMP_ROW_MAX_BITS-1:0]  m_code;

    lv_rc_row_enc u_dut (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (s_valid),
        .s_row   (s_row),
        .m_valid (m_valid),
        .m_k     (m_k),
        .m_length(m_length),
        .m_code  (m_code)
    );

    // ------------------------------------------------------------------------
    // Row code length for one k, and the chosen k
    // ------------------------------------------------------------------------
    function automatic integer row_bits(input [127:0] row, input integer k);
        integer i, d, u, q;
        begin
            row_bits = 3 + 8;
            for (i = 1; i < 16; i = i + 1) begin
                d = integer'(row[8*i+:8]) - integer'(row[8*(i-1)+:8]);
                u = (d >= 0) ? 2 * d : -2 * d - 1;
                q = u >> k;
                row_bits = row_bits + ((q < ESC_ONES) ? q + 1 + k : ESC_ONES + ESC_BITS);
            end
        end
    endfunction

    function automatic integer best_k(input [127:0] row);
        integer k, bits, best;
        begin
            best = row_bits(row, 0);
            best_k = 0;
            for (k = 1; k < 8; k = k + 1) begin
                bits = row_bits(row, k);
                if (bits < best) begin
                    best   = bits;
                    best_k = k;
                end
            end
        end
    endfunction

    // Rows of several kinds: flat, ramps, small noise, full noise, steps
    function automatic [127:0] make_row(input integer kind);
        integer i, base, step, spread;
        begin
            base   = $urandom_range(0, 255);
            step   = $urandom_range(0, 40) - 20;
            spread = 1 << $urandom_range(0, 8);
            for (i = 0; i < 16; i = i + 1) begin
                case (kind)
                    0: make_row[8*i+:8] = base[7:0];
                    1: make_row[8*i+:8] = 8'(base + step * i);
                    2: make_row[8*i+:8] = 8'(base + $urandom_range(0, spread - 1) - spread / 2);
                    3: make_row[8*i+:8] = 8'($urandom);
                    default: make_row[8*i+:8] = (i[0] ? 8'd255 : 8'd0);
                endcase
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Expected rows in order, checked as they leave
    // ------------------------------------------------------------------------
    reg [127:0] sent[$];
    integer checks = 0;
    integer errors = 0;
    integer outputs = 0;

    always @(posedge clk) begin
        if (rst_n && m_valid) begin
            outputs = outputs + 1;
            checks  = checks + 1;
            if (sent.size() == 0) begin
                errors = errors + 1;
                if (errors < 20) $display("ERROR: output without a row at %0t", $time);
            end else begin
                reg [127:0] row;
                integer k;
                row = sent.pop_front();
                k   = best_k(row);
                if (m_k != k || m_length != row_bits(row, k)) begin
                    errors = errors + 1;
                    if (errors < 20) begin
                        $display("ERROR: row %h: k %0d length %0d, expected k %0d length %0d",
                                 row, m_k, m_length, k, row_bits(row, k));
                    end
                end
            end
        end
    end

    integer n, gap;
    initial begin
        rst_n   = 1'b0;
        s_valid = 1'b0;
        s_row   = 0;
        repeat (5) @(posedge clk);
        #0.1 rst_n = 1'b1;

        // No output before the first row
        repeat (QUIET_CYCLES) @(posedge clk);

        for (n = 0; n < ROWS; n = n + 1) begin
            #0.1;
            s_valid = 1'b1;
            s_row   = make_row(n % 5);
            sent.push_back(s_row);
            @(posedge clk);
            gap = $urandom_range(0, 3);
            if (gap == 0) begin
                #0.1 s_valid = 1'b0;
                repeat ($urandom_range(1, 6)) @(posedge clk);
            end
        end
        #0.1 s_valid = 1'b0;
        repeat (QUIET_CYCLES) @(posedge clk);

        checks = checks + 1;
        if (outputs != ROWS || sent.size() != 0) begin
            errors = errors + 1;
            $display("ERROR: %0d rows in, %0d codes out", ROWS, outputs);
        end
        if (errors == 0) begin
            $display("TEST PASSED checks=%0d", checks);
        end else begin
            $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
            $fatal(1, "test failed");
        end
        $finish;
    end

endmodule
