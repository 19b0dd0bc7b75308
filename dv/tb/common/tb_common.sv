// ============================================================================
// tb_common.sv : FIFO, skid buffer and arbiter under random traffic
// ============================================================================
module tb_common;

    localparam WIDTH = 16;

    reg clk = 1'b0;
    reg rst_n = 1'b0;
    always #1 clk = ~clk;

    integer checks = 0;
    integer errors = 0;

    // ------------------------------------------------------------------------
    // FIFO and skid buffer in series
    // ------------------------------------------------------------------------
    reg              src_valid;
    wire             src_ready;
    reg  [WIDTH-1:0] src_data;
    wire             mid_valid;
    wire             mid_ready;
    wire [WIDTH-1:0] mid_data;
    wire             dst_valid;
    reg              dst_ready;
    wire [WIDTH-1:0] dst_data;
    wire [2:0]       fifo_count;

    lv_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(3)
    ) u_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(src_valid),
        .s_ready(src_ready),
        .s_data (src_data),
        .m_valid(mid_valid),
        .m_ready(mid_ready),
        .m_data (mid_data),
        .count  (fifo_count)
    );

    lv_reg_slice #(
        .WIDTH(WIDTH)
    ) u_slice (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(mid_valid),
        .s_ready(mid_ready),
        .s_data (mid_data),
        .m_valid(dst_valid),
        .m_ready(dst_ready),
        .m_data (dst_data)
    );

    // ------------------------------------------------------------------------
    // Arbiter
    // ------------------------------------------------------------------------
    reg  [3:0] request;
    wire [3:0] grant;
    wire       grant_valid;
    integer    wait_count [0:3];

    lv_rr_arb #(
        .N(4)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (1'b1),
        .grant      (grant),
        .grant_valid(grant_valid)
    );

    // ------------------------------------------------------------------------
    // Stimulus and scoreboard
    // ------------------------------------------------------------------------
    reg [WIDTH-1:0] expect_queue [$];
    reg [WIDTH-1:0] next_value;
    integer         cycle;
    integer         i;

    always @(posedge clk) begin
        if (rst_n) begin
            if (src_valid && src_ready) begin
                expect_queue.push_back(src_data);
            end
            if (dst_valid && dst_ready) begin
                checks = checks + 1;
                if (expect_queue.size() == 0 || expect_queue[0] !== dst_data) begin
                    errors = errors + 1;
                    $error("data mismatch: seen %h", dst_data);
                end else begin
                    void'(expect_queue.pop_front());
                end
            end
            for (i = 0; i < 4; i = i + 1) begin
                if (request[i] && !grant[i]) begin
                    wait_count[i] = wait_count[i] + 1;
                end else begin
                    wait_count[i] = 0;
                end
                if (wait_count[i] > 3) begin
                    errors = errors + 1;
                    $error("arbiter starved requester %0d", i);
                end
            end
            if (grant_valid) begin
                checks = checks + 1;
            end
        end
    end

    initial begin
        src_valid  = 1'b0;
        src_data   = '0;
        dst_ready  = 1'b0;
        request    = 4'b0;
        next_value = '0;
        for (i = 0; i < 4; i = i + 1) begin
            wait_count[i] = 0;
        end
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
        for (cycle = 0; cycle < 4000; cycle = cycle + 1) begin
            @(posedge clk);
            if (!src_valid || src_ready) begin
                src_valid <= ($urandom_range(0, 3) != 0);
                if (src_valid && src_ready) begin
                    next_value = next_value + 1'b1;
                end
                src_data <= next_value;
            end
            dst_ready <= ($urandom_range(0, 4) != 0);
            request   <= $urandom;
            if (cycle == 2000) begin
                // Reset in mid-traffic, then check the FIFO comes back empty.
                rst_n <= 1'b0;
                src_valid <= 1'b0;
                repeat (3) @(posedge clk);
                expect_queue.delete();
                rst_n <= 1'b1;
                @(posedge clk);
                checks = checks + 1;
                if (dst_valid || mid_valid || fifo_count != 0) begin
                    errors = errors + 1;
                    $error("state survived reset");
                end
            end
        end
        if (errors == 0) begin
            $display("TEST PASSED checks=%0d", checks);
        end else begin
            $error("TEST FAILED errors=%0d", errors);
        end
        $finish;
    end

endmodule
