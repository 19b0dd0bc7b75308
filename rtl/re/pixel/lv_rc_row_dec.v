// ============================================================================
// lv_rc_row_dec.v : row code decoder, one sample a cycle
// ============================================================================
`include "lv_defs.vh"

module lv_rc_row_dec (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    output wire                            s_ready,
    input  wire [`LV_CMP_ROW_MAX_BITS-1:0] s_code,
    input  wire [                     7:0] s_length,
    output wire                            m_valid,
    input  wire                            m_ready,
    output wire [                   127:0] m_row,
    output wire                            m_bad
);
    localparam ROW_BITS = `LV_CMP_ROW_MAX_BITS;
    localparam CODE_W = `LV_CMP_ESC_ONES + `LV_CMP_ESC_BITS;
    localparam HEAD_BITS = `LV_CMP_K_W + 8;
    localparam VALUE_W = `LV_RC_VALUE_W;
    localparam POS_W = `LV_RC_ROW_LEN_W;
    localparam SUM_W = VALUE_W + 1;
    localparam ESC = `LV_CMP_ESC_ONES;

    reg                   busy_reg;
    reg                   done_reg;
    reg  [  ROW_BITS-1:0] bits_reg;
    reg  [     POS_W-1:0] position_reg;
    reg  [           7:0] length_reg;
    reg  [           3:0] index_reg;
    reg  [           2:0] k_reg;
    reg  [           7:0] previous_reg;
    reg  [         127:0] row_reg;
    reg                   bad_reg;

    wire [VALUE_W-1:0] value;
    wire [        4:0] code_length;
    wire [        ESC:0] run;

    lv_rc_rice_step u_step (
        .window(bits_reg[ROW_BITS-1-:CODE_W]),
        .k     (k_reg),
        .value (value),
        .length(code_length),
        .run   (run)
    );

    // ------------------------------------------------------------------------
    // Next code: the k bits and the zero are shifted out from flops while the
    // leading ones are counted, then the one-hot count picks the last shift
    // ------------------------------------------------------------------------
    wire [ROW_BITS-1:0] bits_k = bits_reg << ({2'd0, k_reg} + 5'd1);
    reg  [ROW_BITS-1:0] bits_next;
    integer n;

    always @(*) begin
        bits_next = run[ESC] ? (bits_reg << CODE_W) : {ROW_BITS{1'b0}};
        for (n = 0; n < ESC; n = n + 1) begin
            bits_next = bits_next | (run[n] ? (bits_k << n) : {ROW_BITS{1'b0}});
        end
    end

    // ------------------------------------------------------------------------
    // Sample from the mapped difference
    // ------------------------------------------------------------------------
    // An odd value u is the difference -(u + 1) / 2, which in two's
    // complement is the inverse of u / 2, so one adder gives the sample.
    wire [  SUM_W-1:0] half = {2'b00, value[VALUE_W-1:1]};
    wire [  SUM_W-1:0] sample = {{(SUM_W - 8) {1'b0}}, previous_reg} +
        (value[0] ? ~half : half);
    wire               out_of_range = (sample[SUM_W-1:8] != {(SUM_W - 8) {1'b0}});
    wire [  POS_W-1:0] position_next = position_reg + {{(POS_W - 5) {1'b0}}, code_length};
    wire               last = (index_reg == 4'd15);

    assign s_ready = !busy_reg && (!done_reg || m_ready);

    always @(posedge clk) begin
        if (s_valid && s_ready) begin
            bits_reg     <= s_code << HEAD_BITS;
            position_reg <= HEAD_BITS[POS_W-1:0];
            length_reg   <= s_length;
            index_reg    <= 4'd1;
            k_reg        <= s_code[ROW_BITS-1-:`LV_CMP_K_W];
            previous_reg <= s_code[ROW_BITS-1-`LV_CMP_K_W-:8];
            row_reg      <= {s_code[ROW_BITS-1-`LV_CMP_K_W-:8], 120'd0};
            bad_reg      <= 1'b0;
        end else if (busy_reg) begin
            bits_reg     <= bits_next;
            position_reg <= position_next;
            index_reg    <= index_reg + 4'd1;
            previous_reg <= sample[7:0];
            row_reg      <= {sample[7:0], row_reg[127:8]};
            if (out_of_range || (last && position_next != {{(POS_W - 8) {1'b0}}, length_reg})) begin
                bad_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg <= 1'b0;
            done_reg <= 1'b0;
        end else begin
            if (s_valid && s_ready) begin
                busy_reg <= 1'b1;
                done_reg <= 1'b0;
            end else if (busy_reg && last) begin
                busy_reg <= 1'b0;
                done_reg <= 1'b1;
            end else if (m_ready) begin
                done_reg <= 1'b0;
            end
        end
    end

    assign m_valid = done_reg;
    assign m_row   = row_reg;
    assign m_bad   = bad_reg;
endmodule
