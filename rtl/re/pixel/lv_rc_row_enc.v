// ============================================================================
// lv_rc_row_enc.v : DPCM Golomb-Rice coder of one tile row
// ============================================================================
`include "lv_defs.vh"

module lv_rc_row_enc (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [                   127:0] s_row,
    output wire                            m_valid,
    output wire [         `LV_CMP_K_W-1:0] m_k,
    output wire [    `LV_RC_ROW_LEN_W-1:0] m_length,
    output wire [`LV_CMP_ROW_MAX_BITS-1:0] m_code
);
    localparam CODES = 15;
    localparam U_W = `LV_CMP_ESC_BITS;
    localparam CODE_W = `LV_CMP_ESC_ONES + `LV_CMP_ESC_BITS;
    localparam LEN_W = `LV_RC_ROW_LEN_W;
    localparam HEAD_BITS = `LV_CMP_K_W + 8;
    localparam ROW_BITS = `LV_CMP_ROW_MAX_BITS;

    genvar g;
    genvar h;

    // ------------------------------------------------------------------------
    // Stage 1: mapped differences and the row length of every k
    // ------------------------------------------------------------------------
    wire [U_W*CODES-1:0] mapped;
    wire [  8*LEN_W-1:0] length_of_k;

    generate
        for (g = 0; g < CODES; g = g + 1) begin : g_map
            wire [8:0] difference = {1'b0, s_row[8*(g+1)+:8]} - {1'b0, s_row[8*g+:8]};

            // -2d - 1 of a negative d is the inverted difference and a one
            assign mapped[U_W*g+:U_W] = difference[8] ? {~difference[7:0], 1'b1} :
                {difference[7:0], 1'b0};
        end

        for (g = 0; g < 8; g = g + 1) begin : g_length
            localparam [2:0] K = g;

            wire [LEN_W*(CODES+1)-1:0] partial;

            assign partial[LEN_W-1:0] = HEAD_BITS[LEN_W-1:0];

            for (h = 0; h < CODES; h = h + 1) begin : g_code
                wire [U_W-1:0] quotient = mapped[U_W*h+:U_W] >> K;
                wire [4:0] size = (quotient < `LV_CMP_ESC_ONES) ?
                    quotient[4:0] + 5'd1 + {2'd0, K} : CODE_W[4:0];

                assign partial[LEN_W*(h+1)+:LEN_W] = partial[LEN_W*h+:LEN_W] +
                    {{(LEN_W - 5) {1'b0}}, size};
            end

            assign length_of_k[LEN_W*g+:LEN_W] = partial[LEN_W*CODES+:LEN_W];
        end
    endgenerate

    reg [U_W*CODES-1:0] a_mapped_reg;
    reg [  8*LEN_W-1:0] a_length_reg;
    reg [          7:0] a_first_reg;
    reg                 a_valid_reg;

    always @(posedge clk) begin
        a_mapped_reg <= mapped;
        a_length_reg <= length_of_k;
        a_first_reg  <= s_row[7:0];
    end

    // ------------------------------------------------------------------------
    // Stage 2: shortest k, smallest on a tie, and its codes
    // ------------------------------------------------------------------------
    // Shortest k: every pair of lengths is compared at once, and k is the one
    // no other k beats. The lower k wins a tie.
    reg     [      7:0] best;
    reg     [      2:0] best_k;
    reg     [LEN_W-1:0] best_length;
    integer             i;
    integer             j;

    always @(*) begin
        for (i = 0; i < 8; i = i + 1) begin
            best[i] = 1'b1;
            for (j = 0; j < 8; j = j + 1) begin
                if (j < i) begin
                    best[i] = best[i] &&
                        (a_length_reg[LEN_W*i+:LEN_W] < a_length_reg[LEN_W*j+:LEN_W]);
                end else if (j > i) begin
                    best[i] = best[i] &&
                        (a_length_reg[LEN_W*i+:LEN_W] <= a_length_reg[LEN_W*j+:LEN_W]);
                end
            end
        end
        best_k      = 3'd0;
        best_length = {LEN_W{1'b0}};
        for (i = 0; i < 8; i = i + 1) begin
            best_k      = best_k | (best[i] ? i[2:0] : 3'd0);
            best_length = best_length | (best[i] ? a_length_reg[LEN_W*i+:LEN_W] : {LEN_W{1'b0}});
        end
    end

    // The choice of k is registered before the codes are formed: the
    // compare tree and the shifts by k do not fit one cycle together.
    reg [U_W*CODES-1:0] k_mapped_reg;
    reg [          2:0] k_best_reg;
    reg [    LEN_W-1:0] k_length_reg;
    reg [          7:0] k_first_reg;
    reg                 k_valid_reg;

    always @(posedge clk) begin
        k_mapped_reg <= a_mapped_reg;
        k_best_reg   <= best_k;
        k_length_reg <= best_length;
        k_first_reg  <= a_first_reg;
    end

    // Each code left-aligned: q ones, a zero and k low bits, or the escape
    wire [CODE_W*CODES-1:0] code;
    wire [     5*CODES-1:0] size;

    generate
        for (g = 0; g < CODES; g = g + 1) begin : g_codes
            wire [U_W-1:0] value = k_mapped_reg[U_W*g+:U_W];
            wire [U_W-1:0] quotient = value >> k_best_reg;
            wire escape = (quotient >= `LV_CMP_ESC_ONES);
            wire [CODE_W-1:0] ones = ~({CODE_W{1'b1}} >> quotient[3:0]);
            wire [CODE_W-1:0] low = {{(CODE_W - U_W) {1'b0}}, value & ~({U_W{1'b1}} << k_best_reg)};
            wire [4:0] shift = CODE_W[4:0] - 5'd1 - {1'b0, quotient[3:0]} - {2'd0, k_best_reg};

            assign code[CODE_W*g+:CODE_W] = escape ? {{`LV_CMP_ESC_ONES{1'b1}}, value} :
                (ones | (low << shift));
            assign size[5*g+:5] = escape ? CODE_W[4:0] : quotient[4:0] + 5'd1 + {2'd0, k_best_reg};
        end
    endgenerate

    reg [CODE_W*CODES-1:0] b_code_reg;
    reg [     5*CODES-1:0] b_size_reg;
    reg [             2:0] b_k_reg;
    reg [             7:0] b_first_reg;
    reg [       LEN_W-1:0] b_length_reg;
    reg                    b_valid_reg;

    always @(posedge clk) begin
        b_code_reg   <= code;
        b_size_reg   <= size;
        b_k_reg      <= k_best_reg;
        b_first_reg  <= k_first_reg;
        b_length_reg <= k_length_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 3: code offsets in the row
    // ------------------------------------------------------------------------
    // Offsets as prefix sums in groups of four, so no chain of fourteen adds
    wire [LEN_W*CODES-1:0] offset;
    wire [      LEN_W-1:0] group_base[0:3];
    wire [      LEN_W-1:0] group_sum [0:2];

    assign group_base[0] = HEAD_BITS[LEN_W-1:0];

    generate
        for (g = 0; g < 3; g = g + 1) begin : g_group
            assign group_sum[g] = {{(LEN_W - 5) {1'b0}}, b_size_reg[5*(4*g)+:5]} +
                {{(LEN_W - 5) {1'b0}}, b_size_reg[5*(4*g+1)+:5]} +
                {{(LEN_W - 5) {1'b0}}, b_size_reg[5*(4*g+2)+:5]} +
                {{(LEN_W - 5) {1'b0}}, b_size_reg[5*(4*g+3)+:5]};
            assign group_base[g+1] = group_base[g] + group_sum[g];
        end

        for (g = 0; g < CODES; g = g + 1) begin : g_offset
            if (g % 4 == 0) begin : g_head
                assign offset[LEN_W*g+:LEN_W] = group_base[g/4];
            end else begin : g_inner
                assign offset[LEN_W*g+:LEN_W] = offset[LEN_W*(g-1)+:LEN_W] +
                    {{(LEN_W - 5) {1'b0}}, b_size_reg[5*(g-1)+:5]};
            end
        end
    endgenerate

    reg [CODE_W*CODES-1:0] c_code_reg;
    reg [ LEN_W*CODES-1:0] c_offset_reg;
    reg [             2:0] c_k_reg;
    reg [             7:0] c_first_reg;
    reg [       LEN_W-1:0] c_length_reg;
    reg                    c_valid_reg;

    always @(posedge clk) begin
        c_code_reg   <= b_code_reg;
        c_offset_reg <= offset;
        c_k_reg      <= b_k_reg;
        c_first_reg  <= b_first_reg;
        c_length_reg <= b_length_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 4: codes placed first bit first, bits past ROW_BITS dropped
    // ------------------------------------------------------------------------
    wire [ROW_BITS*(CODES+1)-1:0] merged;

    assign merged[ROW_BITS-1:0] = {c_k_reg, c_first_reg, {(ROW_BITS - HEAD_BITS) {1'b0}}};

    generate
        for (g = 0; g < CODES; g = g + 1) begin : g_place
            // verilator lint_off UNUSEDSIGNAL
            wire [ROW_BITS+CODE_W-1:0] shifted = {c_code_reg[CODE_W*g+:CODE_W], {ROW_BITS{1'b0}}} >>
                c_offset_reg[LEN_W*g+:LEN_W];
            // verilator lint_on UNUSEDSIGNAL

            assign merged[ROW_BITS*(g+1)+:ROW_BITS] = merged[ROW_BITS*g+:ROW_BITS] |
                shifted[ROW_BITS+CODE_W-1:CODE_W];
        end
    endgenerate

    reg [ROW_BITS-1:0] d_code_reg;
    reg [         2:0] d_k_reg;
    reg [   LEN_W-1:0] d_length_reg;
    reg                d_valid_reg;

    always @(posedge clk) begin
        d_code_reg   <= merged[ROW_BITS*CODES+:ROW_BITS];
        d_k_reg      <= c_k_reg;
        d_length_reg <= c_length_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            a_valid_reg <= 1'b0;
            k_valid_reg <= 1'b0;
            b_valid_reg <= 1'b0;
            c_valid_reg <= 1'b0;
            d_valid_reg <= 1'b0;
        end else begin
            a_valid_reg <= s_valid;
            k_valid_reg <= a_valid_reg;
            b_valid_reg <= k_valid_reg;
            c_valid_reg <= b_valid_reg;
            d_valid_reg <= c_valid_reg;
        end
    end

    assign m_valid  = d_valid_reg;
    assign m_k      = d_k_reg;
    assign m_length = d_length_reg;
    assign m_code   = d_code_reg;

    // The last code's size places nothing after it
    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, b_size_reg[5*CODES-1-:5]};
    // verilator lint_on UNUSEDSIGNAL
endmodule
