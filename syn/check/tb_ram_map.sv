// ============================================================================
// tb_ram_map.sv : RAM wrappers against a plain array, macros on
// ============================================================================
`timescale 1ns / 1ps

module tb_ram_tp_case #(
    parameter WIDTH          = 64,
    parameter DEPTH          = 256,
    parameter MIN_MACRO_BITS = 4096,
    parameter CYCLES         = 4000
) (
    input  wire clk,
    output reg  done,
    output integer errors
);
    localparam ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);

    reg               wr_en;
    reg  [ADDR_W-1:0] wr_addr;
    reg  [ WIDTH-1:0] wr_data;
    reg               rd_en;
    reg  [ADDR_W-1:0] rd_addr;
    wire [ WIDTH-1:0] rd_data;

    reg  [ WIDTH-1:0] model        [0:DEPTH-1];
    reg  [ WIDTH-1:0] expect_data;
    reg               expect_valid;

    lv_ram_tp #(
        .WIDTH         (WIDTH),
        .DEPTH         (DEPTH),
        .MIN_MACRO_BITS(MIN_MACRO_BITS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    function automatic [WIDTH-1:0] random_word;
        integer part;
        begin
            for (part = 0; part < WIDTH; part = part + 32) begin
                random_word = (random_word << 32) | $urandom;
            end
        end
    endfunction

    integer cycle;
    integer index;
    initial begin
        done         = 1'b0;
        errors       = 0;
        expect_valid = 1'b0;
        wr_en        = 1'b0;
        rd_en        = 1'b0;
        wr_addr      = '0;
        rd_addr      = '0;
        wr_data      = '0;

        // fill every word once
        for (index = 0; index < DEPTH; index = index + 1) begin
            @(negedge clk);
            wr_en        = 1'b1;
            wr_addr      = index;
            wr_data      = random_word();
            model[index] = wr_data;
        end
        @(negedge clk);
        wr_en = 1'b0;

        // random reads and writes, same-address pairs included
        for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
            @(negedge clk);
            if (expect_valid && rd_data !== expect_data) begin
                errors = errors + 1;
                if (errors < 5) begin
                    $display("ERROR lv_ram_tp %0dx%0d: read %h, expected %h", WIDTH, DEPTH, rd_data,
                             expect_data);
                end
            end
            wr_en   = ($urandom % 2) == 0;
            rd_en   = ($urandom % 3) != 0;
            wr_addr = $urandom % DEPTH;
            rd_addr = (($urandom % 4) == 0) ? wr_addr : ($urandom % DEPTH);
            wr_data = random_word();
            if (rd_en) begin
                expect_data  = model[rd_addr];
                expect_valid = 1'b1;
            end
            if (wr_en) begin
                model[wr_addr] = wr_data;
            end
        end
        @(negedge clk);
        done = 1'b1;
    end
endmodule

module tb_ram_sp_case #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter CYCLES = 4000
) (
    input  wire clk,
    output reg  done,
    output integer errors
);
    localparam ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);

    reg               en;
    reg               we;
    reg  [ADDR_W-1:0] addr;
    reg  [ WIDTH-1:0] wdata;
    wire [ WIDTH-1:0] rdata;

    reg  [ WIDTH-1:0] model        [0:DEPTH-1];
    reg  [ WIDTH-1:0] expect_data;
    reg               expect_valid;

    lv_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic [WIDTH-1:0] random_word;
        integer part;
        begin
            for (part = 0; part < WIDTH; part = part + 32) begin
                random_word = (random_word << 32) | $urandom;
            end
        end
    endfunction

    integer cycle;
    integer index;
    initial begin
        done         = 1'b0;
        errors       = 0;
        expect_valid = 1'b0;
        en           = 1'b0;
        we           = 1'b0;
        addr         = '0;
        wdata        = '0;

        // fill every word once
        for (index = 0; index < DEPTH; index = index + 1) begin
            @(negedge clk);
            en           = 1'b1;
            we           = 1'b1;
            addr         = index;
            wdata        = random_word();
            model[index] = wdata;
        end
        @(negedge clk);
        en = 1'b0;

        // random reads and writes; a write or idle cycle holds the read data
        for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
            @(negedge clk);
            if (expect_valid && rdata !== expect_data) begin
                errors = errors + 1;
                if (errors < 5) begin
                    $display("ERROR lv_ram_sp %0dx%0d: read %h, expected %h", WIDTH, DEPTH, rdata,
                             expect_data);
                end
            end
            en    = ($urandom % 4) != 0;
            we    = ($urandom % 2) == 0;
            addr  = $urandom % DEPTH;
            wdata = random_word();
            if (en && we) begin
                model[addr] = wdata;
            end else if (en) begin
                expect_data  = model[addr];
                expect_valid = 1'b1;
            end
        end
        @(negedge clk);
        done = 1'b1;
    end
endmodule

module tb_ram_map;
    reg clk = 1'b0;
    always #1 clk = ~clk;

    localparam CASES = 8;
    wire    [CASES-1:0] done;
    integer             errors [0:CASES-1];

    // geometries of the decoder's large arrays and the edges of the tiling
    tb_ram_tp_case #(.WIDTH(1024), .DEPTH(480)) u_tp_line (.clk(clk), .done(done[0]), .errors(errors[0]));
    tb_ram_tp_case #(.WIDTH(256), .DEPTH(32)) u_tp_small (.clk(clk), .done(done[1]), .errors(errors[1]));
    tb_ram_tp_case #(.WIDTH(100), .DEPTH(64)) u_tp_pad (.clk(clk), .done(done[2]), .errors(errors[2]));
    tb_ram_tp_case #(.WIDTH(51), .DEPTH(200)) u_tp_rows (.clk(clk), .done(done[3]), .errors(errors[3]));
    tb_ram_tp_case #(.WIDTH(16), .DEPTH(64)) u_tp_flops (.clk(clk), .done(done[4]), .errors(errors[4]));
    tb_ram_sp_case #(.WIDTH(100), .DEPTH(300)) u_sp_rows (.clk(clk), .done(done[5]), .errors(errors[5]));
    tb_ram_sp_case #(.WIDTH(64), .DEPTH(128)) u_sp_one (.clk(clk), .done(done[6]), .errors(errors[6]));
    tb_ram_tp_case #(.WIDTH(128), .DEPTH(16), .MIN_MACRO_BITS(0)) u_tp_block (.clk(clk),
        .done(done[7]), .errors(errors[7]));

    integer total;
    integer index;
    initial begin
        wait (&done);
        total = 0;
        for (index = 0; index < CASES; index = index + 1) begin
            total = total + errors[index];
        end
        if (total != 0) begin
            $error("RAM mapping: %0d mismatches", total);
            $finish;
        end
`ifdef LV_RAM_MACROS
        if ($bits(u_tp_line.u_ram.g_macro.rd_row_reg) == 0) begin
            $error("RAM mapping: no macros in the large array");
        end
        if ($bits(u_tp_block.u_ram.g_macro.rd_row_reg) == 0) begin
            $error("RAM mapping: no macros in the forced block array");
        end
`endif
        $display("TEST PASSED checks=%0d", CASES);
        $finish;
    end

    initial begin
        #400000;
        $error("RAM mapping: watchdog");
        $finish;
    end
endmodule
